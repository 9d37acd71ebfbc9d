#!/usr/bin/env python3
"""Check fabric rate sets against a double-precision computation."""

import sys

import numpy as np


def exact_rates(capacity, reserved, backlog):
    total_reserved = reserved.sum()
    if total_reserved > capacity:
        return reserved * capacity / total_reserved
    excess = capacity - total_reserved
    total_backlog = backlog.sum()
    if total_backlog == 0:
        return reserved.astype(np.float64)
    return reserved + excess * backlog / total_backlog


def main(path):
    failures = 0
    sets = 0
    worst = 0.0
    with open(path) as lines:
        for number, line in enumerate(lines, 1):
            fields = np.array(line.split(), dtype=np.float64)
            if fields.size == 0:
                continue
            capacity = fields[0]
            reserved, backlog, rate = fields[1::3], fields[2::3], fields[3::3]
            exact = exact_rates(capacity, reserved, backlog)
            error = np.abs(rate - exact) / capacity
            worst = max(worst, error.max())
            sets += 1
            if rate.sum() > capacity:
                print(f"set {number}: rates sum to {rate.sum():.0f} past capacity {capacity:.0f}")
                failures += 1
            bad = np.nonzero(error > 2.0**-12)[0]
            for voq in bad[:5]:
                print(f"set {number}: VOQ {voq} rate {rate[voq]:.0f}, exact {exact[voq]:.3f}")
            failures += bad.size
    print(f"fabric_rates: {sets} sets, worst error {worst * 4096:.4f} x 2^-12 of capacity")
    if sets == 0:
        print("fabric_rates: no sets to check")
        return 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))

#!/usr/bin/env python3
"""Reserved-flow rates of one line interface from the top-level departure log."""

import argparse
import sys

import numpy as np

# Cycles from the processor input to the flow queue, which an arrival must be ahead of a
# departure by to count as queued
PIPELINE = 2000

# Flows with fewer departures in the window give no useful GPS lag
BUSY_FLOW = 20


def read_log(path):
    """Return the header values, the flows and the arrival and departure records."""
    header = {}
    flows = {}
    arrivals = []
    departures = []
    with open(path) as log:
        for number, line in enumerate(log, 1):
            words = line.split()
            if not words:
                continue
            kind = words[0]
            try:
                if kind == "rate":
                    header["rate"] = float(words[1])
                elif kind == "window":
                    header["window"] = (int(words[1]), int(words[2]))
                elif kind == "largest":
                    header["largest"] = int(words[1])
                elif kind == "basis":
                    header["basis"] = words[1]
                elif kind == "bound":
                    header["width"] = int(words[1])
                elif kind == "flow":
                    flows[int(words[1])] = int(words[2])
                elif kind == "arrival":
                    arrivals.append((int(words[1]), int(words[2]), int(words[3])))
                elif kind == "departure":
                    departures.append((int(words[1]), int(words[2]), int(words[3])))
                else:
                    raise ValueError(kind)
            except (IndexError, ValueError):
                sys.exit(f"{path}:{number}: cannot read '{line.strip()}'")
    for key in ("rate", "window", "largest"):
        if key not in header:
            sys.exit(f"{path}: no {key} line")
    if not flows or not departures:
        sys.exit(f"{path}: no flows or no departures")
    return header, flows, np.array(arrivals, dtype=np.int64), np.array(departures, dtype=np.int64)


def exact_scfq(flows, arrivals, rate, opened):
    """Departure cycles of exact SCFQ at the interface rate for the same arrivals, as rows of
    (flow, bytes, cycle), with the server starting when the interface first sent."""
    order = np.argsort(arrivals[:, 2], kind="stable")
    pending = arrivals[order]
    queues = {flow: [] for flow in flows}
    finish = {flow: 0.0 for flow in flows}
    virtual = 0.0
    now = float(opened)
    taken = 0
    done = []
    while taken < len(pending) or any(queues.values()):
        while taken < len(pending) and pending[taken, 2] <= now:
            flow, size = int(pending[taken, 0]), int(pending[taken, 1])
            start = finish[flow] if queues[flow] else max(finish[flow], virtual)
            finish[flow] = start + size * flows[flow]
            queues[flow].append((finish[flow], size))
            taken += 1
        heads = [(queue[0][0], flow) for flow, queue in queues.items() if queue]
        if not heads:
            now = max(now, float(pending[taken, 2]))
            continue
        tag, flow = min(heads)
        tag, size = queues[flow].pop(0)
        virtual = tag
        now += size / rate
        done.append((flow, size, now))
    return np.array(done)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log")
    args = parser.parse_args()
    header, flows, arrivals, departures = read_log(args.log)
    rate = header["rate"]
    start, end = header["window"]
    largest = header["largest"]
    span = end - start
    ids = np.array(sorted(flows, key=lambda flow: flows[flow]))
    inv_weight = np.array([flows[flow] for flow in ids], dtype=np.float64)
    share = (1.0 / inv_weight) / np.sum(1.0 / inv_weight)
    print(f"rates: {len(ids)} flows at {rate:.6f} bytes per cycle, window {start} to {end}")

    # The interface as a whole
    in_window = (departures[:, 2] > start) & (departures[:, 2] <= end)
    total = int(np.sum(departures[in_window, 1]))
    print(f"rates: interface sent {total} bytes in the window, {rate * span:.1f} at its rate "
          f"({100.0 * (total - rate * span) / (rate * span):+.3f}%)")

    # Exact SCFQ on the same arrivals, as a reference for what the algorithm itself reaches
    reference = exact_scfq(flows, arrivals, rate, int(np.min(departures[:, 2])))

    # Each flow's share of the bytes that the interface sent in the window ("basis served"), or
    # of the interface's rate over the window
    served = header.get("basis", "rate") == "served"
    reference_total = float(np.sum(reference[(reference[:, 2] > start) & (reference[:, 2] <= end), 1]))
    if served:
        print(f"rates: shares of the bytes sent in the window, exact SCFQ sent {reference_total:.0f}")
    reference_worst = 0.0
    reference_flow = None

    failures = 0
    worst = 0.0
    worst_flow = None
    worst_bound = 0.0
    past_bound = 0
    lag_low = float("inf")
    lag_high = float("-inf")
    for index, flow in enumerate(ids):
        mine = departures[departures[:, 0] == flow]
        came = arrivals[arrivals[:, 0] == flow]
        mine = mine[np.argsort(mine[:, 2], kind="stable")]
        came_at = np.sort(came[:, 2])

        # Backlogged throughout: at the window start and after every departure inside it, a
        # packet that arrived well before is still queued
        checks = np.concatenate(([start], mine[(mine[:, 2] > start) & (mine[:, 2] <= end), 2]))
        arrived = np.searchsorted(came_at, checks - PIPELINE, side="right")
        left = np.searchsorted(mine[:, 2], checks, side="right")
        empty = checks[arrived - left < 1]
        if empty.size:
            print(f"rates: FAIL flow {flow} was not backlogged at cycle {int(empty[0])}")
            failures += 1

        # Bytes in the window against the reservation
        inside = (mine[:, 2] > start) & (mine[:, 2] <= end)
        carried = int(np.sum(mine[inside, 1]))
        expected = (total if served else rate * span) * share[index]
        error = carried - expected
        allowance = max(0.005 * expected, float(largest))
        used = abs(error) / allowance

        # SCFQ's fairness bound for clients backlogged throughout, Lmax (1 + N share)
        bound = largest * (1.0 + len(ids) * share[index]) / allowance
        if abs(error) > bound * allowance:
            past_bound += 1
        if used > worst:
            worst = used
            worst_flow = flow
            worst_bound = bound

        # GPS departure times from the window start, at the flow's reserved rate
        before = int(np.sum(mine[mine[:, 2] <= start, 1]))
        cumulative = np.cumsum(mine[:, 1]) - before
        gps = start + cumulative[inside] / (rate * share[index])
        lag = mine[inside, 2] - gps
        if lag.size >= BUSY_FLOW:
            lag_low = min(lag_low, float(np.min(lag)))
            lag_high = max(lag_high, float(np.max(lag)))
        ideal = reference[reference[:, 0] == flow]
        ideal_bytes = float(np.sum(ideal[(ideal[:, 2] > start) & (ideal[:, 2] <= end), 1]))
        ideal_expected = reference_total * share[index] if served else expected
        ideal_used = abs(ideal_bytes - ideal_expected) / allowance
        if ideal_used > reference_worst:
            reference_worst = ideal_used
            reference_flow = flow
        verdict = "ok" if used <= 1.0 else "FAIL"
        if used > 1.0:
            failures += 1
        print(f"rates: flow {flow:5d} inv_weight {int(inv_weight[index]):8d} share {share[index]:.6f}: "
              f"{carried:7d} bytes, {expected:10.1f} reserved, error {error:+9.1f} "
              f"({100.0 * error / expected:+8.3f}%), {used:.3f} of the allowed {allowance:.1f}, "
              f"exact SCFQ {ideal_used:.3f}, SCFQ bound {bound:.3f} {verdict}")

    print(f"rates: largest flow error {worst:.3f} of the allowance (flow {worst_flow}), "
          f"departures of flows with {BUSY_FLOW} or more packets from {lag_low:+.0f} to "
          f"{lag_high:+.0f} cycles around their GPS times")
    print(f"rates: exact SCFQ on the same arrivals reaches {reference_worst:.3f} of the allowance "
          f"(flow {reference_flow})")
    print(f"rates: SCFQ's fairness bound for flow {worst_flow} is {worst_bound:.3f} of the allowance, "
          f"{past_bound} flows past their own bound")
    if failures:
        print(f"rates: FAIL {failures} flows outside their allowance or not backlogged")
        return 1
    print("rates: every flow within 0.5% or one maximum packet of its reservation")
    return 0


if __name__ == "__main__":
    sys.exit(main())

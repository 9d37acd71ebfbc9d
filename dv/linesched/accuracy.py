#!/usr/bin/env python3
"""Rate accuracy of the line scheduler from the testbench's departure log."""

import argparse
import sys

import numpy as np

# Log columns: cycle, interface, queue kind, queue index, length
KIND_FLOW = 1


def load_log(path):
    data = np.loadtxt(path, delimiter=",", dtype=np.int64, ndmin=2)
    if data.size == 0:
        sys.exit(f"FAIL: {path} holds no departures")
    return data


def check_reserved(args):
    flows = np.genfromtxt(args.flows, delimiter=",", names=True)
    log = load_log(args.log)
    end = args.start + args.window
    flow_ids = flows["flow"].astype(np.int64)
    rates = flows["rate"]
    inv_weight = flows["inv_weight"]
    iface = int(flows["iface"][0])
    print(f"reserved: {len(flow_ids)} flows on interface {iface}, {len(log)} departures logged")

    # Delivered bytes of each flow inside the window
    mine = log[(log[:, 1] == iface) & (log[:, 2] == KIND_FLOW)]
    inside = mine[(mine[:, 0] >= args.start) & (mine[:, 0] < end)]
    delivered = np.array([inside[inside[:, 3] == f, 4].sum() for f in flow_ids], dtype=float)
    expected = rates * args.window
    allowed = np.maximum(0.005 * expected, args.max_packet)
    error = delivered - expected
    rel = np.abs(error) / expected
    worst = int(np.argmax(np.abs(error) / allowed))
    print(f"reserved: largest rate error {100 * rel.max():.3f}% (flow {int(flow_ids[np.argmax(rel)])}),"
          f" largest error against the allowed {np.abs(error[worst]) / allowed[worst]:.3f}"
          f" (flow {int(flow_ids[worst])}, {error[worst]:+.0f} bytes of {allowed[worst]:.0f})")
    fast = rates >= np.sort(rates)[-8]
    print(f"reserved: the eight fastest flows are within {100 * rel[fast].max():.3f}% of their rates")

    # Exact SCFQ on the same service: the flows' packets in order of their exact tags, with the
    # interface's bytes at the window's ends taken from the log
    exact_tags = np.zeros(len(mine))
    for f, w in zip(flow_ids, inv_weight):
        at = mine[:, 3] == f
        exact_tags[at] = np.cumsum(mine[at, 4]) * w
    order = np.argsort(exact_tags, kind="stable")
    exact_sent = np.cumsum(mine[order, 4])
    served = np.cumsum(mine[:, 4])
    first = np.searchsorted(mine[:, 0], args.start)
    last = np.searchsorted(mine[:, 0], end)
    ends = [served[first - 1] if first > 0 else 0, served[last - 1] if last > 0 else 0]
    counts = [np.searchsorted(exact_sent, b, side="right") for b in ends]
    taken = order[counts[0]:counts[1]]
    exact_delivered = np.array([mine[taken][mine[taken, 3] == f, 4].sum() for f in flow_ids],
                               dtype=float)
    exact_error = np.abs(exact_delivered - expected) / allowed
    print(f"reserved: exact SCFQ on the same service reaches {exact_error.max():.3f} of the allowed "
          f"error (flow {int(flow_ids[np.argmax(exact_error)])}), and differs from the unit by at "
          f"most {np.abs(exact_delivered - delivered).max():.0f} bytes per flow")

    # GPS departure times with every flow backlogged from the start of the log
    lag_worst = 0.0
    for f, rate in zip(flow_ids, rates):
        rows = mine[mine[:, 3] == f]
        if len(rows) == 0:
            continue
        t0 = mine[0, 0]
        gps = t0 + np.cumsum(rows[:, 4]) / rate
        lag_worst = max(lag_worst, float((rows[:, 0] - gps).max()))
    clients = len(flow_ids)
    bound = (2 * clients + 2) * args.max_packet / args.link + (1 << args.shift) * np.sum(
        1.0 / inv_weight) / args.link
    print(f"reserved: latest departure after GPS {lag_worst:.0f} cycles, bound {bound:.0f} cycles")

    failed = False
    if np.any(np.abs(error) > allowed):
        bad = flow_ids[np.abs(error) > allowed]
        print(f"FAIL: flows {bad.tolist()} miss their reservation")
        failed = True
    if lag_worst > bound:
        print("FAIL: a departure is later than GPS plus the SCFQ and calendar bound")
        failed = True
    return failed


def check_shaper(args):
    params = np.genfromtxt(args.shapers, delimiter=",", names=True)
    log = load_log(args.log)
    failed = False
    for row in np.atleast_1d(params):
        iface = int(row["iface"])
        rate = float(row["rate"])
        overhead = int(row["overhead"])
        rows = log[log[:, 1] == iface]
        if len(rows) < args.settle + 2:
            print(f"FAIL: interface {iface} sent {len(rows)} packets")
            failed = True
            continue
        # Start after the packets that leave at once before the shaper first runs negative
        rows = rows[args.settle - 1:]
        span = float(rows[-1, 0] - rows[0, 0])
        sent = float((rows[1:, 4] + overhead).sum())
        error = sent - rate * span
        allowed = 0.0005 * rate * span + int(row["max_packet"]) + overhead
        print(f"shaper: interface {iface} at {rate * 8 * 80e6:.3g} b/s, "
              f"error {100 * error / (rate * span):+.4f}% ({error:+.0f} bytes, allowed {allowed:.0f})")
        if abs(error) > allowed:
            print(f"FAIL: interface {iface} is off its rate")
            failed = True
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=["reserved", "shaper"])
    parser.add_argument("--log", default="linesched_departures.csv")
    parser.add_argument("--flows", default="linesched_flows.csv")
    parser.add_argument("--shapers", default="linesched_shapers.csv")
    parser.add_argument("--start", type=int, default=0)
    parser.add_argument("--window", type=int, default=200000)
    parser.add_argument("--link", type=float, default=1.0, help="bytes per cycle")
    parser.add_argument("--max-packet", type=int, default=1500)
    parser.add_argument("--shift", type=int, default=17)
    parser.add_argument("--settle", type=int, default=4)
    args = parser.parse_args()
    failed = check_reserved(args) if args.mode == "reserved" else check_shaper(args)
    print("accuracy: failed" if failed else "accuracy: passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

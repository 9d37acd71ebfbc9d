#!/usr/bin/env python3
"""Dissect a line capture with tshark and compare it with the model's counts.

Usage: pcap_check.py CAPTURE EXPECTED

EXPECTED holds one "name count" pair per line: "packets N" for the packet
count and one line per protocol (ip, ipv6, tcp, udp, icmp, icmpv6, other).
"""

import collections
import shutil
import subprocess
import sys

PROTOCOLS = ("ip", "ipv6", "tcp", "udp", "icmp", "icmpv6")


def read_expected(path):
    expected = {}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 2:
                expected[fields[0]] = int(fields[1])
    return expected


def dissect(path):
    tshark = shutil.which("tshark")
    if tshark is None:
        print("pcap check: tshark is not installed")
        sys.exit(2)
    result = subprocess.run(
        [tshark, "-n", "-r", path, "-T", "fields", "-e", "frame.protocols"],
        capture_output=True,
        text=True,
        check=False,
    )
    if result.returncode != 0:
        print(f"pcap check: tshark failed: {result.stderr.strip()}")
        sys.exit(2)
    counts = collections.Counter()
    packets = 0
    for line in result.stdout.splitlines():
        layers = line.strip().split(":")
        if not line.strip():
            continue
        packets += 1
        # Count each protocol once per packet, outside any ICMP error quotation
        seen = []
        for layer in layers:
            if layer in PROTOCOLS and layer not in seen:
                seen.append(layer)
            if layer in ("icmp", "icmpv6"):
                break
        for layer in seen:
            counts[layer] += 1
        if not any(layer in ("tcp", "udp", "icmp", "icmpv6") for layer in seen):
            counts["other"] += 1
    counts["packets"] = packets
    return counts


def main():
    if len(sys.argv) != 3:
        print(__doc__)
        return 2
    expected = read_expected(sys.argv[2])
    seen = dissect(sys.argv[1])
    print(f"pcap check: {seen['packets']} packets dissected")
    failed = False
    for name in sorted(set(expected) | {key for key in seen if seen[key]}):
        want = expected.get(name, 0)
        got = seen.get(name, 0)
        verdict = "ok" if want == got else "MISMATCH"
        print(f"pcap check: {name:8s} model {want:6d} capture {got:6d} {verdict}")
        failed |= want != got
    print("pcap check: " + ("failed" if failed else "passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

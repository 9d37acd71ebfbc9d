#!/usr/bin/env python3
"""Line and branch coverage of the RTL, and the test plan's cover points, from Verilator's data."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def exclusions(path):
    ranges = defaultdict(list)
    for text in Path(path).read_text().splitlines():
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        spec, reason = text.split(None, 1)
        if not reason.strip():
            sys.exit(f"coverage: exclusion {spec} has no reason")
        name, _, lines = spec.partition(":")
        first, _, last = lines.partition("-")
        first = int(first) if first else 1
        last = int(last) if last else (first if lines else 10**9)
        ranges[name].append((first, last))
    return ranges


def known_failure(path, name, simulator, message):
    """Whether an entry of the known failures (TEST SIMULATOR PATTERN # REASON) matches a failure."""
    if not Path(path).exists():
        return False
    for text in Path(path).read_text().splitlines():
        entry = re.match(r"\s*(\S+)\s+(\S+)\s+(\S.*?)\s+#", text)
        if entry and entry[1] == name and entry[2] in (simulator, "*") and re.search(entry[3], message):
            return True
    return False


def line_branch(info, exclusion_file, known_file):
    excluded = exclusions(exclusion_file)
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    name = None
    for text in Path(info).read_text().splitlines():
        if text.startswith("SF:"):
            name = text[3:]
        elif not name or not name.startswith("rtl/") or "/sim/" in name:
            continue
        elif text.startswith("DA:"):
            line, count = (int(field) for field in text[3:].split(",")[:2])
            lines[name][line] = lines[name].get(line, 0) + count
        elif text.startswith("BRDA:"):
            line, _, kind, count = text[5:].split(",")
            if kind in BRANCH_KINDS:
                key = (int(line), kind)
                branches[name][key] = branches[name].get(key, 0) + (0 if count == "-" else int(count))

    def kept(file, line):
        return not any(first <= line <= last for first, last in excluded.get(file, []))

    total = {"line": [0, 0], "branch": [0, 0]}
    rows = []
    for file in sorted(set(lines) | set(branches)):
        line_points = [count for line, count in lines[file].items() if kept(file, line)]
        branch_points = [count for (line, _), count in branches[file].items() if kept(file, line)]
        hit_lines = sum(1 for count in line_points if count)
        hit_branches = sum(1 for count in branch_points if count)
        total["line"][0] += hit_lines
        total["line"][1] += len(line_points)
        total["branch"][0] += hit_branches
        total["branch"][1] += len(branch_points)
        rows.append((file, hit_lines, len(line_points), hit_branches, len(branch_points)))

    if total["line"][1] == 0:
        print("coverage: no RTL lines in the coverage data")
        return 1
    print(f"{'file':56s} {'lines':>13s} {'branches':>13s}")
    for file, hit_lines, all_lines, hit_branches, all_branches in rows:
        print(f"{file:56s} {hit_lines:6d}/{all_lines:<6d} {hit_branches:6d}/{all_branches:<6d}")
    line_pct = 100.0 * total["line"][0] / total["line"][1]
    branch_pct = 100.0 * total["branch"][0] / max(1, total["branch"][1])
    print(f"coverage: lines {line_pct:.1f}% ({total['line'][0]} of {total['line'][1]}), "
          f"branches {branch_pct:.1f}% ({total['branch'][0]} of {total['branch'][1]}), "
          f"target {TARGET:.0f}%")
    if line_pct >= TARGET and branch_pct >= TARGET:
        print("coverage: PASS")
        return 0
    known = known_failure(known_file, "coverage", "verilator", "below target")
    print("coverage: below target, listed as a known issue (XFAIL)" if known else
          "coverage: FAIL, below target")
    return 0 if known else 1


PLAN_POINT = re.compile(r"^``((?:cg_\w+\.\w+)|(?:c_\w+))``")


def plan_points(plan):
    """Point names of the cover point tables, in the order of the plan."""
    points = []
    inside = False
    lines = Path(plan).read_text().splitlines()
    for number, text in enumerate(lines):
        following = lines[number + 1] if number + 1 < len(lines) else ""
        if following and set(following) == {"-"} and len(following) >= len(text) > 0:
            inside = text.strip() == "Cover points"
        match = PLAN_POINT.match(text)
        if inside and match and match.group(1) not in points:
            points.append(match.group(1))
    return points


def point_exclusions(path):
    """Excluded points or bins (POINT or POINT:BIN), each with its reason."""
    excluded = {}
    if not Path(path).exists():
        return excluded
    for text in Path(path).read_text().splitlines():
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 1)
        if len(fields) < 2 or not fields[1].strip():
            sys.exit(f"coverage: point exclusion {fields[0]} has no reason")
        excluded[fields[0]] = fields[1].strip()
    return excluded


def read_data(path, bins):
    """Add the covergroup bins and cover properties of one coverage.dat to bins."""
    for text in Path(path).read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        body, _, count = text[3:].rpartition("' ")
        fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
        kind = fields.get("t")
        if kind == "covergroup":
            group, point, name = fields["h"].split(".", 2)
            group = group.replace("__vlAnonCG_", "")
            key = (f"{group}.{point}", name)
        elif kind == "user" and fields.get("o", "").startswith("c_"):
            key = (fields["o"], "hit")
        else:
            continue
        bins.setdefault(key[0], {})
        bins[key[0]][key[1]] = bins[key[0]].get(key[1], 0) + int(count)


def cover_points(plan, exclusion_file, data_files):
    points = plan_points(plan)
    if not points:
        print("coverage: no cover points found in the test plan")
        return 1
    excluded = point_exclusions(exclusion_file)
    bins = {}
    for path in data_files:
        read_data(path, bins)

    counts = {"covered": 0, "excluded": 0, "missed": 0, "not measured": 0}
    print()
    print(f"{'cover point':52s} {'bins hit':>9s} {'hits':>12s}  verdict")
    for point in points:
        if point not in bins:
            verdict = "excluded" if point in excluded else "not measured"
            counts[verdict] += 1
            print(f"{point:52s} {'-':>9s} {'-':>12s}  {verdict}")
            if point in excluded:
                print(f"    excluded: {excluded[point]}")
            continue
        point_bins = bins[point]
        missed = [name for name, count in point_bins.items()
                  if not count and f"{point}:{name}" not in excluded]
        hit = sum(1 for count in point_bins.values() if count)
        if point in excluded:
            verdict = "excluded"
        elif missed:
            verdict = "missed"
        else:
            verdict = "covered"
        counts[verdict] += 1
        print(f"{point:52s} {hit:4d}/{len(point_bins):<4d} {sum(point_bins.values()):12d}  {verdict}")
        for name in sorted(point_bins):
            note = ""
            if f"{point}:{name}" in excluded:
                note = f"  excluded: {excluded[f'{point}:{name}']}"
            elif not point_bins[name] and verdict != "excluded":
                note = "  never hit"
            print(f"    {name:47s} {point_bins[name]:12d}{note}")
        if point in excluded:
            print(f"    excluded: {excluded[point]}")

    for name in excluded:
        if name.split(":")[0] not in points:
            print(f"coverage: exclusion {name} names no cover point of the plan")
            counts["not measured"] += 1
    bins_excluded = sum(1 for name in excluded if ":" in name)
    print(f"coverage: cover points {counts['covered']} of {len(points)} covered, "
          f"{counts['excluded']} excluded, {counts['missed']} missed, "
          f"{counts['not measured']} not measured, {bins_excluded} bins excluded, "
          f"from {len(data_files)} runs")
    failed = counts["missed"] + counts["not measured"]
    print("coverage: cover points FAIL" if failed else "coverage: cover points PASS")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("info", help="merged line and branch data (lcov)")
    parser.add_argument("exclusions", help="lines left out of the RTL figure")
    parser.add_argument("known_failures", help="known failures list")
    parser.add_argument("--plan", help="test plan whose cover point tables are checked")
    parser.add_argument("--point-exclusions", default="", help="cover points left out")
    parser.add_argument("data", nargs="*", help="coverage.dat of every run")
    args = parser.parse_intermixed_args()
    status = line_branch(args.info, args.exclusions, args.known_failures)
    if args.plan:
        status |= cover_points(args.plan, args.point_exclusions, args.data)
    return status


if __name__ == "__main__":
    sys.exit(main())

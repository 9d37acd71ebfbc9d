#!/usr/bin/env python3
"""Line and branch coverage of the RTL from the merged Verilator coverage data."""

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


def main(info, exclusion_file, known_file):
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
    known = Path(known_file).exists() and re.search(r"^\s*coverage\s*(#|$)",
                                                    Path(known_file).read_text(), re.M)
    print("coverage: below target, listed as a known issue (XFAIL)" if known else
          "coverage: FAIL, below target")
    return 0 if known else 1


if __name__ == "__main__":
    sys.exit(main(*sys.argv[1:4]))

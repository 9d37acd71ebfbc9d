#!/usr/bin/env python3
"""Read the sign-off reports of laid-out units and fail on a missing report, section or figure."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
SECTIONS = ("design", "routing", "constraints") + tuple(
    f"{check} {corner}" for corner in CORNERS for check in ("setup", "hold"))
# The statistics engine takes no build parameters, so its wrapper builds it at full size
FULL_SIZE = {"stats"}
SLACK = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack\s+\((MET|VIOLATED)\)", re.M)
POINT = re.compile(r"^(Startpoint|Endpoint):\s*(\S+)", re.M)


def read_sections(path):
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            sections[name] = []
        elif name is not None:
            sections[name].append(line)
    return {key: "\n".join(lines) for key, lines in sections.items()}


def check_unit(work, unit):
    """Return the figures of one unit and the list of its faults."""
    design = f"mzp_{unit}"
    report = work / unit / "reports/ihp-sg13g2" / design / "base/6_signoff.rpt"
    metrics = work / unit / "logs/ihp-sg13g2" / design / "base/5_2_route.json"
    faults = []
    figures = {"unit": unit}
    if not report.is_file():
        return figures, [f"report {report} missing"]
    sections = read_sections(report)
    for name in SECTIONS:
        if name not in sections:
            faults.append(f"section '{name}' missing from {report}")
    if faults:
        return figures, faults

    # Design size
    for line in sections["design"].splitlines():
        key, _, value = line.partition(" ")
        if key:
            figures[key] = int(value)
    for key in ("cells", "macros", "cell_area_um2", "macro_area_um2", "die_area_um2"):
        if key not in figures:
            faults.append(f"figure '{key}' missing from the design section")

    # Routing and the router's DRC count
    if "routed 1" not in sections["routing"]:
        faults.append("nets left unrouted")
    if not metrics.is_file():
        faults.append(f"router metrics {metrics} missing")
    else:
        drc = json.loads(metrics.read_text()).get("detailedroute__route__drc_errors")
        if drc is None:
            faults.append("router DRC count missing from its metrics")
        else:
            figures["drc"] = drc
            if drc != 0:
                faults.append(f"{drc} router DRC violations")

    # Ports without delays, unclocked registers, loops
    gaps = [line for line in sections["constraints"].splitlines() if line.strip()]
    if gaps:
        faults.append("constraint gaps: " + "; ".join(gaps[:4]))

    # Worst path of each kind at each corner
    for corner in CORNERS:
        for check in ("setup", "hold"):
            # One path for each path group, the reset recovery and removal checks included
            paths = sections[f"{check} {corner}"].split("Startpoint:")[1:]
            slacks = []
            for path in paths:
                match = SLACK.search(path)
                if match:
                    slacks.append((float(match.group(1)), "Startpoint:" + path))
            if not slacks or len(slacks) != len(paths):
                faults.append(f"no {check} slack for a path at the {corner} corner")
                continue
            slack, path = min(slacks)
            figures[f"{check}_{corner}"] = slack
            if slack < 0:
                points = " to ".join(point for _, point in POINT.findall(path))
                faults.append(f"{check} slack {slack:.3f} ns at the {corner} corner, {points}")
    return figures, faults


def table_row(figures):
    area = (figures["cell_area_um2"] + figures["macro_area_um2"]) / 1e6
    size = "full" if figures["unit"] in FULL_SIZE else "reduced"
    return (f"| {figures['unit']} | {size} | {figures['cells']:,} | {figures['macros']} | "
            f"{area:.2f} in {figures['die_area_um2'] / 1e6:.2f} | "
            f"{figures['setup_slow']:+.2f} / {figures['setup_fast']:+.2f} | "
            f"{figures['hold_slow']:+.2f} / {figures['hold_fast']:+.2f} | `make pnr-{figures['unit']}` |")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+")
    parser.add_argument("--work", default="build/pnr", type=Path)
    args = parser.parse_args()
    failed = 0
    rows = []
    for unit in args.units:
        print(f"check_layout: {unit}")
        figures, faults = check_unit(args.work, unit)
        for fault in faults:
            print(f"check_layout: {unit} FAIL {fault}")
        if faults:
            failed += 1
        else:
            rows.append(table_row(figures))
            print(f"check_layout: {unit} PASS")
    print("| Unit | Size | Cells | Macros | Cell and macro area in die area, mm² | Setup slack, slow / fast, ns "
          "| Hold slack, slow / fast, ns | Measured by |")
    print("|---|---|---|---|---|---|---|---|")
    print("\n".join(rows))
    print(f"check_layout: {len(args.units) - failed} of {len(args.units)} units pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

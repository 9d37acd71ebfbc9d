#!/usr/bin/env python3
"""Timing check of a synthesis run"""

import argparse
import re
import sys
from pathlib import Path

# Forms of gatesyn's notes and reports
RESULT = re.compile(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area [\d.]+; (.*)$", re.M)
CLOCK = re.compile(r"^the clock of (\d+\.\d+) ns is (?:met with (\d+\.\d+) ns to spare|missed by (\d+\.\d+) ns),")
FREE_PERIOD = re.compile(r"^the period comes to (\d+\.\d+) ns")
BUILT_FOR = re.compile(r"^The netlist is built for a period of (\d+) ps", re.M)
OUT_OF_REACH = re.compile(r"\[FLOW-042\]")
LATEST = re.compile(r"\[FLOW-046\] the latest path runs from (.+?) to (.+?)[,;]", re.M)
MODULE = re.compile(r"^Module (\S+): period (\d+\.\d+), of which the aim leaves", re.M)
PATH = re.compile(r"^Path from (.+?) to (.+?): starts at .*, slack (-?\d+\.\d+)$", re.M)
FIGURE = {
    "cells": re.compile(r"^cells (\d+)$", re.M),
    "registers": re.compile(r"^registers (\d+)$", re.M),
    "cpu": re.compile(r"^cpu (\d+(?:\.\d+)?) s$", re.M),
    "memory": re.compile(r"^peak memory (\d+) MB$", re.M),
}

# Periods are printed to two or three decimals
PERIOD_TOLERANCE = 0.006


def read_log(path, period, figures, faults):
    text = path.read_text(errors="replace")
    notes = RESULT.findall(text)
    if not notes:
        faults.append(f"no result note (FLOW-040) in {path}")
        return

    # Check every result note: the clock as given, and met
    slacks = []
    for cells, registers, timing in notes:
        figures["log_cells"] = int(cells)
        figures["log_registers"] = int(registers)
        clock = CLOCK.match(timing)
        free = FREE_PERIOD.match(timing)
        if free:
            faults.append(f"the period was left free and came to {free.group(1)} ns: {timing}")
            continue
        if not clock:
            faults.append(f"result note not read: {timing}")
            continue
        timed = float(clock.group(1))
        figures.setdefault("log_periods", []).append(timed)
        if abs(timed - period) > PERIOD_TOLERANCE:
            faults.append(f"timed against a clock of {timed:.2f} ns, not {period:.2f} ns")
        slacks.append(float(clock.group(2)) if clock.group(2) else -float(clock.group(3)))
    if slacks:
        figures["log_slack"] = min(slacks)
    latest = LATEST.findall(text)
    if latest:
        figures["latest"] = latest[-1]

    # Refuse a clock that synthesis moved
    if OUT_OF_REACH.search(text):
        faults.append("the clock was out of reach and synthesis aimed at a longer period (FLOW-042)")
    built = BUILT_FOR.search(text)
    if built:
        faults.append(f"the netlist was built for a period of {built.group(1)} ps, not the constraints'")


def read_estimate(path, period, figures, faults):
    text = path.read_text(errors="replace")
    modules = MODULE.findall(text)
    paths = PATH.findall(text)
    if not modules:
        faults.append(f"no module period in {path}")
    if not paths:
        faults.append(f"no path with a slack in {path}")
    if not modules or not paths:
        return

    # Require the period in every module
    for module, timed in modules:
        figures.setdefault("periods", []).append(float(timed))
        if abs(float(timed) - period) > PERIOD_TOLERANCE:
            faults.append(f"module {module} timed at a period of {timed} ns, not {period:.3f} ns")

    # Take the worst path of the estimate
    start, end, slack = min(paths, key=lambda path: float(path[2]))
    figures["slack"] = float(slack)
    figures["start"] = start
    figures["end"] = end


def read_results(path, figures, faults):
    text = path.read_text(errors="replace")
    for key, pattern in FIGURE.items():
        match = pattern.search(text)
        if not match:
            faults.append(f"figure '{key}' missing from {path}")
        else:
            figures[key] = float(match.group(1))


def check_run(folder, period):
    """Return the figures of one run and the list of its faults."""
    figures = {}
    faults = []
    reports = {name: folder / name for name in ("synth.log", "estimate.rpt", "results.rpt")}
    for name, path in reports.items():
        if not path.is_file():
            faults.append(f"report {path} missing")
    if faults:
        return figures, faults

    read_log(reports["synth.log"], period, figures, faults)
    read_estimate(reports["estimate.rpt"], period, figures, faults)
    read_results(reports["results.rpt"], figures, faults)

    # Compare the size across the reports of one run
    for key in ("cells", "registers"):
        if key in figures and f"log_{key}" in figures and figures[key] != figures[f"log_{key}"]:
            faults.append(f"{key} differ between the log ({figures[f'log_{key}']}) and "
                          f"{reports['results.rpt']} ({figures[key]:.0f}), reports of another run")

    # Take the lower slack of the note and the estimate
    if "slack" in figures and "log_slack" in figures:
        worst = min(figures["slack"], figures["log_slack"])
        figures["worst"] = worst
        if worst < 0:
            faults.append(f"setup slack {worst:.3f} ns; the result note gives {figures['log_slack']:.2f} ns, "
                          f"the estimate's worst path {figures['slack']:.3f} ns from {figures['start']} "
                          f"to {figures['end']}")
    return figures, faults


def main():
    parser = argparse.ArgumentParser(
        description="Fail on a missing report or figure, negative setup slack, or a clock other than PERIOD.")
    parser.add_argument("folders", nargs="+", type=Path, help="output folders of tools/synth.sh")
    parser.add_argument("--period", required=True, type=float, help="required clock period in ns")
    args = parser.parse_args()
    failed = 0
    for folder in args.folders:
        print(f"check_synth: {folder}, required period {args.period:.3f} ns")
        figures, faults = check_run(folder, args.period)

        # Print what was read
        periods = sorted(set(figures.get("log_periods", []) + figures.get("periods", [])))
        if periods:
            print("check_synth: clock period timed " + ", ".join(f"{value:.3f}" for value in periods) + " ns")
        if "worst" in figures:
            print(f"check_synth: worst setup slack {figures['worst']:.3f} ns (result note {figures['log_slack']:.2f}, "
                  f"estimate {figures['slack']:.3f} from {figures['start']} to {figures['end']})")
        if "latest" in figures:
            print(f"check_synth: latest path by the result note from {figures['latest'][0]} to {figures['latest'][1]}")
        if "cells" in figures and "registers" in figures:
            print(f"check_synth: {figures['cells']:,.0f} cells, {figures['registers']:,.0f} registers")
        if "cpu" in figures and "memory" in figures:
            print(f"check_synth: cpu {figures['cpu']:,.0f} s, peak memory {figures['memory']:,.0f} MB")

        for fault in faults:
            print(f"check_synth: {folder} FAIL {fault}")
        if faults:
            failed += 1
        else:
            print(f"check_synth: {folder} PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ==============================================================================
# pnr_check.py : sign-off verdict of one layout run
# ==============================================================================

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text().splitlines()


# ==============================================================================
# Sign-off report of the final step
# ==============================================================================

SIGNOFF_PATTERNS = {
    "cells": r"cells (\d+)",
    "macros": r"macros (\d+)",
    "area": r"Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.",
    "open_nets": r"open nets (\d+)",
    "drc_report": r"drc report (\S+)",
}
SLACK_HEADER = r"(setup|hold) (\S+)"
GAP_HEADER = "constraint gaps"
SLACK_LINE = r"clk\s+(-?[\d.]+)"
SLACK_NOTES = (r"Group\s+Slack", r"-+", r"")


def parse_signoff(path):
    figures = {}
    slacks = {}
    gaps = None
    section = None
    for number, line in enumerate(read(path), 1):
        line = line.rstrip()
        if line == GAP_HEADER:
            gaps = []
            continue
        if gaps is not None:
            if line.strip():
                gaps.append(line.strip())
            continue
        matched = False
        for key, pattern in SIGNOFF_PATTERNS.items():
            match = re.fullmatch(pattern, line)
            if match:
                figures[key] = match.groups()
                matched = True
                break
        if matched:
            continue
        match = re.fullmatch(SLACK_HEADER, line)
        if match:
            section = match.groups()
            if section in slacks:
                raise ReportError(f"{path}:{number}: {line}: given twice")
            slacks[section] = None
            continue
        match = re.fullmatch(SLACK_LINE, line)
        if match and section is not None and slacks[section] is None:
            slacks[section] = float(match.group(1))
            continue
        if any(re.fullmatch(note, line) for note in SLACK_NOTES):
            continue
        raise ReportError(f"{path}:{number}: line not understood: {line}")
    missing = set(SIGNOFF_PATTERNS) - set(figures)
    if missing:
        raise ReportError(f"{path}: no {', '.join(sorted(missing))}")
    if gaps is None:
        raise ReportError(f"{path}: no {GAP_HEADER}")
    return figures, slacks, gaps


# ==============================================================================
# Router design rule reports
# ==============================================================================


def count_violations(path):
    lines = [line for line in read(path) if line.strip()]
    violations = sum(1 for line in lines if line.startswith("violation type:"))
    if lines and violations == 0:
        raise ReportError(f"{path}: holds lines but no violation type")
    return violations


# ==============================================================================
# Clock of the routed design
# ==============================================================================


def routed_period(path):
    periods = []
    for line in read(path):
        if line.startswith("create_clock"):
            match = re.search(r"-period\s+([\d.]+)", line)
            if not match:
                raise ReportError(f"{path}: clock without period: {line}")
            periods.append(float(match.group(1)))
    if len(periods) != 1:
        raise ReportError(f"{path}: {len(periods)} clocks, one expected")
    return periods[0]


def read_seconds(path):
    text = " ".join(read(path))
    match = re.fullmatch(r"seconds (\d+)", text.strip())
    if not match:
        raise ReportError(f"{path}: not understood: {text}")
    return int(match.group(1))


# ==============================================================================
# Verdict
# ==============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--run", required=True)
    parser.add_argument("--period", type=float, required=True)
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--results", type=Path, required=True)
    parser.add_argument("--synth-time", type=Path, required=True)
    parser.add_argument("--flow-time", type=Path, required=True)
    parser.add_argument("--output", type=Path, required=True)
    args = parser.parse_args()

    try:
        figures, slacks, gaps = parse_signoff(args.reports / "6_signoff.txt")
        route_drc = count_violations(args.reports / "5_route_drc.rpt")
        final_drc = count_violations(args.reports / figures["drc_report"][0])
        period = routed_period(args.results / "6_final.sdc")
        seconds = read_seconds(args.synth_time) + read_seconds(args.flow_time)
    except ReportError as error:
        print(f"pnr_check: {error}", file=sys.stderr)
        return 1

    failures = [f"constraint gap: {gap}" for gap in gaps]
    if abs(period - args.period) > 0.0005:
        failures.append(f"routed clock period {period} ns, not {args.period} ns")
    open_nets = int(figures["open_nets"][0])
    if open_nets:
        failures.append(f"{open_nets} nets not routed")
    if route_drc or final_drc:
        failures.append(f"{route_drc} router and {final_drc} final design rule violations")
    for corner in CORNERS:
        for check in CHECKS:
            slack = slacks.get((check, corner))
            if slack is None:
                failures.append(f"no {check} slack at the {corner} corner")
            elif slack < 0:
                failures.append(f"{check} slack {slack:.3f} ns at the {corner} corner")
    extra = sorted({corner for _, corner in slacks} - set(CORNERS))
    if extra:
        failures.append(f"corners not signed off: {', '.join(extra)}")

    def slack_text(check, corner):
        slack = slacks.get((check, corner))
        return "none" if slack is None else f"{slack:.3f}"

    area, utilization = figures["area"]
    lines = [
        f"run                 {args.run}",
        f"cells               {figures['cells'][0]}",
        f"macros              {figures['macros'][0]}",
        f"area um2            {float(area):.0f}",
        f"utilization %       {utilization}",
        f"clock period ns     {period}",
        f"open nets           {open_nets}",
        f"constraint gaps     {len(gaps)}",
        f"drc violations      {route_drc} routed, {final_drc} filled",
    ]
    for corner in CORNERS:
        for check in CHECKS:
            lines.append(f"{check} slack {corner:4} ns {slack_text(check, corner)}")
    lines.append(f"run time s          {seconds}")
    lines += [f"FAIL {failure}" for failure in failures] or ["PASS"]
    text = "\n".join(lines) + "\n"
    args.output.write_text(text)
    print(text, end="")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

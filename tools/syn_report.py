#!/usr/bin/env python3
# ==============================================================================
# syn_report.py : synthesis summary from the gatesyn reports
# ==============================================================================

import argparse
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def fail(path, number, line, why):
    raise ReportError(f"{path}:{number}: {why}: {line.rstrip()}")


# ==============================================================================
# report_results and the slacks
# ==============================================================================

RESULT_PATTERNS = {
    "cells": r"cells (\d+)",
    "registers": r"registers (\d+)",
    "area": r"area ([\d.]+)",
    "worst_slack": r"worst slack (-?[\d.]+|none)",
    "total_negative_slack": r"total negative slack (-?[\d.]+)",
    "cpu": r"cpu ([\d.]+) s",
    "memory": r"peak memory (\d+) MB",
}
RESULT_NOTES = (r"# generated-by: .*", r"slacks are by ideal clocks .*")

# Worst and total negative slack at the clock of the constraints
SLACK_PATTERNS = {"worst_slack": r"worst slack (-?[\d.]+)", "total_negative_slack": r"tns (-?[\d.]+)"}


def parse_figures(path, patterns, notes=()):
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if any(re.fullmatch(note, line) for note in notes):
            continue
        for key, pattern in patterns.items():
            match = re.fullmatch(pattern, line)
            if match:
                figures[key] = match.group(1)
                break
        else:
            fail(path, number, line, "line not understood")
    missing = set(patterns) - set(figures)
    if missing:
        raise ReportError(f"{path}: no {', '.join(sorted(missing))}")
    return figures


# ==============================================================================
# report_cell_usage
# ==============================================================================


def parse_cells(path):
    usage = {"macros": 0, "macro_area": 0.0, "total": None, "kinds": {}}
    usage["chip_area"] = usage["sequential_area"] = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.strip() == "" or re.fullmatch(r"=== \S+ ===", line):
            continue
        if re.fullmatch(r"\s*\d+\s+- port(s| bits)", line):
            continue
        match = re.fullmatch(r"\s*Chip area for module '\\?\S+': ([\d.]+)", line)
        if match:
            usage["chip_area"] = float(match.group(1))
            continue
        match = re.fullmatch(r"\s*of which used for sequential elements: ([\d.]+) \([\d.]+%\)", line)
        if match:
            usage["sequential_area"] = float(match.group(1))
            continue
        match = re.fullmatch(r"\s*(\d+)\s+([\d.]+) cells", line)
        if match:
            usage["total"] = (int(match.group(1)), float(match.group(2)))
            continue
        match = re.fullmatch(r"\s*(\d+)\s+([\d.]+)\s+(\S+)", line)
        if not match:
            fail(path, number, line, "line not understood")
        count, area, cell = int(match.group(1)), float(match.group(2)), match.group(3)
        usage["kinds"][cell] = count
        if cell.startswith("RM_IHPSG13_"):
            usage["macros"] += count
            usage["macro_area"] += area
    for key in ("total", "chip_area", "sequential_area"):
        if usage.get(key) is None:
            raise ReportError(f"{path}: no {key.replace('_', ' ')}")
    return usage


# ==============================================================================
# report_checks, one path per unit
# ==============================================================================


def parse_paths(path):
    units = {}
    unit = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = re.fullmatch(r"== unit (\S+)", line)
        if match:
            unit = match.group(1)
            units[unit] = {"rows": 0}
            continue
        if unit is None:
            fail(path, number, line, "text before the first unit")
        entry = units[unit]
        if line.strip() == "":
            continue
        match = re.fullmatch(r"Endpoint (\S+), slack (-?[\d.]+)", line)
        if match:
            entry["end"], entry["slack"] = match.group(1), float(match.group(2))
            continue
        match = re.fullmatch(r"Startpoint (\S+), (rising|falling) edge of (\S+)", line)
        if match:
            entry["start"] = match.group(1)
            continue
        match = re.fullmatch(r"Startpoint (\S+)", line)
        if match:
            entry["start"] = match.group(1)
            continue
        if re.fullmatch(r"\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net", line):
            continue
        if re.fullmatch(r"\s+-?[\d.]+\s+-?[\d.]+ [v^]\s+\d+\s+[\d.]+\s+[\d.]+\s+\S+ -> \S+ \(\S+\) \S+", line):
            entry["rows"] += 1
            continue
        if re.fullmatch(r"\s+-?[\d.]+\s+-?[\d.]+ [v^]\s+\d+\s+[\d.]+\s+[\d.]+\s+\S+ \(port\) \S+", line):
            continue
        if re.fullmatch(r"\s+-?[\d.]+\s+-?[\d.]+\s+input delay and latency", line):
            entry["from_port"] = True
            continue
        match = re.fullmatch(r"\s+(-?[\d.]+)\s+arrival at \S+ \(\S+\)", line)
        if match:
            entry["arrival"] = float(match.group(1))
            continue
        match = re.fullmatch(r"\s+(-?[\d.]+)\s+required", line)
        if match:
            entry["required"] = float(match.group(1))
            continue
        if re.fullmatch(r"\s+-?[\d.]+\s+slack \((met|violated)\)", line):
            continue
        fail(path, number, line, "line not understood")
    for unit, entry in list(units.items()):
        if entry["rows"] == 0 and "end" not in entry:
            del units[unit]
            continue
        missing = {"start", "end", "slack", "arrival", "required"} - set(entry)
        if missing:
            raise ReportError(f"{path}: unit {unit} has a path without {', '.join(sorted(missing))}")
        # Without an input port, the first row is the launching register
        entry["depth"] = entry["rows"] if entry.get("from_port") else max(entry["rows"] - 1, 0)
    return units


# ==============================================================================
# Log note with the layout estimate
# ==============================================================================


def parse_estimate(path, period):
    """Period that the layout estimate of the speed build reaches"""
    pattern = (
        r"Note: \[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
        r"the period comes to ([\d.]+) ns under a clock of ([\d.]+) ns"
    )
    for line in path.read_text().splitlines():
        match = re.match(pattern, line)
        if match:
            break
    else:
        raise ReportError(f"{path}: no FLOW-040 note of the period reached")
    reached, clock = float(match.group(4)), float(match.group(5))
    if abs(clock - float(period)) > 0.005:
        raise ReportError(f"{path}: FLOW-040 times a clock of {clock} ns, not {period} ns")

    # The note gives two decimals, so a period equal to the clock there may miss it
    return {"period": reached, "met": reached < clock}


# ==============================================================================
# Summary
# ==============================================================================


def short(name):
    return re.sub(r"\$_\w+_/", "/", name)


def write_summary(args, results, slacks, usage, units, estimate, absent):
    cells, area = usage["total"]
    lines = [
        f"Synthesis of {args.top} at the slow corner",
        "",
        "Summary",
        f"  {'run time':<28} {args.seconds} s",
        f"  {'clock period':<28} {args.period} ns",
        f"  {'cells':<28} {cells}",
        f"  {'registers':<28} {results['registers']}",
        f"  {'SRAM macros':<28} {usage['macros']}",
        f"  {'area, all cells (um2)':<28} {area:.0f}",
        f"  {'area, SRAM macros (um2)':<28} {usage['macro_area']:.0f}",
        f"  {'area, standard cells (um2)':<28} {area - usage['macro_area']:.0f}",
        f"  {'area, registers (um2)':<28} {usage['sequential_area']:.0f}",
        f"  {'worst slack (ns)':<28} {slacks['worst_slack']:.4f}",
        f"  {'total negative slack (ns)':<28} {slacks['total_negative_slack']:.4f}",
        f"  {'estimated period (ns)':<28} {estimate['period']:.2f}",
        "",
        "Worst path ending in each unit (ideal clock, wires by fan-out)",
        f"  {'unit':<26} {'slack':>8} {'depth':>6}  start -> end",
    ]
    for unit, entry in units.items():
        lines.append(
            f"  {unit:<26} {entry['slack']:>8.3f} {entry['depth']:>6}  "
            f"{short(entry['start'])} -> {short(entry['end'])}"
        )
    for unit in absent:
        lines.append(f"  {unit:<26} {'-':>8} {'-':>6}  no timed path in the netlist")
    failing = [unit for unit, entry in units.items() if entry["slack"] < 0]
    lines.append("")
    if absent:
        lines.append(f"FAIL  no timed path for {', '.join(absent)}")
    if failing:
        lines.append(f"FAIL  setup missed in {', '.join(failing)}")
    negative = slacks["worst_slack"] < 0 or slacks["total_negative_slack"] < 0
    if negative:
        lines.append("FAIL  negative slack in the design")
    if not estimate["met"]:
        lines.append("FAIL  layout estimate misses the clock")
    passed = not absent and not failing and not negative and estimate["met"]
    if passed:
        lines.append("PASS  setup met in every unit and by the layout estimate")
    text = "\n".join(lines) + "\n"
    args.output.write_text(text)
    sys.stdout.write(text)
    return passed


def main():
    parser = argparse.ArgumentParser(description="Synthesis summary")
    parser.add_argument("--top", default="dwk_top")
    parser.add_argument("--dir", type=Path, required=True)
    parser.add_argument("--log", type=Path, required=True)
    parser.add_argument("--units", required=True, help="units that must have a path")
    parser.add_argument("--period", required=True)
    parser.add_argument("--seconds", required=True)
    parser.add_argument("--output", type=Path, required=True)
    args = parser.parse_args()

    try:
        results = parse_figures(args.dir / "results.txt", RESULT_PATTERNS, RESULT_NOTES)
        usage = parse_cells(args.dir / "cells.txt")
        units = parse_paths(args.dir / "unit_paths.txt")
        slacks = {key: float(value) for key, value in
                  parse_figures(args.dir / "slacks.txt", SLACK_PATTERNS).items()}
        estimate = parse_estimate(args.log, args.period)
        absent = [unit for unit in args.units.split() if unit not in units]
    except (OSError, ReportError) as error:
        args.output.unlink(missing_ok=True)
        sys.exit(f"synthesis report: {error}")

    sys.exit(0 if write_summary(args, results, slacks, usage, units, estimate, absent) else 1)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# ==============================================================================
# coverage.py : line and branch coverage runs in Verilator
# ==============================================================================

import argparse
import collections
import os
import re
import shutil
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
from run_tests import (RUN_TIMES, heaviest_first, read_list, read_times,  # noqa: E402
                       record_times, verdict, weight)

# Options of every build. Assertions are on and delays run in the testbenches'
# own time unit, as in the simulator of the test suite. The fast path is
# compiled at -O1, because with the coverage counters a top-level build at the
# default -Os can take a quarter of an hour. At -O0 the fast path compiles in
# less than half the time and runs about four times as long, which pays off
# for the testbenches given by --unoptimized, whose rows run for seconds.
VERILATOR_OPTIONS = [
    "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--timescale", "1ns/1ps", "-Wno-fatal", "-Wno-lint", "-Wno-style",
]
BUILD_TIMEOUT = 3600
RUN_TIMEOUT = 3600
RECORD = re.compile(r"^C '(.*)' (\d+)$")


# ==============================================================================
# File lists and exclusions
# ==============================================================================

def list_files(path):
    """Source files named by a file list and the lists it includes."""
    files = []
    with open(path) as handle:
        words = handle.read().split()
    index = 0
    while index < len(words):
        word = words[index]
        if word == "-f":
            files += list_files(words[index + 1])
            index += 2
            continue
        if not word.startswith(("-", "+")):
            files.append(os.path.normpath(word))
        index += 1
    return files


def read_exclusions(path):
    """Whole files and single lines left out, each with its reason."""
    files, lines, entries = {}, {}, []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in text.rstrip("\n").split("|")]
            if len(fields) != 3 or not all(fields):
                sys.exit(f"{path}:{number}: expected file | text, first ... last, or * | reason")
            name, pattern, reason = fields
            if not os.path.isfile(name):
                sys.exit(f"{path}:{number}: {name} does not exist")
            if pattern == "*":
                targets = list_files(name) if name.endswith(".f") else [os.path.normpath(name)]
                for target in targets:
                    files[target] = reason
                entries.append((number, name, "*", reason, None))
                continue
            first, _, last = (part.strip() for part in pattern.partition("..."))
            with open(name) as source:
                text_lines = source.read().splitlines()
            found = [index for index, line in enumerate(text_lines, 1) if first in line]
            if len(found) != 1:
                sys.exit(f"{path}:{number}: '{first}' is on {len(found)} lines of {name}, "
                         "expected exactly one")
            end = found[0]
            if last:
                ends = [index for index in range(found[0], len(text_lines) + 1)
                        if last in text_lines[index - 1]]
                if not ends:
                    sys.exit(f"{path}:{number}: '{last}' is not found after line {found[0]} "
                             f"of {name}")
                end = ends[0]
            for line in range(found[0], end + 1):
                lines[(os.path.normpath(name), line)] = (number, reason)
            entries.append((number, name, pattern, reason, (found[0], end)))
    return files, lines, entries


# ==============================================================================
# Builds and runs
# ==============================================================================

def build(key, folder, jobs, level):
    top, lists = key
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    command = ["verilator"] + VERILATOR_OPTIONS + ["-MAKEFLAGS", f"OPT_FAST={level}",
                                                   "--top-module", top, "-Mdir", folder,
                                                   "-j", str(jobs)]
    for file_list in lists:
        command += ["-f", file_list]
    start = time.monotonic()
    with open(os.path.join(folder, "build.log"), "w") as log:
        try:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, timeout=BUILD_TIMEOUT)
            reason = None if result.returncode == 0 else f"Verilator exit code {result.returncode}"
        except subprocess.TimeoutExpired:
            reason = f"build time-out after {BUILD_TIMEOUT} s"
    if reason is None and not os.path.isfile(os.path.join(folder, f"V{top}")):
        reason = "no executable built"
    return key, reason, time.monotonic() - start


def run(test, executable, folder):
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    start = time.monotonic()

    if test["generator"]:
        command = test["generator"].replace("{dir}", folder)
        with open(os.path.join(folder, "generator.log"), "w") as log:
            result = subprocess.run(command, shell=True, stdout=log, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL)
        if result.returncode != 0:
            return test, f"generator exit code {result.returncode}", time.monotonic() - start

    data = os.path.join(folder, "coverage.dat")
    command = [executable, f"+verilator+seed+{test['seed']}",
               f"+verilator+coverage+file+{data}", f"+test_dir={folder}"]
    command += test["plusargs"].split()
    log_path = os.path.join(folder, "sim.log")
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, timeout=RUN_TIMEOUT)
            reason = verdict(log_path, result.returncode)
        except subprocess.TimeoutExpired:
            reason = f"time-out after {RUN_TIMEOUT} s"
    if reason is None and not os.path.isfile(data):
        reason = "no coverage data written"
    return test, reason, time.monotonic() - start


# ==============================================================================
# Figures
# ==============================================================================

def read_points(path):
    """Coverage points of the merged data, summed over instances."""
    points = collections.Counter()
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = RECORD.match(text)
            if not match:
                sys.exit(f"{path}:{number}: unparsed coverage record")
            fields = {}
            for pair in match.group(1).split("\x01"):
                if pair:
                    name, _, value = pair.partition("\x02")
                    fields[name] = value
            if not {"f", "l", "t"} <= fields.keys():
                sys.exit(f"{path}:{number}: coverage record without file, line or type")
            point = (os.path.normpath(fields["f"]), int(fields["l"]), fields.get("n", ""),
                     fields["t"], fields.get("o", ""))
            points[point] += int(match.group(2))
    return points


def unit_of(path):
    parts = path.split(os.sep)
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def summarize(points, excluded_files, excluded_lines):
    counts = collections.defaultdict(lambda: [0, 0, 0, 0])
    dropped = collections.Counter()
    covers = []
    for (path, line, _, kind, comment), count in sorted(points.items()):
        if kind not in ("line", "branch"):
            covers.append((path, line, kind, comment, count))
            continue
        if not path.startswith("rtl" + os.sep):
            continue
        if path in excluded_files:
            continue
        if (path, line) in excluded_lines:
            dropped[excluded_lines[(path, line)][0]] += 1
            continue
        figures = counts[unit_of(path)]
        offset = 0 if kind == "line" else 2
        figures[offset] += count > 0
        figures[offset + 1] += 1
    return counts, dropped, covers


def report(counts, target):
    print(f"{'unit':<8} {'lines':>15} {'%':>7} {'branches':>15} {'%':>7}")
    total = [0, 0, 0, 0]
    for unit in sorted(counts):
        figures = counts[unit]
        total = [a + b for a, b in zip(total, figures)]
        print(f"{unit:<8} {figures[0]:>7}/{figures[1]:<7} {percent(*figures[:2]):>6.1f}% "
              f"{figures[2]:>7}/{figures[3]:<7} {percent(*figures[2:]):>6.1f}%")
    line_percent = percent(*total[:2])
    branch_percent = percent(*total[2:])
    print(f"{'total':<8} {total[0]:>7}/{total[1]:<7} {line_percent:>6.1f}% "
          f"{total[2]:>7}/{total[3]:<7} {branch_percent:>6.1f}%")
    return line_percent >= target and branch_percent >= target and total[1] > 0 and total[3] > 0


# ==============================================================================
# Main
# ==============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--report-only", action="store_true",
                        help="summarize the runs already in the build folder")
    parser.add_argument("--reuse-builds", action="store_true",
                        help="run the executables already built, where there are any")
    parser.add_argument("--unoptimized", nargs="*", default=[],
                        help="testbench tops compiled at -O0")
    parser.add_argument("--times", default=RUN_TIMES, help="recorded seconds of each row")
    parser.add_argument("--record", action="store_true",
                        help="write the seconds of this run into the --times file")
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()
    os.chdir(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))

    for tool in ("verilator", "verilator_coverage"):
        if shutil.which(tool) is None:
            sys.exit(f"coverage: {tool} not found on PATH")
    excluded_files, excluded_lines, entries = read_exclusions(args.exclusions)

    rows = {test["name"]: test for test in read_list(args.list)}
    missing = [name for name in args.tests if name not in rows]
    if missing:
        sys.exit(f"coverage: not in {args.list}: {' '.join(missing)}")
    tests = [rows[name] for name in args.tests]
    for test in tests:
        if test["flags"]:
            sys.exit(f"coverage: {test['name']} has flags ({','.join(test['flags'])}), "
                     "which the coverage runs do not reproduce")

    # One build for each testbench top and set of file lists
    keys = {}
    for test in tests:
        key = (test["top"], tuple(test["lists"].split()))
        keys.setdefault(key, os.path.join(args.build, "build", test["name"]))

    # A row runs as soon as its build is done. A build is weighed with the
    # longest of its rows, so that the longest chain starts first.
    build_times = read_times(args.times, "build")
    run_times = read_times(args.times, "coverage")
    rows_of = collections.defaultdict(list)
    for test in tests:
        rows_of[(test["top"], tuple(test["lists"].split()))].append(test)
    taken = {"build": {}, "coverage": {}}
    failed = 0
    printing = threading.Lock()
    start = time.monotonic()

    def run_task(test):
        def task():
            nonlocal failed
            key = (test["top"], tuple(test["lists"].split()))
            executable = os.path.join(keys[key], f"V{test['top']}")
            _, reason, seconds = run(test, executable,
                                             os.path.join(args.build, "run", test["name"]))
            with printing:
                taken["coverage"][test["name"]] = seconds
                if reason is None:
                    print(f"PASS  {test['name']} ({seconds:.0f} s)", flush=True)
                else:
                    failed += 1
                    print(f"FAIL  {test['name']}: {reason}, see "
                          f"{os.path.join(args.build, 'run', test['name'])}", flush=True)
        return weight(run_times, test["name"]), task

    def build_task(key):
        def task():
            nonlocal failed
            folder = keys[key]
            if not (args.reuse_builds and os.path.isfile(os.path.join(folder, f"V{key[0]}"))):
                level = "-O0" if key[0] in args.unoptimized else "-O1"
                _, reason, seconds = build(key, folder, 1, level)
                label = f"{key[0]} ({' '.join(key[1])})"
                with printing:
                    taken["build"][os.path.basename(folder)] = seconds
                    if reason is not None:
                        failed += 1
                        print(f"FAIL  build of {label}: {reason}, see {folder}/build.log",
                              flush=True)
                        return []
                    print(f"BUILT {label} ({seconds:.0f} s)", flush=True)
            return [run_task(test) for test in rows_of[key]]
        chain = weight(build_times, os.path.basename(keys[key])) + max(
            weight(run_times, test["name"]) for test in rows_of[key])
        return chain, task

    if not args.report_only:
        heaviest_first([build_task(key) for key in keys], args.jobs)
        if args.record:
            for kind in ("build", "coverage"):
                recorded = read_times(args.times, kind)
                recorded.update(taken[kind])
                record_times(args.times, kind, recorded)
        if failed:
            return 1

    # Merged data and annotated sources
    data = [os.path.join(args.build, "run", test["name"], "coverage.dat") for test in tests]
    absent = [path for path in data if not os.path.isfile(path)]
    if absent:
        print(f"coverage: no data in {' '.join(absent)}", file=sys.stderr)
        return 1
    merged = os.path.join(args.build, "merged.dat")
    annotate = os.path.join(args.build, "annotate")
    shutil.rmtree(annotate, ignore_errors=True)
    for command in (["verilator_coverage", "--write", merged] + data,
                    ["verilator_coverage", "--annotate", annotate, "--annotate-min", "1",
                     merged]):
        result = subprocess.run(command, stdout=subprocess.DEVNULL, stderr=subprocess.PIPE,
                                text=True)
        if result.returncode != 0:
            print(f"coverage: {command[0]} exit code {result.returncode}\n{result.stderr}",
                  file=sys.stderr)
            return 1

    points = read_points(merged)
    counts, dropped, covers = summarize(points, excluded_files, excluded_lines)

    print()
    print("Exclusions")
    for number, name, pattern, reason, span in entries:
        if span is None:
            print(f"  {name}: {reason}")
            continue
        where = f"{name}:{span[0]}" + (f"-{span[1]}" if span[1] != span[0] else "")
        print(f"  {where}: {reason} ({dropped[number]} points)")

    print()
    print("Cover points")
    unreached = 0
    for path, line, kind, comment, count in covers:
        unreached += count == 0
        print(f"  {'reached' if count else 'MISSED '} {count:>10}  {path}:{line} {comment}")
    if not covers:
        print("  none in the design, checkers or testbenches")

    print()
    met = report(counts, args.target)
    print(f"rows run: {' '.join(test['name'] for test in tests)}")
    if not args.report_only:
        print(f"wall time {time.monotonic() - start:.0f} s")
    if unreached:
        print(f"coverage: {unreached} cover points not reached", file=sys.stderr)
    if not met:
        print(f"coverage: below the {args.target:.0f} % target", file=sys.stderr)
    return 0 if met and not unreached else 1


if __name__ == "__main__":
    sys.exit(main())

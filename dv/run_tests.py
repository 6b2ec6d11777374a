#!/usr/bin/env python3
# ==============================================================================
# run_tests.py : runs the simulation tests of the test list
# ==============================================================================

import argparse
import heapq
import itertools
import os
import shutil
import subprocess
import sys
import threading
import time

FIELDS = ("name", "top", "seed", "lists", "plusargs", "generator", "flags")
KNOWN_FLAGS = ("known-issue", "random-init")
RUN_TIMES = "dv/run_times.txt"


def read_list(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            values = [value.strip() for value in line.rstrip("\n").split("|")]
            if len(values) != len(FIELDS):
                sys.exit(f"{path}:{number}: expected {len(FIELDS)} fields, found {len(values)}")
            test = dict(zip(FIELDS, values))
            test["flags"] = [flag for flag in test["flags"].split(",") if flag]
            for flag in test["flags"]:
                if flag.split("=")[0] not in KNOWN_FLAGS:
                    sys.exit(f"{path}:{number}: unknown flag {flag}")
            if not (test["name"] and test["top"] and test["seed"].isdigit() and test["lists"]):
                sys.exit(f"{path}:{number}: name, top, seed and file lists are required")
            tests.append(test)
    names = [test["name"] for test in tests]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        sys.exit(f"{path}: duplicate test names: {' '.join(duplicates)}")
    return tests


# ==============================================================================
# Run times and order
# ==============================================================================

def read_times(path, kind):
    """Recorded seconds of one kind of row, by name."""
    times = {}
    if not os.path.exists(path):
        return times
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = text.split()
            if len(fields) != 3:
                sys.exit(f"{path}:{number}: expected kind, name and seconds")
            try:
                seconds = float(fields[2])
            except ValueError:
                sys.exit(f"{path}:{number}: {fields[2]} is not a number of seconds")
            if fields[0] == kind:
                times[fields[1]] = seconds
    return times


def record_times(path, kind, times):
    """Replaces the rows of one kind, keeping the other kinds."""
    kept = []
    if os.path.exists(path):
        with open(path) as handle:
            kept = [text for text in handle
                    if text.strip() and not text.lstrip().startswith("#")
                    and text.split()[0] != kind]
    rows = kept + [f"{kind:<10} {name:<32} {seconds:>7.0f}\n"
                   for name, seconds in sorted(times.items(), key=lambda item: -item[1])]
    with open(path, "w") as handle:
        handle.write("# " + "=" * 78 + "\n")
        handle.write(f"# {os.path.basename(path)} : seconds of each row in a recorded run\n")
        handle.write("# " + "=" * 78 + "\n")
        handle.write("#\n")
        handle.write("# Written by dv/run_tests.py, dv/coverage/coverage.py and dv/mutants.py\n")
        handle.write("# with --record, each over its own kind. The runners start the longest\n")
        handle.write("# rows first, and a row missing here with the longest.\n\n")
        handle.write(f"# {'kind':<8} {'name':<32} {'seconds':>7}\n")
        handle.writelines(sorted(rows, key=lambda text: (text.split()[0], -float(text.split()[2]),
                                                          text.split()[1])))


def weight(times, name):
    return times.get(name, float("inf"))


def heaviest_first(tasks, jobs):
    """Runs (weight, function) tasks on jobs threads, the heaviest ready task
    first. A function may return more tasks, which join the queue ahead of
    those of the same weight."""
    order = itertools.count()
    queue = [(-task_weight, next(order), function) for task_weight, function in tasks]
    heapq.heapify(queue)
    changed = threading.Condition()
    busy = 0
    errors = []

    def worker():
        nonlocal busy
        while True:
            with changed:
                while not queue and busy and not errors:
                    changed.wait()
                if not queue or errors:
                    changed.notify_all()
                    return
                function = heapq.heappop(queue)[2]
                busy += 1
            more = []
            try:
                more = function() or []
            except BaseException as error:
                errors.append(error)
            with changed:
                for task_weight, task in more:
                    heapq.heappush(queue, (-task_weight, -next(order), task))
                busy -= 1
                changed.notify_all()

    threads = [threading.Thread(target=worker) for _ in range(max(1, jobs))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    if errors:
        raise errors[0]


# ==============================================================================
# Runs
# ==============================================================================

def verdict(log_path, exit_code):
    with open(log_path, errors="replace") as handle:
        lines = handle.read().splitlines()
    if exit_code != 0:
        return f"simulator exit code {exit_code}"
    if any("ERROR" in line or "FATAL" in line for line in lines):
        return "ERROR or FATAL in the log"
    if "TEST PASSED" not in (line.strip() for line in lines):
        return "no TEST PASSED line"
    return None


def run_test(test, simulator, build_root):
    folder = os.path.join(build_root, test["name"])
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    start = time.monotonic()

    # Stimulus and expected files
    if test["generator"]:
        command = test["generator"].replace("{dir}", folder)
        with open(os.path.join(folder, "generator.log"), "w") as log:
            result = subprocess.run(command, shell=True, stdout=log, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL)
        if result.returncode != 0:
            return test, f"generator exit code {result.returncode}", folder, time.monotonic() - start

    # Simulation
    command = [simulator, "-t", test["top"], "-s", test["seed"]]
    for file_list in test["lists"].split():
        command += ["-l", file_list]
    for flag in test["flags"]:
        if flag.startswith("random-init="):
            command += ["-r", flag.split("=", 1)[1]]
    command += [f"+test_dir={folder}"] + test["plusargs"].split()
    log_path = os.path.join(folder, "sim.log")
    with open(log_path, "w") as log:
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL)
    return test, verdict(log_path, result.returncode), folder, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--sim", required=True, help="script that runs one simulation")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--only", nargs="*", help="run these tests alone")
    parser.add_argument("--times", default=RUN_TIMES, help="recorded seconds of each row")
    parser.add_argument("--record", action="store_true",
                        help="write the seconds of this run into the --times file")
    args = parser.parse_args()
    os.chdir(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

    tests = read_list(args.list)
    if args.only:
        missing = set(args.only) - {test["name"] for test in tests}
        if missing:
            sys.exit(f"not in {args.list}: {' '.join(sorted(missing))}")
        tests = [test for test in tests if test["name"] in args.only]
    if not tests:
        sys.exit(f"{args.list} holds no test")

    passed, failed, known = 0, 0, []
    seconds_taken = {}
    printing = threading.Lock()

    def one(test):
        nonlocal passed, failed
        test, reason, folder, seconds = run_test(test, args.sim, args.build)
        with printing:
            seconds_taken[test["name"]] = seconds
            if reason is None:
                passed += 1
                print(f"PASS  {test['name']} ({seconds:.1f} s)", flush=True)
            elif "known-issue" in test["flags"]:
                known.append(test["name"])
                print(f"KNOWN {test['name']}: {reason}, see {folder}", flush=True)
            else:
                failed += 1
                print(f"FAIL  {test['name']}: {reason}, see {folder}", flush=True)

    # Longest first, so that no long test starts near the end
    times = read_times(args.times, "test")
    heaviest_first([(weight(times, test["name"]), lambda test=test: one(test)) for test in tests],
                   args.jobs)
    if args.record:
        times.update(seconds_taken)
        record_times(args.times, "test", times)

    # Known issues fail without failing the target, and are counted apart
    if known:
        print(f"known issues still failing ({len(known)}): {' '.join(known)}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

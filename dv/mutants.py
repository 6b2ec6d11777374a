#!/usr/bin/env python3
# ==============================================================================
# mutants.py : draw and run one-line RTL faults
# ==============================================================================
"""Draws one-line faults into the mutant table and runs each against its test.

draw: picks lines of one unit with shuf (seeded), half from control logic and
half from datapath lines, and appends one row per line to the table. A row
leaves the table only when its line is gone or it does not build, and --kind
then draws its replacement of the same kind. Rows are never rewritten; later
draws only add rows.

run: applies each row to a copy of the tree and runs the row's test there.
The row's line is found by its old text, so edits elsewhere in the file do not
matter; a text found twice is taken nearest the recorded line, and a text no
longer found means the line is gone. The mutant is killed when the test fails
(a mismatch, an assertion or the testbench's cycle watchdog). A copy that does
not build, a generator failure and a wall-clock time-out are no kill.

A survivor is resolved in a second table, without touching its row: by a new
test that kills it, by an equivalence proof (an eqy file that reads the
design from rtl/dwk.f and the mutant from mutant/rtl.f, the same list with the
mutated file taken from mutant/ of the copy) or, for at most
two rows, by a waiver. A row passes when it is killed or proved equivalent.

The proofs take longer than the simulations, so --proofs selects the rows:
all of them, only the proved rows, or only the simulated rows. A row that is
not run is listed on its own line and is counted neither as passed nor as
failed.
"""

import argparse
import os
import re
import shutil
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import RUN_TIMES, heaviest_first, read_times, record_times, weight  # noqa: E402

COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]
TREE = ("rtl", "dv", "formal", "tools", "include", "Makefile")
MAX_WAIVED = 2
DESIGN_LIST = "rtl/dwk.f"

# Fixed operator list: (kind, pattern, replacement), tried in this order
OPERATORS = [
    ("control", r"==", "!="),
    ("control", r"!=", "=="),
    ("control", r"&&", "||"),
    ("control", r"\|\|", "&&"),
    ("control", r"(?<![<>=!])>=", ">"),
    ("control", r"(?<![<-])<(?![<=])", "<="),
    ("control", r"(?<![>=-])>(?![>=])", ">="),
    ("control", r"1'b1", "1'b0"),
    ("control", r"1'b0", "1'b1"),
    ("control", r"\bif \(", "if (!"),
    ("data", r"(?<![+=])\+(?![+=:])", "-"),
    ("data", r"(?<![-=<>])-(?![->=:])", "+"),
    ("data", r">>>", ">>"),
    ("data", r"\^(?!~)", "|"),
    ("data", r"(?<![~!])~(?!\^)", ""),
    ("data", r"<<<", ">>>"),
    ("data", r"(?<!<)<<(?![<=])", ">>"),
]

SKIP = re.compile(r"^\s*(//|import|module|endmodule|localparam|parameter|`|input|output|"
                  r"logic\s|typedef|assert|assume|cover|\)|\(|end\b|begin\b)")


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for text in handle:
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_row(path, row):
    new_file = not os.path.exists(path)
    with open(path, "a") as handle:
        if new_file:
            handle.write("# Deliberate test bugs: one-line RTL faults applied to a copy of the\n")
            handle.write("# tree, never to the product. Columns are tab separated.\n")
            handle.write("#" + "\t".join(COLUMNS) + "\n")
        handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def unit_files(unit):
    listing = f"rtl/{unit}/{unit}.f"
    with open(listing) as handle:
        return [line.strip() for line in handle
                if line.strip().endswith(".sv") and not line.strip().endswith("_chk.sv")]


def candidates(files, kind, taken):
    found = []
    for path in files:
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                if SKIP.match(text) or (path, number) in taken:
                    continue
                code = text.split("//")[0]
                if mutate(code, kind) is not None:
                    found.append(f"{path}:{number}")
    return found


def outside_brackets(code, position):
    depth = 0
    for character in code[:position]:
        depth += {"[": 1, "]": -1}.get(character, 0)
    return depth == 0


def mutate(text, kind):
    code, _, comment = text.partition("//")
    for op_kind, pattern, replacement in OPERATORS:
        if op_kind != kind:
            continue
        if pattern == r"\bif \(":
            new_code = re.sub(r"\bif \((.*)\)", r"if (!(\1))", code, count=1)
        else:
            # Widths and bit selects are left alone, so a mutant still builds
            spots = [match for match in re.finditer(pattern, code)
                     if outside_brackets(code, match.start())]
            if not spots:
                continue
            spot = spots[0]
            new_code = code[:spot.start()] + replacement + code[spot.end():]
        if new_code != code:
            return new_code + (("//" + comment) if comment else "")
    return None


def shuffled(items, seed):
    source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}",
                             "-nosalt", "-pbkdf2"], input=b"\0" * 65536,
                            capture_output=True, check=True).stdout
    path = os.path.join("build", "mutants", f"random_{seed}")
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "wb") as handle:
        handle.write(source)
    result = subprocess.run(["shuf", f"--random-source={path}"], input="\n".join(items),
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def draw(args):
    rows = read_table(args.table)
    taken = {(row["file"], int(row["line"])) for row in rows}
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    files = unit_files(args.unit)
    kinds = (("control", args.count - args.count // 2), ("data", args.count // 2))
    if args.kind:
        kinds = ((args.kind, args.count),)
    for kind, count in kinds:
        picked = 0
        for place in shuffled(candidates(files, kind, taken), f"{args.seed}-{args.unit}-{kind}"):
            if picked == count:
                break
            path, number = place.rsplit(":", 1)
            with open(path) as handle:
                old = handle.readlines()[int(number) - 1].rstrip("\n")
            new = mutate(old, kind)
            if new is None:
                continue
            row = {"id": f"M{next_id:02d}", "unit": args.unit, "kind": kind, "file": path,
                   "line": number, "old": old.strip(), "new": new.strip(), "test": args.test}
            write_row(args.table, row)
            taken.add((path, int(number)))
            next_id += 1
            picked += 1
            print(f"{row['id']} {path}:{number}\n  - {row['old']}\n  + {row['new']}")


def read_resolutions(path):
    resolutions = {}
    if not os.path.exists(path):
        return resolutions
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if len(fields) != 3 or not fields[2].strip():
                sys.exit(f"{path}:{number}: expected id, resolution and reason")
            kind, _, value = fields[1].partition(" ")
            if kind not in ("test", "equivalent", "waived") or (kind != "waived") != bool(value):
                sys.exit(f"{path}:{number}: resolution must be 'test NAME', 'equivalent FILE' or 'waived'")
            if fields[0] in resolutions:
                sys.exit(f"{path}:{number}: {fields[0]} is resolved twice")
            resolutions[fields[0]] = (kind, value, fields[2])
    waived = [key for key, value in resolutions.items() if value[0] == "waived"]
    if len(waived) > MAX_WAIVED:
        sys.exit(f"{path}: {len(waived)} rows waived, at most {MAX_WAIVED} are allowed")
    return resolutions


def row_check(row, resolutions):
    """The row's check as (kind, test or proof): its own test unless resolved."""
    kind, value = resolutions.get(row["id"], ("test", row["test"]))[:2]
    return kind, value


def locate(lines, row):
    """Index of the row's line: its old text, nearest the recorded line if repeated."""
    places = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not places:
        return None
    recorded = int(row["line"]) - 1
    return min(places, key=lambda index: (abs(index - recorded), index))


def copy_tree(root, folder):
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    for item in TREE:
        source = os.path.join(root, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(folder, item))
        elif os.path.exists(source):
            shutil.copy(source, folder)


def expand_list(folder, listing):
    """Files of a file list, nested lists opened, paths from the tree's root."""
    names = []
    with open(os.path.join(folder, listing)) as handle:
        for text in handle:
            text = text.split("//")[0].strip()
            if text.startswith("-f "):
                names += expand_list(folder, text[3:].strip())
            elif text and not text.startswith(("-", "+")):
                names.append(text)
    return names


def mutant_list(folder, path):
    """The design's file list with the mutated file taken from mutant/."""
    names = expand_list(folder, DESIGN_LIST)
    if path not in names:
        sys.exit(f"{path} is not in {DESIGN_LIST}")
    return [f"mutant/{name}" if name == path else name for name in names]


def run_test(folder, test, log_name, timeout):
    """Runs one test of the list in the copy: None when it passes, else the reason."""
    command = [sys.executable, "dv/run_tests.py", "--list", "dv/tests.list",
               "--sim", "tools/run_sim.sh", "--jobs", "1", "--only", test]
    try:
        result = subprocess.run(command, cwd=folder, capture_output=True, text=True,
                                timeout=timeout)
    except subprocess.TimeoutExpired:
        return "timed out"
    with open(os.path.join(folder, log_name), "w") as log:
        log.write(result.stdout + result.stderr)
    if result.returncode == 0:
        return None
    if "generator exit code" in result.stdout:
        return "generator failed"
    if not result.stdout.startswith("FAIL"):
        return "test did not run"
    return "failed"


def run_baseline(test, root, timeout):
    folder = os.path.join(root, "build", "mutants", f"baseline_{test}")
    copy_tree(root, folder)
    return test, run_test(folder, test, "baseline.log", timeout)


def run_one(row, resolution, baselines, root, timeout, threads=1):
    folder = os.path.join(root, "build", "mutants", row["id"])
    copy_tree(root, folder)

    # Row's line, wherever it moved
    target = os.path.join(folder, row["file"])
    if not os.path.exists(target):
        return "line gone (file removed)"
    with open(target) as handle:
        lines = handle.readlines()
    index = locate(lines, row)
    if index is None:
        return "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    moved = "" if index + 1 == int(row["line"]) else f" (now line {index + 1})"

    kind, value = resolution[:2] if resolution else ("test", row["test"])
    if kind == "waived":
        return "waived" + moved

    # An equivalent row keeps the original tree and puts the mutant beside it
    if kind == "equivalent":
        target = os.path.join(folder, "mutant", row["file"])
        os.makedirs(os.path.dirname(target), exist_ok=True)
    with open(target, "w") as handle:
        handle.writelines(lines)
    if kind == "equivalent":
        with open(os.path.join(folder, "mutant", "rtl.f"), "w") as handle:
            handle.writelines(f"{name}\n" for name in mutant_list(folder, row["file"]))

    # The simulator's elaboration of build D is the build check
    if kind == "test":
        build = subprocess.run(["tools/run_sim.sh", "-e", "-t", "dwk_top", "-l", "rtl/build_d.f"],
                               cwd=folder, capture_output=True, text=True)
        if build.returncode:
            return "does not build" + moved

    if kind == "equivalent":
        config = os.path.join(root, value)
        if not os.path.exists(config):
            return f"{value} is missing"
        try:
            proof = subprocess.run(["eqy", "-f", "-j", str(threads), "-d", "eqy", config], cwd=folder,
                                   capture_output=True, text=True, timeout=timeout)
        except subprocess.TimeoutExpired:
            return "proof timed out" + moved
        with open(os.path.join(folder, "eqy.log"), "w") as log:
            log.write(proof.stdout + proof.stderr)
        passed = os.path.exists(os.path.join(folder, "eqy", "PASS"))
        return ("proved equivalent" if proof.returncode == 0 and passed
                else "NOT PROVED") + moved

    if baselines.get(value):
        return f"{value} fails unmutated ({baselines[value]})" + moved
    reason = run_test(folder, value, "test.log", timeout)
    if reason == "failed":
        return "killed" + moved
    return ("SURVIVED" if reason is None else reason) + moved


def run(args):
    rows = [row for row in read_table(args.table) if not args.only or row["id"] in args.only]
    if not rows:
        sys.exit(f"{args.table} holds no row to run")
    if args.only and len(rows) != len(set(args.only)):
        missing = set(args.only) - {row["id"] for row in rows}
        sys.exit(f"not in {args.table}: {' '.join(sorted(missing))}")
    resolutions = read_resolutions(args.resolved)
    unknown = set(resolutions) - {row["id"] for row in read_table(args.table)}
    if unknown:
        sys.exit(f"{args.resolved} resolves rows that are not in the table: {' '.join(sorted(unknown))}")
    root = os.getcwd()
    jobs = max(1, args.jobs)

    # Rows of the other kind are named, never counted
    proved = [row for row in rows if row_check(row, resolutions)[0] == "equivalent"]
    if args.proofs == "skip":
        for row in proved:
            value = row_check(row, resolutions)[1]
            if not os.path.exists(value):
                sys.exit(f"{row['id']}: the proof {value} is missing")
        rows = [row for row in rows if row not in proved]
        skipped = proved
    elif args.proofs == "only":
        skipped = [row for row in rows if row_check(row, resolutions)[0] == "test"]
        rows = proved
    else:
        skipped = []
    if not rows:
        sys.exit("no row of the selection to run")

    # Every test must pass on the unmutated tree, or its kills mean nothing
    test_times = read_times(args.times, "test")
    tests = sorted({row_check(row, resolutions)[1] for row in rows
                    if row_check(row, resolutions)[0] == "test"})
    baselines = {}

    def baseline_task(test):
        def task():
            baselines[test] = run_baseline(test, root, args.timeout)[1]
        return weight(test_times, test), task

    heaviest_first([baseline_task(test) for test in tests], jobs)

    # Longest rows first. A proof solves its partitions on every core, which
    # it shares with the rows beside it, so that no core idles while a long
    # proof finishes alone.
    row_times = read_times(args.times, "mutant")
    threads = args.threads or os.cpu_count() or 1
    outcomes, taken = {}, {}
    printing = threading.Lock()

    def row_task(row):
        def task():
            start = time.monotonic()
            outcome = run_one(row, resolutions.get(row["id"]), baselines, root, args.timeout,
                              threads)
            seconds = time.monotonic() - start
            check = row_check(row, resolutions)[1] or "-"
            with printing:
                outcomes[row["id"]] = outcome
                taken[row["id"]] = seconds
                print(f"{row['id']} {row['unit']:5} {row['kind']:7} {os.path.basename(check):24} "
                      f"{outcome} ({seconds:.0f} s)", flush=True)
        return weight(row_times, row["id"]), task

    heaviest_first([row_task(row) for row in rows], jobs)
    if args.record:
        row_times.update(taken)
        record_times(args.times, "mutant", row_times)

    passed = failed = waived = 0
    for row in rows:
        outcome = outcomes[row["id"]]
        if outcome.startswith(("killed", "proved equivalent")):
            passed += 1
        elif outcome.startswith("waived"):
            waived += 1
        else:
            failed += 1

    if waived:
        print(f"{waived} waived, see {args.resolved}")
    if skipped and args.proofs == "skip":
        print(f"not run here, equivalence proofs of make mutant-proofs: "
              f"{' '.join(row['id'] for row in skipped)}")
    elif skipped:
        print(f"not run here, simulations of make mutants: "
              f"{' '.join(row['id'] for row in skipped)}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--resolved", default="dv/mutants_resolved.tsv")
    sub = parser.add_subparsers(dest="command", required=True)
    drawing = sub.add_parser("draw")
    drawing.add_argument("--unit", required=True)
    drawing.add_argument("--count", type=int, required=True)
    drawing.add_argument("--seed", default="dwarka")
    drawing.add_argument("--test", required=True)
    drawing.add_argument("--kind", choices=("control", "data"),
                         help="draw only this kind, to replace rows whose line is gone")
    running = sub.add_parser("run")
    running.add_argument("--jobs", type=int, default=os.cpu_count())
    running.add_argument("--only", nargs="*")
    running.add_argument("--timeout", type=int, default=600, help="wall-clock seconds per run")
    running.add_argument("--threads", type=int, default=0,
                         help="solver processes of one proof, by default the number of cores")
    running.add_argument("--proofs", choices=("all", "only", "skip"), default="all",
                         help="run the proved rows with the others, alone, or not at all")
    running.add_argument("--times", default=RUN_TIMES, help="recorded seconds of each row")
    running.add_argument("--record", action="store_true",
                         help="write the seconds of this run into the --times file")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())

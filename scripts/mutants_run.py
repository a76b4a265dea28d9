#!/usr/bin/env python3
"""Apply each row of the mutant table to a copy of the RTL and run the test that must catch it."""
import argparse
import concurrent.futures
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import time

COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
WAIVER_COLUMNS = ["id", "status", "reason", "eqy"]
MAX_WAIVED = 2
LINKED = ["Makefile", "dv", "lint", "scripts", "sw", "formal"]


def read_tsv(path, columns):
    if not path.exists():
        sys.exit(f"mutants: {path} not found")
    lines = path.read_text().splitlines()
    if not lines or lines[0].split("\t") != columns:
        sys.exit(f"mutants: {path} must start with the header {' '.join(columns)}")
    rows = []
    for number, line in enumerate(lines[1:], start=2):
        if not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) != len(columns):
            sys.exit(f"mutants: {path}:{number} has {len(fields)} columns, expected {len(columns)}")
        rows.append(dict(zip(columns, fields)))
    return rows


def make_tree(work, root):
    """Copy rtl/ and link the rest of the repository into work."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    shutil.copytree(root / "rtl", work / "rtl")
    for name in LINKED:
        if (root / name).exists():
            (work / name).symlink_to(root / name)


def run(command, cwd, log, timeout=None):
    """Run a command in its own process group, return its exit code or None on a time-out."""
    with log.open("a") as output:
        output.write(f"$ {' '.join(command)}\n")
        output.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=output, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def test_steps(test):
    kind, _, name = test.partition("/")
    if kind == "unit" and name:
        return [["unit-gen", "unit-build", f"UNIT={name}"]], [["unit-run", f"UNIT={name}"]]
    if kind == "top" and name:
        return [["top-build"], ["top-gen", f"TEST={name}"]], [["top-run", f"TEST={name}"]]
    return None, None


def build_and_run(work, test, make_vars, run_timeout):
    """Return 'build failed', 'timed out', 'failed' or 'passed' with the run time."""
    build_steps, run_steps = test_steps(test)
    log = work / "mutant.log"
    for step in build_steps:
        if run(["make", "--no-print-directory"] + step + make_vars, work, log) != 0:
            return "build failed", 0.0
    start = time.monotonic()
    for step in run_steps:
        code = run(["make", "--no-print-directory"] + step + make_vars, work, log, timeout=run_timeout)
        if code is None:
            return "timed out", time.monotonic() - start
        if code != 0:
            return "failed", time.monotonic() - start
    return "passed", time.monotonic() - start


def apply_mutant(work, row):
    path = work / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))
    return True


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=pathlib.Path, required=True)
    parser.add_argument("--waivers", type=pathlib.Path, required=True,
                        help="rows with status waived or equivalent, a reason, and for an equivalent row "
                        "the eqy file, run from the repository root, that proves it")
    parser.add_argument("--python", required=True, help="Python with galois for the vector generators")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=900.0, help="longest run time in seconds")
    parser.add_argument("--work", type=pathlib.Path, default=pathlib.Path("build/mutants"))
    args = parser.parse_args()

    root = pathlib.Path.cwd()
    rows = read_tsv(args.table, COLUMNS)
    waivers = {row["id"]: row for row in read_tsv(args.waivers, WAIVER_COLUMNS)}
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print(f"mutants: {args.table} has no rows to run")
        return 0

    # Check the waivers before spending time on runs
    waived = [row for row in waivers.values() if row["status"] == "waived"]
    if len(waived) > MAX_WAIVED:
        sys.exit(f"mutants: {len(waived)} rows waived, at most {MAX_WAIVED} are allowed")
    for row in waivers.values():
        if row["status"] not in ("waived", "equivalent") or not row["reason"].strip():
            sys.exit(f"mutants: waiver {row['id']} needs status waived or equivalent and a reason")
        if row["status"] == "equivalent" and not (root / row["eqy"]).is_file():
            sys.exit(f"mutants: waiver {row['id']} names no eqy file")

    # Keep lint warnings from failing mutant builds, since a fault often leaves a signal unused
    make_jobs = max(1, 4 // args.jobs)
    make_vars = [f"PYTHON={args.python}", f"JOBS={make_jobs}", f"TEST_TIMEOUT={int(args.timeout) + 60}",
                 "SIM_WARNINGS=-Wall -Wno-fatal"]

    # Run each named test once on the unchanged RTL, a few at a time
    tests = sorted({row["test"] for row in rows})
    for test in tests:
        if test_steps(test)[0] is None:
            sys.exit(f"mutants: test '{test}' must be unit/<unit> or top/<test>")

    def run_baseline(test):
        work = args.work / "baseline" / test.replace("/", "_")
        make_tree(work, root)
        print(f"mutants: baseline {test}", flush=True)
        return test, build_and_run(work, test, make_vars, args.timeout)

    baseline = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, (result, seconds) in pool.map(run_baseline, tests):
            baseline[test] = (result, seconds)
            print(f"mutants: baseline {test} {result} in {seconds:.0f} s", flush=True)

    def evaluate(row):
        work = args.work / row["id"]
        make_tree(work, root)
        if not apply_mutant(work, row):
            return row, "line gone", 0.0
        base_result, base_seconds = baseline[row["test"]]
        if base_result != "passed":
            return row, f"not run, {row['test']} {base_result} without the mutant", 0.0
        limit = min(args.timeout, 10 * base_seconds + 60)
        result, seconds = build_and_run(work, row["test"], make_vars, limit)
        outcome = {"build failed": "does not build", "timed out": "timed out", "failed": "killed",
                   "passed": "survived"}[result]
        if outcome == "killed":
            shutil.copy(work / "mutant.log", args.work / f"{row['id']}.log")
            shutil.rmtree(work)
        return row, outcome, seconds

    # Run the rows, a few at a time
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, seconds in pool.map(evaluate, rows):
            print(f"mutants: {row['id']} {row['file']}:{row['line']} {row['kind']} {outcome} "
                  f"({row['test']}, {seconds:.0f} s)", flush=True)
            results.append((row, outcome))

    # Accept survivors only with a waiver or an equivalence proof
    failures = 0
    counts = {}
    for row, outcome in results:
        counts[outcome] = counts.get(outcome, 0) + 1
        if outcome not in ("survived", "timed out") and not outcome.startswith("not run"):
            continue
        waiver = waivers.get(row["id"])
        if outcome.startswith("not run"):
            failures += 1
        elif waiver and waiver["status"] == "waived":
            print(f"mutants: {row['id']} {outcome}, waived: {waiver['reason']}")
        elif waiver and waiver["status"] == "equivalent":
            eqy_dir = args.work / row["id"] / "eqy"
            code = run(["eqy", "-f", waiver["eqy"], "-d", str(eqy_dir)], root, args.work / row["id"] / "eqy.log")
            if code == 0:
                print(f"mutants: {row['id']} {outcome}, proved equivalent by {waiver['eqy']}")
            else:
                print(f"mutants: {row['id']} {outcome}, equivalence proof {waiver['eqy']} did not pass")
                failures += 1
        else:
            print(f"mutants: {row['id']} {outcome}, needs a test that catches it: {row['old']} -> {row['new']}")
            failures += 1
    for outcome in ("does not build", "line gone"):
        for row, result in results:
            if result == outcome:
                print(f"mutants: {row['id']} {outcome}, remove the row from {args.table}")
    print("mutants: " + ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))
    print(f"mutants: {'FAIL' if failures else 'PASS'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

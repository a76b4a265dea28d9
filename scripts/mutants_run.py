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
import threading
import time

COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
WAIVER_COLUMNS = ["id", "status", "reason", "eqy"]
MAX_WAIVED = 2
LINKED = ["Makefile", "dv", "lint", "scripts", "sw", "formal"]
RUNTIME_OBJECTS = ["verilated.o", "verilated_threads.o", "verilated_timing.o"]

print_lock = threading.Lock()


def report(message):
    with print_lock:
        print(f"mutants: {message}", flush=True)


def usable_cores():
    """Count the CPUs this process may run on, which taskset or a container can limit."""
    if hasattr(os, "sched_getaffinity"):
        return len(os.sched_getaffinity(0))
    return os.cpu_count() or 1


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


class Test:
    """Make steps of one named test and the folders its build writes."""

    def __init__(self, name):
        kind, _, target = name.partition("/")
        self.valid = kind in ("unit", "top") and bool(target)
        if kind == "unit":
            self.generate = [["unit-gen", f"UNIT={target}"]]
            self.build = [["unit-build", f"UNIT={target}"]]
            self.run = [["unit-run", f"UNIT={target}"]]
            self.objects = pathlib.Path("build/unit") / target / "obj"
        else:
            self.generate = [["top-gen", f"TEST={target}"]]
            self.build = [["top-build"]]
            self.run = [["top-run", f"TEST={target}"]]
            self.objects = pathlib.Path("build/top/obj")


def build_and_run(work, test, make_vars, run_timeout, generate=True):
    """Return 'build failed', 'timed out', 'failed' or 'passed' with the run time."""
    log = work / "mutant.log"
    for step in (test.generate if generate else []) + test.build:
        if run(["make", "--no-print-directory"] + step + make_vars, work, log) != 0:
            return "build failed", 0.0
    start = time.monotonic()
    for step in test.run:
        code = run(["make", "--no-print-directory"] + step + make_vars, work, log, timeout=run_timeout)
        if code is None:
            return "timed out", time.monotonic() - start
        if code != 0:
            return "failed", time.monotonic() - start
    return "passed", time.monotonic() - start


def reuse_baseline(baseline, work, test):
    """Copy the baseline's vectors and runtime objects into work, return the objects copied."""
    source = baseline / "build"
    for path in source.rglob("*"):
        relative = path.relative_to(source)
        if path.is_dir() or relative.suffix == ".log" or any(part.startswith("obj") for part in relative.parts):
            continue
        (work / "build" / relative).parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(path, work / "build" / relative)
    copied = []
    for name in RUNTIME_OBJECTS:
        found = baseline / test.objects / name
        if found.exists():
            (work / test.objects).mkdir(parents=True, exist_ok=True)
            shutil.copy2(found, work / test.objects / name)
            shutil.copy2(found.with_suffix(".d"), work / test.objects / found.with_suffix(".d").name)
            copied.append(name)
    return copied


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


def prove(root, work, row, eqy_file, jobs, timeout):
    """Run the eqy proof of one row in a copy whose rtl/ holds the mutant and gold/ the original."""
    tree = work / "eqy" / row["id"]
    make_tree(tree, root)
    if not apply_mutant(tree, row):
        return "line gone"
    (tree / "gold").symlink_to(root / "rtl")
    log = tree / "eqy.log"
    report(f"{row['id']} proving equivalence with {eqy_file}")
    start = time.monotonic()
    code = run(["eqy", "-f", str(root / eqy_file), "-d", "eqy", "-j", str(jobs)], tree, log, timeout=timeout)
    seconds = time.monotonic() - start
    if code == 0 and (tree / "eqy" / "PASS").exists():
        return f"proved equivalent by eqy in {seconds:.0f} s"
    if code is None:
        return f"eqy timed out after {seconds:.0f} s"
    reasons = [line.split("] run: ", 1)[-1] for line in log.read_text().splitlines() if "Could not prove" in line]
    return "eqy did not prove it: " + ("; ".join(reasons) or f"exit code {code}, see {log}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=pathlib.Path, required=True)
    parser.add_argument("--waivers", type=pathlib.Path, required=True,
                        help="rows with status waived or equivalent, a reason, and for an equivalent row "
                        "the eqy file that proves it")
    parser.add_argument("--python", required=True, help="Python with galois for the vector generators")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--jobs", type=int, default=usable_cores(), help="mutants built and run at once")
    parser.add_argument("--opt", default="-O0", help="C++ optimization of the models, baselines included")
    parser.add_argument("--timeout", type=float, default=900.0, help="longest run time in seconds")
    parser.add_argument("--eqy-timeout", type=float, default=1200.0, help="longest eqy proof in seconds")
    parser.add_argument("--prove-only", action="store_true", help="run only the eqy proofs of equivalent rows")
    parser.add_argument("--work", type=pathlib.Path, default=pathlib.Path("build/mutants"))
    args = parser.parse_args()

    root = pathlib.Path.cwd()
    args.work = args.work.resolve()
    stage_start = time.monotonic()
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

    tests = {name: Test(name) for name in sorted({row["test"] for row in rows})}
    for name, test in tests.items():
        if not test.valid:
            sys.exit(f"mutants: test '{name}' must be unit/<unit> or top/<test>")

    # Split the cores this process may use between parallel builds, and keep lint warnings from
    # failing them, since a fault often leaves a signal unused
    cores = usable_cores()
    make_vars = [f"PYTHON={args.python}", f"JOBS={max(1, cores // args.jobs)}",
                 f"TEST_TIMEOUT={int(args.timeout) + 60}", "SIM_WARNINGS=-Wall -Wno-fatal"]
    if not args.prove_only:
        report(f"{len(rows)} rows, {len(tests)} tests, {args.jobs} jobs on {cores} cores, models built with {args.opt}")
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)

    # Start the equivalence proofs first, since they are the longest jobs
    proofs = {}
    for row in rows:
        waiver = waivers.get(row["id"])
        if waiver and waiver["status"] == "equivalent":
            proofs[row["id"]] = pool.submit(prove, root, args.work, row, waiver["eqy"], 2, args.eqy_timeout)
    if args.prove_only:
        report(f"{len(proofs)} proofs, {args.jobs} jobs")
        failures = 0
        for mutant_id, future in proofs.items():
            result = future.result()
            report(f"{mutant_id} {result}")
            failures += not result.startswith("proved")
        pool.shutdown()
        report(f"{'FAIL' if failures else 'PASS'} in {time.monotonic() - stage_start:.0f} s")
        return 1 if failures else 0

    def run_baseline(name):
        work = args.work / "baseline" / name.replace("/", "_")
        make_tree(work, root)
        report(f"baseline {name}")
        opt = f"SIM_MAKE_ARGS=OPT_FAST={args.opt}"
        return name, build_and_run(work, tests[name], make_vars + [opt], args.timeout)

    def evaluate(row, base_seconds):
        work = args.work / row["id"]
        make_tree(work, root)
        if not apply_mutant(work, row):
            return row, "line gone", 0.0
        test = tests[row["test"]]
        baseline = args.work / "baseline" / row["test"].replace("/", "_")
        old = " ".join(f"--old-file={name}" for name in reuse_baseline(baseline, work, test))
        opt = f"SIM_MAKE_ARGS=OPT_FAST={args.opt} {old}".rstrip()
        limit = min(args.timeout, 10 * base_seconds + 60)
        result, seconds = build_and_run(work, test, make_vars + [opt], limit, generate=False)
        outcome = {"build failed": "does not build", "timed out": "timed out", "failed": "killed",
                   "passed": "survived"}[result]
        if outcome == "killed":
            shutil.copy(work / "mutant.log", args.work / f"{row['id']}.log")
            shutil.rmtree(work)
        report(f"{row['id']} {row['file']}:{row['line']} {row['kind']} {outcome} ({row['test']}, {seconds:.0f} s)")
        return row, outcome, seconds

    # Run each named test on the unchanged RTL, those with the most rows first, and start the
    # rows of a test once it passes
    rows_of = {name: sum(row["test"] == name for row in rows) for name in tests}
    baselines = [pool.submit(run_baseline, name) for name in sorted(tests, key=lambda name: -rows_of[name])]
    results = {}
    pending = []
    for future in concurrent.futures.as_completed(baselines):
        name, (result, seconds) = future.result()
        report(f"baseline {name} {result} in {seconds:.0f} s")
        for row in rows:
            if row["test"] != name:
                continue
            if result == "passed":
                pending.append(pool.submit(evaluate, row, seconds))
            else:
                results[row["id"]] = (row, f"not run, {name} {result} without the mutant")
    for future in pending:
        row, outcome, _ = future.result()
        results[row["id"]] = (row, outcome)
    pool.shutdown()

    # Accept survivors only with a waiver or an equivalence proof
    failures = 0
    counts = {}
    for row in rows:
        _, outcome = results[row["id"]]
        counts[outcome] = counts.get(outcome, 0) + 1
        if outcome.startswith("not run"):
            report(f"{row['id']} {outcome}")
            failures += 1
            continue
        if outcome not in ("survived", "timed out"):
            continue
        waiver = waivers.get(row["id"])
        if waiver and waiver["status"] == "waived":
            report(f"{row['id']} {outcome}, waived: {waiver['reason']}")
        elif waiver and waiver["status"] == "equivalent":
            proof = proofs[row["id"]].result()
            report(f"{row['id']} {outcome}, {proof}")
            failures += not proof.startswith("proved")
        else:
            report(f"{row['id']} {outcome}, needs a test that catches it: {row['old']} -> {row['new']}")
            failures += 1
    for outcome in ("does not build", "line gone"):
        for row in rows:
            if results[row["id"]][1] == outcome:
                report(f"{row['id']} {outcome}, remove the row from {args.table}")
    report(", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))
    report(f"{'FAIL' if failures else 'PASS'} in {time.monotonic() - stage_start:.0f} s")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Run the unit and top-level tests and summarize the results."""
import argparse
import concurrent.futures
import pathlib
import subprocess
import sys
import time


def read_known_failing(path):
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split(None, 1)
        if len(fields) < 2:
            sys.exit(f"run_tests: {path}:{number}: '{fields[0]}' has no reason")
        known[fields[0]] = fields[1]
    return known


def make(target, variables, log_prefix):
    command = ["make", "--no-print-directory", target] + [f"{name}={value}" for name, value in variables.items()]
    print(f"run_tests: {log_prefix}: make {target}", flush=True)
    run = subprocess.run(command, check=False, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    # Print each run whole, so parallel runs do not interleave
    print(f"run_tests: {log_prefix}: output of make {target}\n{run.stdout}", end="", flush=True)
    if run.returncode != 0:
        return False
    return "xfail" if f"test-top: {variables.get('TEST')} XFAIL" in run.stdout else True


def run_unit(unit, variables):
    name = f"unit/{unit}"
    start = time.monotonic()
    if not pathlib.Path(f"dv/unit/{unit}/tb.f").exists():
        print(f"run_tests: {name}: dv/unit/{unit} has no tb.f", flush=True)
        passed = False
    else:
        passed = make("unit-test", {**variables, "UNIT": unit}, name)
    return name, passed, time.monotonic() - start


def run_top(tests, variables, jobs):
    start = time.monotonic()
    built = make("top-build", variables, "top")
    build_time = time.monotonic() - start

    def one(test):
        name = f"top/{test}"
        begin = time.monotonic()
        passed = built and make("top-test", {**variables, "TEST": test}, name)
        return name, passed, time.monotonic() - begin

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(one, tests))
    if results:
        name, passed, seconds = results[0]
        results[0] = (name, passed, seconds + build_time)
    return results


def run_toggle(variables):
    name = "perf-toggle"
    start = time.monotonic()
    # The toggle build sets its own coverage options
    passed = make("perf-toggle", {key: value for key, value in variables.items() if key != "COVERAGE"}, name)
    return name, passed, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--top", nargs="*", default=[])
    parser.add_argument("--known-failing", type=pathlib.Path, default=pathlib.Path("dv/known_failing.txt"),
                        help="one test a line (unit/<unit> or top/<test>) followed by its reason")
    parser.add_argument("--make-var", action="append", default=[], help="NAME=VALUE passed to every make call")
    parser.add_argument("--jobs", type=int, default=4, help="tests run at the same time")
    parser.add_argument("--toggle", action="store_true", help="also run make perf-toggle in its own build")
    args = parser.parse_args()

    variables = dict(item.split("=", 1) for item in args.make_var)
    # The top-level testbench reads the same list and reports XFAIL itself
    known = {name: reason for name, reason in read_known_failing(args.known_failing).items()
             if name.startswith("unit/") or name == "perf-toggle"}
    results = []

    # Run the unit tests, the top-level tests and the toggle count side by side. The toggle count
    # takes a worker of its own, so that it does not hold up the other tests.
    workers = args.jobs + (1 if args.toggle else 0)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        toggle_run = pool.submit(run_toggle, variables) if args.toggle else None
        unit_runs = [pool.submit(run_unit, unit, variables) for unit in args.units]
        top_run = pool.submit(run_top, args.top, variables, args.jobs) if args.top else None
        results = [run.result() for run in unit_runs]
        if top_run is not None:
            results += top_run.result()
        if toggle_run is not None:
            results.append(toggle_run.result())

    if not results:
        sys.exit("run_tests: no tests to run")

    # Report
    passed_count = 0
    failed_count = 0
    known_count = 0
    print("run_tests: results")
    for name, passed, seconds in results:
        if passed == "xfail":
            status = "XFAIL (listed in dv/known_failing.txt)"
            known_count += 1
        elif passed and name in known:
            status = "PASS (listed as known failing, remove it from the list)"
            passed_count += 1
        elif passed:
            status = "PASS"
            passed_count += 1
        elif name in known:
            status = f"FAIL (known failing: {known[name]})"
            known_count += 1
        else:
            status = "FAIL"
            failed_count += 1
        print(f"  {name:32s} {seconds:7.1f} s  {status}")
    if known_count:
        print(f"test: {known_count} known failing tests ran and failed as listed")
    print(f"test: {passed_count} passed, {failed_count} failed")
    return 1 if failed_count else 0


if __name__ == "__main__":
    sys.exit(main())

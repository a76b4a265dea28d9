#!/usr/bin/env python3
"""Run the unit and top-level tests and summarize the results."""
import argparse
import os
import pathlib
import subprocess
import sys
import threading
import time

sys.path.append(str(pathlib.Path(__file__).resolve().parent.parent / "dv" / "model"))
import known_failing  # noqa: E402

print_lock = threading.Lock()


def say(text):
    """Print whole lines, so that parallel jobs do not interleave."""
    with print_lock:
        print(text, flush=True)


def usable_cores():
    """Count the CPUs this process may run on, which taskset or a container can limit."""
    if hasattr(os, "sched_getaffinity"):
        return len(os.sched_getaffinity(0))
    return os.cpu_count() or 1


def read_known_failing(path):
    """Test name to scope and reason, from the reader that the scenario generator also uses."""
    try:
        return known_failing.read(path)
    except known_failing.ListError as error:
        sys.exit(f"run_tests: {error}")


def make(target, variables, log_prefix):
    command = ["make", "--no-print-directory", target] + [f"{name}={value}" for name, value in variables.items()]
    say(f"run_tests: {log_prefix}: make {target}")
    run = subprocess.run(command, check=False, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    # Print each run whole, so parallel runs do not interleave
    say(f"run_tests: {log_prefix}: output of make {target}\n{run.stdout.rstrip()}")
    if run.returncode != 0:
        return False
    return "xfail" if f"test-top: {variables.get('TEST')} XFAIL" in run.stdout else True


class Job:
    """One make call, the cores it keeps busy and the jobs that must pass before it starts."""

    def __init__(self, name, target, variables, cores=1, after=()):
        self.name = name
        self.target = target
        self.variables = variables
        self.cores = cores
        self.after = list(after)
        self.passed = None
        self.seconds = 0.0
        self.started = 0.0

    def done(self):
        return self.passed is not None


def schedule(jobs, cores):
    """Start the jobs in list order whenever a core is free, each once its dependencies passed.

    A job whose dependency failed does not run and fails. Each job counts its own number of
    cores and starts while any core is free, so a build may take the last free core and go over
    the count for a while.
    """
    condition = threading.Condition()
    pending = list(jobs)
    state = {"used": 0, "running": 0}
    origin = time.monotonic()

    def work(job):
        start = time.monotonic()
        try:
            passed = make(job.target, job.variables, job.name)
        except OSError as error:
            say(f"run_tests: {job.name}: make did not start: {error}")
            passed = False
        with condition:
            job.seconds = time.monotonic() - start
            job.passed = passed
            state["used"] -= job.cores
            state["running"] -= 1
            condition.notify_all()

    cores = max(1, cores)
    with condition:
        while pending or state["running"]:
            changed = False
            for job in list(pending):
                if any(dependency.passed is False for dependency in job.after):
                    failed = ", ".join(dependency.name for dependency in job.after if dependency.passed is False)
                    say(f"run_tests: {job.name}: not run, {failed} failed")
                    job.passed = False
                    pending.remove(job)
                    changed = True
                    continue
                if not all(dependency.done() for dependency in job.after):
                    continue
                if state["used"] >= cores:
                    break
                pending.remove(job)
                state["used"] += job.cores
                state["running"] += 1
                job.started = time.monotonic() - origin
                threading.Thread(target=work, args=(job,), daemon=True).start()
                changed = True
            if not changed:
                condition.wait()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--top", nargs="*", default=[])
    parser.add_argument("--top-engines2", nargs="*", default=[],
                        help="top-level tests that also run on the build with two soft engines")
    parser.add_argument("--known-failing", type=pathlib.Path, default=pathlib.Path("dv/known_failing.txt"),
                        help="one test a line (unit/<unit> or top/<test>) followed by its scope "
                        "(rate or any) and its reason")
    parser.add_argument("--make-var", action="append", default=[], help="NAME=VALUE passed to every make call")
    parser.add_argument("--jobs", type=int, default=usable_cores(), help="cores that the tests share")
    parser.add_argument("--build-jobs", type=int, default=4, help="C++ compile jobs of each Verilator build")
    parser.add_argument("--build-cores", type=int, default=2,
                        help="cores a build is counted as, fewer than its compile jobs because it verilates on one")
    parser.add_argument("--first", nargs="*", default=[],
                        help="tests to start before the others if they run, longest first (unit/<unit> or top/<test>)")
    parser.add_argument("--toggle", action="store_true", help="also run make perf-toggle in its own build")
    parser.add_argument("--models", nargs="*", default=[],
                        help="also run these parts of make test-models, each as make models-<part>")
    args = parser.parse_args()

    variables = dict(item.split("=", 1) for item in args.make_var)
    variables["JOBS"] = str(args.build_jobs)
    build_cores = max(1, min(args.build_cores, args.jobs))
    # The top-level testbench reads the same list and reports XFAIL itself
    listed = read_known_failing(args.known_failing)
    known = {name: entry for name, entry in listed.items() if name.startswith("unit/") or name == "perf-toggle"}

    # List every test as one or more jobs. Each top-level test generates its scenario while the
    # shared build compiles, and runs once both are done.
    tests = {}
    if args.toggle:
        # The toggle build sets its own coverage options
        toggle_variables = {key: value for key, value in variables.items() if key != "COVERAGE"}
        tests["perf-toggle"] = [Job("perf-toggle", "perf-toggle", toggle_variables, build_cores)]
    if args.models:
        tests["models"] = [Job(f"models/{part}", f"models-{part}", variables) for part in args.models]
    for unit in args.units:
        tests[f"unit/{unit}"] = [Job(f"unit/{unit}", "unit-test", {**variables, "UNIT": unit}, build_cores)]
    builds = []
    for folder, names, engines in (("top", args.top, "1"), ("top-e2", args.top_engines2, "2")):
        if not names:
            continue
        build_variables = {**variables, "ENGINES": engines}
        # Measure coverage on the one-engine build only
        if engines != "1":
            build_variables["COVERAGE"] = ""
        build = Job(f"{folder}/build", "top-build", build_variables, build_cores)
        builds.append(build)
        for test in names:
            generate = Job(f"{folder}/{test}/gen", "top-gen", {**build_variables, "TEST": test})
            run = Job(f"{folder}/{test}", "top-run", {**build_variables, "TEST": test}, after=[build, generate])
            tests[f"{folder}/{test}"] = [generate, run]
    if not tests:
        sys.exit("run_tests: no tests to run")

    # Start the shared top-level builds, the toggle count and the model checks, which take
    # longest, then the named long tests and then the rest
    first = [name for name in dict.fromkeys(["perf-toggle", "models"] + args.first) if name in tests]
    jobs = list(builds)
    jobs += [job for name in first for job in tests[name]]
    jobs += [job for name, parts in tests.items() if name not in first for job in parts]
    print(f"run_tests: {len(tests)} tests on {args.jobs} cores, builds with {args.build_jobs} compile jobs",
          flush=True)
    start = time.monotonic()
    schedule(jobs, args.jobs)
    print(f"run_tests: every job ended after {time.monotonic() - start:.0f} s", flush=True)

    # Report
    passed_count = 0
    failed_count = 0
    known_count = 0
    print("run_tests: results (start and length of each job in seconds)")
    for build in builds:
        status = "PASS" if build.passed else "FAIL"
        print(f"  {build.name:32s} {build.started:7.1f} {build.seconds:7.1f} s  {status}")
    for name, parts in tests.items():
        passed = all(part.passed for part in parts)
        if passed and any(part.passed == "xfail" for part in parts):
            passed = "xfail"
        seconds = sum(part.seconds for part in parts)
        if passed == "xfail":
            entry = listed.get("top/" + name.split("/", 1)[-1])
            status = f"XFAIL (listed in dv/known_failing.txt, scope {entry.scope})" if entry else \
                "XFAIL (no longer in dv/known_failing.txt)"
            known_count += 1
        elif passed and name in known:
            status = "PASS (listed as known failing, remove it from the list)"
            passed_count += 1
        elif passed:
            status = "PASS"
            passed_count += 1
        elif name in known:
            status = f"FAIL (known failing, scope {known[name].scope}: {known[name].reason})"
            known_count += 1
        else:
            status = "FAIL"
            failed_count += 1
        print(f"  {name:32s} {parts[0].started:7.1f} {seconds:7.1f} s  {status}")
    if known_count:
        print(f"test: {known_count} known failing tests ran and failed as listed")
    print(f"test: {passed_count} passed, {failed_count} failed")
    return 1 if failed_count else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Sum the flop toggles of the design from Verilator toggle coverage and compare the runs."""
import argparse
import collections
import pathlib
import re
import sys

REGISTER_SUFFIX = "_r"
RAM_MODULES = ("bth_ram_sp", "bth_ram_tp")
RAM_CONTENTS = "mem_r"
WORKLOAD = re.compile(r"workload: (\d+) words, (\d+) symbols")


class CountError(Exception):
    pass


def fields_of(key):
    """The fields of one coverage point, keyed by their names."""
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def register_parts(point):
    """The names along a coverage point's signal, or None when it is not a register bit."""
    signal = point.rsplit(":", 1)[0]
    parts = [re.sub(r"\[.*?\]", "", part) for part in signal.split(".")]
    return parts if any(part.endswith(REGISTER_SUFFIX) for part in parts) else None


def count(path, dut):
    """Toggles of the design's registers, by first-level instance, and every instance seen."""
    if not path.is_file():
        raise CountError(f"{path} is missing")
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CountError(f"{path} is not a Verilator coverage file")
    by_unit = collections.Counter()
    scopes = set()
    points = 0
    for number, line in enumerate(lines[1:], start=2):
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise CountError(f"{path}:{number}: cannot parse '{line[:60]}'")
        fields = fields_of(match.group(1))
        scope = fields.get("h", "")
        module = fields.get("page", "").removeprefix("v_toggle/")
        if fields.get("t") != "toggle" or not (scope == dut or scope.startswith(dut + ".")):
            continue
        scopes.add(scope)
        parts = register_parts(fields.get("o", ""))
        if parts is None or module.startswith("tb_"):
            continue
        # Leave out the RAM contents, which a macro holds in silicon
        if module.startswith(RAM_MODULES) and RAM_CONTENTS in parts:
            continue
        points += 1
        unit = scope[len(dut) + 1:].split(".", 1)[0] or "(top)"
        by_unit[unit] += int(match.group(2))
    if points == 0:
        raise CountError(f"{path} has no register toggle points under {dut}")
    return by_unit, scopes


def symbols_of(log):
    if not log.is_file():
        raise CountError(f"{log} is missing")
    found = WORKLOAD.findall(log.read_text(errors="replace"))
    if not found:
        raise CountError(f"{log} has no workload line")
    return int(found[-1][1])


def measure(name, folder, dut):
    print(f"toggle_count: {name}: reading {folder}/coverage.dat", flush=True)
    by_unit, scopes = count(folder / "coverage.dat", dut)
    symbols = symbols_of(folder / "sim.log")
    total = sum(by_unit.values())
    if total == 0:
        raise CountError(f"{name}: no register toggled")
    print(f"toggle_count: {name}: {total} toggles over {symbols} symbols, {total / symbols:.1f} per symbol")
    return by_unit, scopes, symbols


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--hard", type=pathlib.Path, required=True, help="folder of the error-free policy 1 run")
    parser.add_argument("--soft", type=pathlib.Path, required=True, help="folder of the policy 2 run on the channel")
    parser.add_argument("--soft-clean", type=pathlib.Path, required=True,
                        help="folder of the policy 2 run on error-free words")
    parser.add_argument("--dut", default="tb_top.u_dut", help="hierarchy of the design")
    parser.add_argument("--soft-unit", default="u_sel", help="instance that shows the soft engine is present")
    parser.add_argument("--limit", type=float, default=0.20, help="largest passing ratio")
    args = parser.parse_args()

    # Count every run, so that each missing or empty one is reported
    runs = {}
    failed = False
    for name, folder in (("hard", args.hard), ("soft", args.soft), ("soft-clean", args.soft_clean)):
        try:
            runs[name] = measure(name, folder, args.dut)
        except CountError as error:
            print(f"toggle_count: {name}: FAIL {error}")
            failed = True
    if failed:
        return 1

    # Per-symbol toggles by first-level instance
    rates = {name: {unit: toggles / symbols for unit, toggles in by_unit.items()}
             for name, (by_unit, _, symbols) in runs.items()}
    units = sorted(set().union(*rates.values()), key=lambda unit: -rates["soft"].get(unit, 0.0))
    print(f"toggle_count: {'instance':16s} {'hard':>10s} {'soft':>10s} {'soft-clean':>10s}  (toggles per symbol)")
    for unit in units:
        print(f"toggle_count: {unit:16s} " + " ".join(f"{rates[name].get(unit, 0.0):10.2f}" for name in runs))
    totals = {name: sum(rate.values()) for name, rate in rates.items()}

    # The references mean something only once the soft engine is in the design
    present = all(f"{args.dut}.{args.soft_unit}" in runs[name][1] for name in ("soft", "soft-clean"))
    if not present:
        print(f"toggle_count: the soft-always references are not yet meaningful, {args.dut} has no "
              f"{args.soft_unit} instance, so no ratio is given")
        print("toggle_count: FAIL")
        return 1
    ratio = totals["hard"] / totals["soft"]
    clean_ratio = totals["hard"] / totals["soft-clean"]
    print(f"toggle_count: hard against soft-always at Es/N0 = 5.0 dB: {100 * ratio:.1f}% "
          f"(target at most {100 * args.limit:.0f}%)")
    print(f"toggle_count: hard against soft-always on error-free words: {100 * clean_ratio:.1f}% (reported)")
    if ratio > args.limit:
        print("toggle_count: FAIL ratio above target")
        return 1
    print("toggle_count: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())

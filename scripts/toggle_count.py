#!/usr/bin/env python3
"""Sum the flop toggles of the design from Verilator toggle coverage and compare the runs."""
import argparse
import collections
import pathlib
import re
import sys

WORKLOAD = re.compile(r"workload: (\d+) words, (\d+) symbols")
FLOP_CELL = re.compile(r"\$(a|s|al)?dff(e|sr|sre|ce)?$")
MACRO_MODULES = ("bth_ram_sp", "bth_ram_sp_masked", "bth_ram_tp")
MACRO_BITS = 4096


class CountError(Exception):
    pass


# Flop list

def sigspec_bits(text, widths):
    """Bit indices of each named wire in an RTLIL signal, such as '{ \\a [3:0] \\b }'."""
    bits = collections.defaultdict(set)
    tokens = text.replace("{", " { ").replace("}", " } ").split()
    index = 0
    while index < len(tokens):
        token = tokens[index]
        index += 1
        if token[0] not in "\\$":
            continue
        name = token[1:] if token[0] == "\\" else token
        if name not in widths:
            raise CountError(f"a flop drives {token}, which the flop list does not declare")
        low, high = 0, widths[name] - 1
        if index < len(tokens) and tokens[index].startswith("["):
            bounds = [int(bound) for bound in tokens[index][1:-1].split(":")]
            low, high = min(bounds), max(bounds)
            index += 1
        bits[name].update(range(low, high + 1))
    return bits


def read_rtlil(path):
    """Wire widths and cells of every module in an RTLIL file."""
    modules = {}
    module = None
    cell = None
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        words = line.split()
        if not words or words[0] in ("attribute", "autoidx") or words[0].startswith("#"):
            continue
        if words[0] == "module":
            module = {"wires": {}, "cells": []}
            modules[words[1].removeprefix("\\")] = module
        elif words[0] == "wire":
            if "offset" in words[1:-1] or "upto" in words[1:-1]:
                raise CountError(f"{path}:{number}: wire {words[-1]} does not count its bits from 0 upwards")
            width = int(words[words.index("width") + 1]) if "width" in words else 1
            module["wires"][words[-1].removeprefix("\\")] = width
        elif words[0] == "cell":
            cell = {"type": words[1], "name": words[2], "params": {}, "conns": {}}
            module["cells"].append(cell)
        elif words[0] == "parameter" and cell is not None:
            cell["params"][words[1].removeprefix("\\")] = " ".join(words[2:])
        elif words[0] == "connect" and cell is not None:
            cell["conns"][words[1].removeprefix("\\")] = " ".join(words[2:])
        elif words[0] == "connect":
            continue
        elif words[0] == "end":
            if cell is not None:
                cell = None
            else:
                module = None
        else:
            raise CountError(f"{path}:{number}: cannot parse '{line.strip()[:60]}'")
    return modules


def read_flops(path, top):
    """Flop bits and signal width by instance path and signal name, and the module of every instance."""
    if not path.is_file():
        raise CountError(f"{path} is missing")
    flops = {}
    types = {}
    memories = {}
    for name, module in read_rtlil(path).items():
        if name == top:
            kind, instance = top, ""
        elif f"${top}." in name:
            kind, instance = name.split(f"${top}.", 1)
        else:
            raise CountError(f"module {name} in {path} does not name its instance")
        types[instance] = kind
        bits = collections.defaultdict(set)
        widths = dict(module["wires"])
        memories[instance] = 0
        for cell in module["cells"]:
            if FLOP_CELL.match(cell["type"]):
                for wire, indices in sigspec_bits(cell["conns"]["Q"], module["wires"]).items():
                    bits[wire] |= indices
            elif cell["type"] != "$mem_v2":
                raise CountError(f"{path} lists the cell {cell['name']} of unknown type {cell['type']}")
            # Skip memories without a write port, which proc makes of case tables
            elif int(cell["params"]["WR_PORTS"]) > 0:
                memory = cell["params"]["MEMID"].strip('"').removeprefix("\\\\")
                widths[memory] = int(cell["params"]["SIZE"]) * int(cell["params"]["WIDTH"])
                bits[memory] = set(range(widths[memory]))
                memories[instance] += widths[memory]
        for signal in bits:
            if signal.startswith("$"):
                raise CountError(f"a flop of {instance or top} drives the unnamed net {signal}")
        flops[instance] = {signal: (widths[signal], indices) for signal, indices in bits.items()}

    # Leave out the RAMs that the silicon build places as SRAM macros, read register included
    for instance, kind in sorted(types.items()):
        size = memories[instance]
        if kind in MACRO_MODULES and size > MACRO_BITS:
            print(f"toggle_count: leaving out {instance} ({kind}, {size} bits), an SRAM macro in silicon")
            for inner in [other for other in flops if other == instance or other.startswith(instance + ".")]:
                del flops[inner]
    signals = sum(len(signals) for signals in flops.values())
    total = sum(len(indices) for signals in flops.values() for _, indices in signals.values())
    if signals == 0:
        raise CountError(f"{path} lists no flop")
    print(f"toggle_count: {signals} flop signals with {total} bits in {len(flops)} instances")
    return flops, types


# Coverage points

def fields_of(key):
    """The fields of one coverage point, keyed by their names."""
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def read_points(path, dut):
    """Toggle points under the design, grouped by scope, module and signal."""
    if not path.is_file():
        raise CountError(f"{path} is missing")
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CountError(f"{path} is not a Verilator coverage file")
    points = collections.defaultdict(dict)
    scopes = set()
    for number, line in enumerate(lines[1:], start=2):
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise CountError(f"{path}:{number}: cannot parse '{line[:60]}'")
        fields = fields_of(match.group(1))
        scope = fields.get("h", "")
        if fields.get("t") != "toggle" or not (scope == dut or scope.startswith(dut + ".")):
            continue
        scopes.add(scope)
        module = fields.get("page", "").removeprefix("v_toggle/").split("__", 1)[0]
        if module.startswith("tb_"):
            continue
        signal = fields.get("o", "").rsplit(":", 1)[0]
        key = (scope[len(dut) + 1:], module)
        count, number_of_points = points[key].get(signal, (0, 0))
        points[key][signal] = (count + int(match.group(2)), number_of_points + 1)
    return points, scopes


def unit_of(scope):
    """First-level instance of a scope, or the unit inside a soft engine (g_soft[0].u_soft.u_gmd)."""
    parts = scope.split(".")
    if parts[0].startswith("g_soft[") and len(parts) >= 3:
        return ".".join(parts[:3])
    return parts[0] or "(top)"


def scope_pattern(scope):
    """Verilator writes one scope for every instance of a module, with '*' where they differ."""
    return re.compile(".*".join(re.escape(part) for part in scope.split("*")) + "$")


def prefixes(signal):
    """The signal and every name above it, longest first (a.b[3].c, a.b[3], a.b, a)."""
    ends = [index for index, char in enumerate(signal) if char in ".["]
    return [signal] + [signal[:end] for end in reversed(ends)]


def flat_indices(suffixes, signal):
    """Bit numbers of a packed array's points, such as [3][7] of [3:0][7:0] for bit 31."""
    indices = {}
    for suffix in suffixes:
        if not re.fullmatch(r"(\[\d+\])+", suffix):
            raise CountError(f"{signal}{suffix} is not a bit of a packed array, so its flop bits cannot be matched")
        indices[suffix] = [int(number) for number in re.findall(r"\d+", suffix)]
    sizes = [max(position) + 1 for position in zip(*indices.values())]
    flat = {}
    for suffix, position in indices.items():
        number = 0
        for index, size in zip(position, sizes):
            number = number * size + index
        flat[suffix] = number
    return flat


def count(path, dut, flops, types):
    """Toggles of the flops by first-level instance, and every scope seen."""
    points, scopes = read_points(path, dut)
    by_type = collections.defaultdict(list)
    for instance, kind in types.items():
        if instance in flops:
            by_type[kind].append(instance)
    by_unit = collections.Counter()
    counted = collections.defaultdict(set)
    errors = []
    named = set()
    for (scope, module), signals in sorted(points.items()):
        pattern = scope_pattern(scope)
        instances = [instance for instance in by_type.get(module, []) if pattern.match(instance)]
        names = set().union(*(flops[instance] for instance in instances)) if instances else set()

        # Group the points under the flop signal that holds them
        bits = collections.defaultdict(dict)
        for signal, (toggle_count, number_of_points) in signals.items():
            flop = next((name for name in prefixes(signal) if name in names), None)
            if flop is None:
                register = re.match(r".*?_r(?=[.\[]|$)", signal)
                if instances and register:
                    named.add(f"{scope}.{register.group(0)}")
                continue
            if number_of_points != 2:
                errors.append(f"{scope}.{signal} has {number_of_points} toggle points, not 2")
            bits[flop][signal[len(flop):]] = toggle_count

        # Count the points of the flop bits of the instances that the scope names
        for flop, by_bit in bits.items():
            matches = [instance for instance in instances
                       if flop in flops[instance] and flops[instance][flop][0] == len(by_bit)]
            if not matches:
                found = sorted({flops[instance][flop][0] for instance in instances if flop in flops[instance]})
                errors.append(f"{scope}.{flop} has {len(by_bit)} toggle bits, the signal in the design {found}")
                continue
            held = {frozenset(flops[instance][flop][1]) for instance in matches}
            if len(held) != 1:
                errors.append(f"{scope}.{flop} names instances whose flops hold different bits")
                continue
            held = held.pop()
            if len(held) == len(by_bit):
                toggles = sum(by_bit.values())
            else:
                try:
                    flat = flat_indices(by_bit, f"{scope}.{flop}")
                except CountError as error:
                    errors.append(str(error))
                    continue
                toggles = sum(toggle_count for suffix, toggle_count in by_bit.items() if flat[suffix] in held)
            for instance in matches:
                counted[instance].add(flop)
            unit = unit_of(scope)
            by_unit[unit] += toggles

    # Every flop must be counted
    for instance, signals in sorted(flops.items()):
        for flop in sorted(set(signals) - counted[instance]):
            errors.append(f"flop {instance or '(top)'}.{flop} ({len(signals[flop][1])} bits) has no toggle points")
    if errors:
        for error in errors[:20]:
            print(f"toggle_count: {error}")
        raise CountError(f"{path}: {len(errors)} flops and toggle points do not match")
    return by_unit, scopes, named


def symbols_of(log):
    if not log.is_file():
        raise CountError(f"{log} is missing")
    found = WORKLOAD.findall(log.read_text(errors="replace"))
    if not found:
        raise CountError(f"{log} has no workload line")
    return int(found[-1][1])


def measure(name, folder, dut, flops, types):
    print(f"toggle_count: {name}: reading {folder}/coverage.dat", flush=True)
    by_unit, scopes, named = count(folder / "coverage.dat", dut, flops, types)
    if named and name == "hard":
        print(f"toggle_count: {len(named)} signals named like registers hold no flop and are not counted: "
              f"{', '.join(sorted(named))}")
    symbols = symbols_of(folder / "sim.log")
    total = sum(by_unit.values())
    if total == 0:
        raise CountError(f"{name}: no flop toggled")
    print(f"toggle_count: {name}: {total} toggles over {symbols} symbols, {total / symbols:.1f} per symbol")
    return by_unit, scopes, symbols


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--flops", type=pathlib.Path, required=True, help="flop list written by scripts/flop_list.tcl")
    parser.add_argument("--hard", type=pathlib.Path, required=True, help="folder of the error-free policy 1 run")
    parser.add_argument("--soft", type=pathlib.Path, required=True, help="folder of the policy 2 run on the channel")
    parser.add_argument("--soft-clean", type=pathlib.Path, help="folder of the policy 2 run on error-free words")
    parser.add_argument("--top", default="bth_top", help="module of the design")
    parser.add_argument("--dut", default="tb_top.u_dut", help="hierarchy of the design")
    parser.add_argument("--soft-unit", default="g_soft[0].u_soft.u_sel",
                        help="instance that shows the soft engine is present")
    parser.add_argument("--limit", type=float, default=0.20, help="largest passing ratio")
    args = parser.parse_args()

    try:
        flops, types = read_flops(args.flops, args.top)
    except CountError as error:
        print(f"toggle_count: FAIL {error}")
        return 1

    # Count every run, so that each missing or empty one is reported
    folders = [("hard", args.hard), ("soft", args.soft)]
    if args.soft_clean is not None:
        folders.append(("soft-clean", args.soft_clean))
    runs = {}
    failed = False
    for name, folder in folders:
        try:
            runs[name] = measure(name, folder, args.dut, flops, types)
        except CountError as error:
            print(f"toggle_count: {name}: FAIL {error}")
            failed = True
    if failed:
        return 1

    # Per-symbol toggles by first-level instance
    rates = {name: {unit: toggles / symbols for unit, toggles in by_unit.items()}
             for name, (by_unit, _, symbols) in runs.items()}
    units = sorted(set().union(*rates.values()), key=lambda unit: -rates["soft"].get(unit, 0.0))
    print(f"toggle_count: {'instance':16s} " + " ".join(f"{name:>10s}" for name in runs) + "  (toggles per symbol)")
    for unit in units:
        print(f"toggle_count: {unit:16s} " + " ".join(f"{rates[name].get(unit, 0.0):10.2f}" for name in runs))
    totals = {name: sum(rate.values()) for name, rate in rates.items()}

    # The references mean something only once the soft engine is in the design
    references = [name for name in runs if name != "hard"]
    soft_path = f"{args.dut}.{args.soft_unit}"
    if not all(any(scope_pattern(scope).match(soft_path) for scope in runs[name][1]) for name in references):
        print(f"toggle_count: the soft-always references are not yet meaningful, {args.dut} has no "
              f"{args.soft_unit} instance, so no ratio is given")
        print("toggle_count: FAIL")
        return 1
    ratio = totals["hard"] / totals["soft"]
    print(f"toggle_count: hard against soft-always at Es/N0 = 5.0 dB: {100 * ratio:.1f}% "
          f"(target at most {100 * args.limit:.0f}%)")
    if "soft-clean" in totals:
        clean_ratio = totals["hard"] / totals["soft-clean"]
        print(f"toggle_count: hard against soft-always on error-free words: {100 * clean_ratio:.1f}% (reported)")
    if ratio > args.limit:
        print("toggle_count: FAIL ratio above target")
        return 1
    print("toggle_count: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Layout and synthesis tables from the flow's reports."""
import argparse
import json
import math
import pathlib
import re
import sys

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")
SIZES = {"full": ("", ""), "reduced": ("-reduced", " SIZE=reduced")}
CHECK_LINE = re.compile(r"Worst (setup|hold) slack, (\w+) corner: (-?\d+\.\d+) ns")
COUNT_LINE = re.compile(r"(Signal nets|Unrouted nets): (\d+)")
ELAPSED_LINE = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.")
DRT_LINE = re.compile(r"\[INFO DRT-0199\]   Number of violations = (\d+)\.")
FAILED_LINE = re.compile(r"^Command (exited with non-zero status|terminated by signal) (\d+)$", re.MULTILINE)
ERROR_LINE = re.compile(r"^\[ERROR (\S+)\] (.*)$", re.MULTILINE)
MODULE_LINE = re.compile(r"^\s*module\s+(?:automatic\s+)?(\w+)", re.MULTILINE)
RTLIL_MODULE = re.compile(r"^((?:attribute .*\n)*)module \\(\S+)$", re.MULTILINE)
RTLIL_BOX = re.compile(r"^attribute \\(blackbox|whitebox) 1$", re.MULTILINE)
MARKDOWN_CODE = re.compile(r"`([^`]+)`")
RST_MARKUP = re.compile(r"[\\*`|]|_(?!\w)")
RST_BULLET = re.compile(r"[-*+](\s|$)")
SYNTH_LINES = {
    "Worst setup slack": r"(-?\d+\.\d+) ns",
    "Cell count": r"(\d+)",
    "SRAM macros": r"(\d+)",
    "Flops": r"(\d+)",
    "Area": r"(\d+\.\d+) um\^2",
}

# Stages whose metrics give the worst setup and hold slack of an unfinished run, latest first
TIMED_STAGES = (("5_1_grt", "globalroute"), ("4_1_cts", "cts"))

# Stages whose logs make up the run time, synthesis included
STAGE_LOGS = (
    "1_1_yosys_canonicalize", "1_2_yosys", "1_synth", "2_1_floorplan", "2_2_floorplan_macro",
    "2_3_floorplan_tapcell", "2_4_floorplan_pdn", "3_1_place_gp_skip_io", "3_2_place_iop",
    "3_3_place_gp", "3_4_place_resized", "3_5_place_dp", "4_1_cts", "5_1_grt", "5_2_route",
    "5_3_fillcell", "6_1_fill", "6_report", "6_1_merge",
)


class ReportError(Exception):
    pass


def read_text(path):
    try:
        return path.read_text(encoding="utf-8")
    except OSError as error:
        raise ReportError(f"{path}: {error.strerror}") from error


def read_metrics(path, keys):
    """Return the named numbers of a stage's metrics file."""
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    values = {}
    for key in keys:
        value = metrics.get(key)
        if not isinstance(value, (int, float)):
            raise ReportError(f"{path}: no number for {key}")
        values[key] = value
    return values


def read_checks(path):
    """Return the slack of each check and corner and the net counts."""
    slacks = {}
    counts = {}
    for number, line in enumerate(read_text(path).splitlines(), start=1):
        if not line.strip():
            continue
        match = CHECK_LINE.fullmatch(line)
        if match:
            key = match.group(1), match.group(2)
            if match.group(2) not in CORNERS:
                raise ReportError(f"{path}:{number}: unknown corner {match.group(2)}")
            if key in slacks:
                raise ReportError(f"{path}:{number}: second {key[0]} slack at the {key[1]} corner")
            slacks[key] = float(match.group(3))
            continue
        match = COUNT_LINE.fullmatch(line)
        if match:
            if match.group(1) in counts:
                raise ReportError(f"{path}:{number}: second line '{match.group(1)}'")
            counts[match.group(1)] = int(match.group(2))
            continue
        raise ReportError(f"{path}:{number}: cannot parse '{line[:60]}'")
    for check in ("setup", "hold"):
        for corner in CORNERS:
            if (check, corner) not in slacks:
                raise ReportError(f"{path}: no {check} slack at the {corner} corner")
    for name in ("Signal nets", "Unrouted nets"):
        if name not in counts:
            raise ReportError(f"{path}: no line '{name}'")
    return slacks, counts


def read_elapsed(path):
    """Return the run time of a stage log in seconds."""
    lines = [line for line in read_text(path).splitlines() if line.startswith("Elapsed time:")]
    if len(lines) != 1:
        raise ReportError(f"{path}: expected one elapsed time line, found {len(lines)}")
    match = ELAPSED_LINE.match(lines[0])
    if not match:
        raise ReportError(f"{path}: cannot parse '{lines[0][:60]}'")
    hours, minutes, seconds = match.groups()
    return int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)


def run_progress(logs):
    """Stages a run finished, in order, and the result of the stage that stopped it, if any."""
    finished = []
    for stage in STAGE_LOGS:
        path = logs / f"{stage}.log"

        # The flow writes a running stage to a .tmp.log and leaves the log of an earlier run
        # in place until the stage ends, so the stage counts as running
        if not path.is_file() or (logs / f"{stage}.tmp.log").is_file():
            break
        text = read_text(path)
        stop = FAILED_LINE.search(text)
        if stop:
            errors = ERROR_LINE.findall(text)
            if errors:
                return finished, "failed in {} ({}: {})".format(stage, *errors[-1])
            if stop.group(1) == "terminated by signal":
                return finished, f"failed in {stage} (signal {stop.group(2)})"
            raise ReportError(f"{path}: failed without an error line")
        if "Elapsed time:" not in text:
            break
        finished.append(stage)
    if not finished and not (logs / f"{STAGE_LOGS[0]}.log").is_file():
        raise ReportError(f"{logs}: no stage log")
    return finished, None


def finish_figures(work, unit):
    """Read the figures of a finished layout."""
    logs = work / "logs" / PLATFORM / unit / "base"
    reports = work / "reports" / PLATFORM / unit / "base"
    finish = read_metrics(
        logs / "6_report.json",
        ("finish__design__instance__count__stdcell", "finish__design__instance__area",
         "finish__design__instance__utilization"),
    )
    route = read_metrics(
        logs / "5_2_route.json",
        ("detailedroute__route__drc_errors", "detailedroute__antenna__violating__nets"),
    )
    drc = route["detailedroute__route__drc_errors"]
    listed = read_text(reports / "5_route_drc.rpt").count("violation type:")
    if listed != drc:
        raise ReportError(f"{reports / '5_route_drc.rpt'}: lists {listed} violations, metrics give {drc}")
    slacks, counts = read_checks(reports / "6_checks.rpt")
    seconds = sum(read_elapsed(logs / f"{stage}.log") for stage in STAGE_LOGS)
    return {
        "cells": finish["finish__design__instance__count__stdcell"],
        "utilization": finish["finish__design__instance__utilization"],
        "slacks": slacks,
        "signal": counts["Signal nets"],
        "unrouted": counts["Unrouted nets"],
        "drc": drc,
        "antenna": route["detailedroute__antenna__violating__nets"],
        "seconds": seconds,
    }


def finished_row(figures):
    """Result and figures of a finished layout."""
    misses = []
    if figures["unrouted"]:
        misses.append("unrouted nets")
    if figures["drc"]:
        misses.append("DRC")
    if figures["antenna"]:
        misses.append("antenna")

    # Count -0.000 as a miss, because the report rounds a small negative slack to it
    for check in ("setup", "hold"):
        if any(math.copysign(1, figures["slacks"][check, corner]) < 0 for corner in CORNERS):
            misses.append(check)
    result = "pass" if not misses else "miss: " + ", ".join(misses)
    return result, [
        f"{figures['cells']:,}",
        f"{100 * figures['utilization']:.1f}%",
        *(f"{figures['slacks'][check, corner]:+.3f}" for check in ("setup", "hold") for corner in CORNERS),
        f"{figures['unrouted']} of {figures['signal']:,}",
        str(figures["drc"]),
        str(figures["antenna"]),
        f"{figures['seconds'] / 60:.0f} min",
    ]


def unfinished_row(work, unit, finished, result):
    """Result and figures of a run that did not finish, from its last finished stage."""
    logs = work / "logs" / PLATFORM / unit / "base"
    if result is None:
        result = f"not finished, last stage {finished[-1]}" if finished else "not finished, no stage finished"
    seconds = sum(read_elapsed(logs / f"{stage}.log") for stage in finished)

    # Give the router's last count when detailed route started
    route_log = logs / "5_2_route.tmp.log"
    if not route_log.is_file():
        route_log = logs / "5_2_route.log"
    drc = "not reached"
    if route_log.is_file():
        counts = DRT_LINE.findall(read_text(route_log))
        drc = f"{int(counts[-1]):,} at the last iteration" if counts else "iteration 0 not finished"

    # Give the slack of the last stage that times the design
    slack = ["not timed"] * 4
    for stage, prefix in TIMED_STAGES:
        if stage in finished:
            metrics = read_metrics(logs / f"{stage}.json",
                                   (f"{prefix}__timing__setup__ws", f"{prefix}__timing__hold__ws"))
            setup = metrics[f"{prefix}__timing__setup__ws"]
            hold = metrics[f"{prefix}__timing__hold__ws"]
            slack = [f"{setup:+.3f} ({stage}, both corners)", "-", f"{hold:+.3f} ({stage}, both corners)", "-"]
            break
    return result, ["not reached", "not reached", *slack, "not reached", drc, "not reached",
                    f"{seconds / 60:.0f} min in finished stages"]


def layout_row(work, unit, size, command, missing_ok=False):
    """Read one layout into a table row, finished or not."""
    if not work.is_dir():
        if not missing_ok:
            raise ReportError(f"{work}: no work folder")
        return False, [f"`{unit}`", size, "not run, no work folder", *["not reached"] * 10, f"`{command}`"]
    finished, stop = run_progress(work / "logs" / PLATFORM / unit / "base")
    if len(finished) < len(STAGE_LOGS):
        result, cells = unfinished_row(work, unit, finished, stop)
    else:
        result, cells = finished_row(finish_figures(work, unit))
    return result == "pass", [f"`{unit}`", size, result, *cells, f"`{command}`"]


def rtl_modules(rtl_list, root):
    """Module names declared in the files of a nested file list, in list order."""
    modules = []
    for line in read_text(root / rtl_list).splitlines():
        entry = line.strip()
        if not entry or entry.startswith("//"):
            continue
        if entry.startswith("-f "):
            modules += rtl_modules(entry[3:].strip(), root)
            continue
        modules += MODULE_LINE.findall(read_text(root / entry))
    return modules


def layout_modules(work, unit):
    """Module names of the design that a layout's synthesis read and flattened into it."""
    path = work / "results" / PLATFORM / unit / "base" / "1_1_yosys_canonicalize.rtlil"
    names = set()
    for match in RTLIL_MODULE.finditer(read_text(path)):
        # Skip library cells, macros and the children laid out as blocks, which synthesis
        # reads as black boxes
        if RTLIL_BOX.search(match.group(1)):
            continue
        names.add(match.group(2).split("$")[0])
    if unit not in names:
        raise ReportError(f"{path}: no module {unit}")
    return names


def synth_row(folder, unit, arguments=""):
    """Read one unit's synthesis figures into a table row."""
    text = read_text(folder / "report.txt")
    values = {}
    for name, pattern in SYNTH_LINES.items():
        match = re.search(rf"^{name}: {pattern}$", text, re.MULTILINE)
        if not match:
            raise ReportError(f"{folder / 'report.txt'}: no line '{name}'")
        values[name] = match.group(1)
    return [
        f"`{unit}`",
        f"{int(values['Cell count']):,}",
        f"{int(values['Flops']):,}",
        values["SRAM macros"],
        f"{float(values['Area']):,.0f}",
        f"{float(values['Worst setup slack']):+.3f}",
        f"`make synth TOP={unit}{arguments}`",
    ]


def split_size(entry):
    """Unit, size, work folder name and make arguments of a UNIT[:SIZE] entry."""
    unit, _, size = entry.partition(":")
    size = size or "full"
    if size not in SIZES:
        raise ReportError(f"{entry}: size must be one of {', '.join(SIZES)}")
    suffix, arguments = SIZES[size]
    return unit, size, unit + suffix, arguments


def markdown_table(header, rows):
    lines = ["| " + " | ".join(header) + " |", "|" + "---|" * len(header)]
    lines += ["| " + " | ".join(row) + " |" for row in rows]
    return "\n".join(lines)


def rst_text(text):
    """Escape the inline markup and list bullets of plain RST text."""
    text = RST_MARKUP.sub(r"\\\g<0>", text)
    if RST_BULLET.match(text):
        text = "\\" + text
    return text


def rst_cell(cell):
    """An RST cell from a Markdown one, with its code spans as literals."""
    parts = MARKDOWN_CODE.split(cell)
    for index, part in enumerate(parts):
        parts[index] = f"``{part}``" if index % 2 else rst_text(part)
    return "".join(parts)


def rst_table(header, rows, title=None):
    lines = [".. list-table::" + (f" {rst_text(title)}" if title else ""), "   :header-rows: 1", ""]
    for row in (header, *rows):
        cells = [rst_cell(cell) for cell in row]
        lines.append(f"   * - {cells[0]}")
        lines += [f"     - {cell}" for cell in cells[1:]]
    return "\n".join(lines)


FORMATS = {"md": markdown_table, "rst": rst_table}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=pathlib.Path, default=pathlib.Path("build"))
    parser.add_argument(
        "--synth", nargs="*", default=[], metavar="UNIT[:SIZE]",
        help="units synthesized by make synth, each with an optional size (full or reduced, default full)",
    )
    parser.add_argument(
        "--layouts", nargs="*", default=[], metavar="UNIT[:SIZE]",
        help="layouts of make pnr, finished or not, each with an optional size",
    )
    parser.add_argument("--rtl", help="file list whose modules are matched to the passing layouts")
    parser.add_argument("--exclude", nargs="*", default=[], help="modules of the file list to leave out")
    parser.add_argument("--format", choices=FORMATS, default="md",
                        help="Markdown tables, or RST list tables for the sign-off document")
    parser.add_argument("--require-pass", action="store_true",
                        help="fail unless every layout passes and every module of --rtl sits in one; "
                             "a layout without a work folder is then a row that fails")
    args = parser.parse_args()
    table = FORMATS[args.format]
    if not args.synth and not args.layouts:
        print("pnr report: no units named", file=sys.stderr)
        return 1

    try:
        if args.synth:
            rows = []
            for entry in args.synth:
                unit, size, folder, arguments = split_size(entry)
                print(f"pnr report: synthesis of {unit} at {size} size", file=sys.stderr)
                rows.append(synth_row(args.build / "synth" / folder, unit, arguments))
            print(table(("Unit", "Cells", "Flops", "SRAM macros", "Area (um^2)",
                         "Worst setup slack, slow (ns)", "Command"), rows))
            print()
        if args.layouts:
            folders = args.build / "pnr"
            source = f"work folders in {folders.as_posix()}"
            rows = []
            passing = {}
            failures = []
            for entry in args.layouts:
                unit, size, folder, arguments = split_size(entry)
                work = folders / folder
                print(f"pnr report: layout of {unit} at {size} size from {work}", file=sys.stderr)
                passed, row = layout_row(work, unit, size, f"make pnr PNR_TOP={unit}{arguments}",
                                         missing_ok=args.require_pass)
                rows.append(row)
                if passed:
                    passing[entry] = layout_modules(work, unit)
                else:
                    failures.append(f"layout {entry}: {row[2]}")
            header = ("Layout", "Size", "Result", "Cells", "Utilization",
                      "Setup slow (ns)", "Setup fast (ns)", "Hold slow (ns)", "Hold fast (ns)",
                      "Unrouted nets", "DRC", "Antenna nets", "Run time", "Command")
            if args.format == "rst":
                print(rst_table(header, rows, f"Layouts from the {source}"))
            else:
                print(f"Layouts from the {source}:")
                print()
                print(markdown_table(header, rows))
            if args.rtl:
                print(f"pnr report: passing layouts of each module of {args.rtl}", file=sys.stderr)
                print()
                if args.format == "md":
                    print("Passing layouts that contain each module of the build:")
                    print()
                for module in rtl_modules(args.rtl, pathlib.Path(".")):
                    if module in args.exclude:
                        continue
                    holders = [entry for entry, names in passing.items() if module in names]
                    tick = "``" if args.format == "rst" else "`"
                    names = ", ".join(f"{tick}{entry}{tick}" for entry in holders) or "none"
                    print(f"- {tick}{module}{tick}: {names}")
                    if not holders:
                        failures.append(f"module {module}: in no passing layout")
            if args.require_pass:
                for failure in failures:
                    print(f"pnr report: FAIL {failure}", file=sys.stderr)
                if failures:
                    return 1
                print(f"pnr report: all {len(args.layouts)} layouts pass", file=sys.stderr)
    except ReportError as error:
        print(f"pnr report: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

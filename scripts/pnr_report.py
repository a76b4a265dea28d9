#!/usr/bin/env python3
"""Layout and synthesis tables from the flow's reports."""
import argparse
import json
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
DRT_ITERATION = re.compile(r"\[INFO DRT-0195\] Start (\d+)(?:st|nd|rd|th) optimization iteration\.")
FAILED_LINE = "Command exited with non-zero status"
ERROR_LINE = re.compile(r"^\[ERROR (\S+)\] (.*)$", re.MULTILINE)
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
            slacks[match.group(1), match.group(2)] = float(match.group(3))
            continue
        match = COUNT_LINE.fullmatch(line)
        if match:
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


def layout_row(work, unit, size, command):
    """Read one unit's layout figures into a table row."""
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
    return [
        f"`{unit}`",
        size,
        f"{finish['finish__design__instance__count__stdcell']:,}",
        f"{finish['finish__design__instance__area']:,.0f}",
        f"{100 * finish['finish__design__instance__utilization']:.1f}%",
        *(f"{slacks[check, corner]:+.3f}" for check in ("setup", "hold") for corner in CORNERS),
        f"{counts['Unrouted nets']} of {counts['Signal nets']:,}",
        str(drc),
        str(route["detailedroute__antenna__violating__nets"]),
        f"{seconds / 60:.0f} min",
        f"`{command}`",
    ]


def partial_row(work, unit, size, command):
    """Read the last finished stage of a unit whose run did not finish."""
    logs = work / "logs" / PLATFORM / unit / "base"
    finished = []
    stopped = "not finished"
    for stage in STAGE_LOGS:
        path = logs / f"{stage}.log"
        if not path.is_file():
            break
        text = read_text(path)
        if FAILED_LINE in text:
            errors = ERROR_LINE.findall(text)
            if not errors:
                raise ReportError(f"{path}: failed without an error line")
            stopped = "{} ({}: {})".format(stage, *errors[-1])
            break
        if "Elapsed time:" not in text:
            break
        finished.append(stage)
    if not finished:
        raise ReportError(f"{logs}: no finished stage")
    seconds = sum(read_elapsed(logs / f"{stage}.log") for stage in finished)

    # Time the stage after the last finished one by its log's last write
    current = "none"
    following = STAGE_LOGS[STAGE_LOGS.index(finished[-1]) + 1:]
    if following and stopped == "not finished":
        for name in (f"{following[0]}.tmp.log", f"{following[0]}.log"):
            path = logs / name
            if path.is_file():
                minutes = (path.stat().st_mtime - (logs / f"{finished[-1]}.log").stat().st_mtime) / 60
                current = f"{following[0]}, {minutes:.0f} min"
                break

    violations = "not reached"
    route_log = logs / "5_2_route.tmp.log"
    if not route_log.is_file():
        route_log = logs / "5_2_route.log"
    if route_log.is_file():
        counts = DRT_LINE.findall(read_text(route_log))
        iterations = DRT_ITERATION.findall(read_text(route_log))
        # The router runs again from iteration 0 after the antenna repair adds diodes
        runs = iterations.count("0")
        if counts:
            violations = f"{int(counts[-1]):,} at the last count, run {runs} at iteration {iterations[-1]}"
        else:
            violations = "iteration 0 not finished"
    slack = "not timed"
    for stage, prefix in TIMED_STAGES:
        if stage in finished:
            metrics = read_metrics(logs / f"{stage}.json",
                                   (f"{prefix}__timing__setup__ws", f"{prefix}__timing__hold__ws"))
            slack = "{:+.3f} / {:+.3f} ({})".format(
                metrics[f"{prefix}__timing__setup__ws"], metrics[f"{prefix}__timing__hold__ws"], stage)
            break
    name = f"`{unit}`" if size == "full" else f"`{unit}` ({size})"
    return [name, finished[-1], stopped, current, violations, slack, f"{seconds / 60:.0f} min", f"`{command}`"]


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


def table(header, rows):
    lines = ["| " + " | ".join(header) + " |", "|" + "---|" * len(header)]
    lines += ["| " + " | ".join(row) + " |" for row in rows]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=pathlib.Path, default=pathlib.Path("build"))
    parser.add_argument(
        "--synth", nargs="*", default=[], metavar="UNIT[:SIZE]",
        help="units synthesized by make synth, each with an optional size (full or reduced, default full)",
    )
    parser.add_argument(
        "--pnr", nargs="*", default=[], metavar="UNIT[:SIZE]",
        help="units laid out by make pnr, each with an optional size (full or reduced, default full)",
    )
    parser.add_argument(
        "--partial", nargs="*", default=[], metavar="UNIT[:SIZE]",
        help="units whose layout did not finish, each with an optional size",
    )
    args = parser.parse_args()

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
        if args.pnr:
            rows = []
            for entry in args.pnr:
                unit, size, folder, arguments = split_size(entry)
                print(f"pnr report: layout of {unit} at {size} size", file=sys.stderr)
                command = f"make pnr PNR_TOP={unit}{arguments}"
                rows.append(layout_row(args.build / "pnr" / folder, unit, size, command))
            print(table(("Unit", "Size", "Cells", "Area (um^2)", "Utilization",
                         "Setup slow (ns)", "Setup fast (ns)", "Hold slow (ns)", "Hold fast (ns)",
                         "Unrouted nets", "DRC", "Antenna nets", "Run time", "Command"), rows))
        if args.partial:
            rows = []
            for entry in args.partial:
                unit, size, folder, arguments = split_size(entry)
                print(f"pnr report: unfinished layout of {unit} at {size} size", file=sys.stderr)
                command = f"make pnr PNR_TOP={unit}{arguments}"
                rows.append(partial_row(args.build / "pnr" / folder, unit, size, command))
            print()
            print(table(("Unit", "Last finished stage", "Stopped by", "Stage after it, time to its last log line",
                         "Router violations", "Worst setup / hold slack (ns)", "Time in finished stages",
                         "Command"), rows))
    except ReportError as error:
        print(f"pnr report: {error}", file=sys.stderr)
        return 1
    if not args.synth and not args.pnr and not args.partial:
        print("pnr report: no units named", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

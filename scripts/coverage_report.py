#!/usr/bin/env python3
"""Merge the Verilator coverage data of every test and check it against the test plan."""
import argparse
import collections
import fnmatch
import pathlib
import re
import subprocess
import sys

HEADER = "# SystemC::Coverage-3"
BRANCH_LINE_KINDS = {"case"}
TESTBENCH_DIR = "dv/"


class CoverageError(Exception):
    pass


def read_points(path):
    """Return the points of a coverage file as (fields, count) pairs."""
    try:
        text = path.read_text(encoding="latin-1")
    except OSError as error:
        raise CoverageError(f"{path}: {error.strerror}") from error
    lines = text.splitlines()
    if not lines or lines[0].strip() != HEADER:
        raise CoverageError(f"{path} is not a Verilator coverage file")
    points = []
    for number, line in enumerate(lines[1:], start=2):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise CoverageError(f"{path}:{number}: cannot parse '{line[:60]}'")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            name, _, value = item.partition("\x02")
            fields[name] = value
        if "f" not in fields or "l" not in fields or "t" not in fields:
            raise CoverageError(f"{path}:{number}: point without file, line or type")
        points.append((fields, int(match.group(2))))
    return points


def span_lines(fields):
    """Source lines of a point, from its span when it has one."""
    span = fields.get("S")
    if not span:
        return [int(fields["l"])]
    lines = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def synthesis_off_lines(path):
    """Lines inside `ifndef SYNTHESIS up to its `else or `endif."""
    lines = set()
    depth = 0
    inside = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        word = text.strip()
        if not inside and re.match(r"`ifndef\s+SYNTHESIS\b", word):
            inside = True
            depth = 0
            continue
        if inside:
            if re.match(r"`if(n?def)?\b", word):
                depth += 1
            elif re.match(r"`(else|elsif)\b", word) and depth == 0:
                inside = False
                continue
            elif re.match(r"`endif\b", word):
                if depth == 0:
                    inside = False
                    continue
                depth -= 1
            lines.add(number)
    return lines


def function_lines(path, name):
    """Lines of one function, from its header to its endfunction."""
    lines = set()
    inside = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if not inside and re.search(rf"\bfunction\b.*\b{re.escape(name)}\s*\(", text):
            inside = True
        if inside:
            lines.add(number)
            if re.match(r"\s*endfunction\b", text):
                inside = False
    return lines


def read_waivers(path):
    waivers = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or not all(field.strip() for field in fields):
            raise CoverageError(f"{path}:{number}: expected file, match and reason separated by tabs")
        pattern, match, reason = (field.strip() for field in fields)
        waivers.append({"where": f"{path}:{number}", "files": pattern, "match": match, "reason": reason})
    return waivers


def waived_lines(waiver, files):
    """Lines of the measured files that one exclusion covers, as (file, line) pairs."""
    chosen = set()
    for name in files:
        if not fnmatch.fnmatch(name, waiver["files"]):
            continue
        source = pathlib.Path(name)
        if not source.exists():
            raise CoverageError(f"{waiver['where']}: {name} is measured but not found")
        if waiver["match"] == "ifndef SYNTHESIS":
            numbers = synthesis_off_lines(source)
        elif waiver["match"].startswith("function "):
            numbers = function_lines(source, waiver["match"].split(None, 1)[1])
        else:
            pattern = re.compile(waiver["match"])
            numbers = {number for number, text in enumerate(source.read_text().splitlines(), start=1)
                       if pattern.search(text)}
        chosen.update((name, number) for number in numbers)
    return chosen


def plan_cover_points(path):
    """Names in the Cover points table of the test plan."""
    lines = path.read_text().splitlines()
    try:
        start = lines.index("Cover points")
    except ValueError as error:
        raise CoverageError(f"{path} has no Cover points section") from error
    names = []
    for line in lines[start + 2:]:
        if re.fullmatch(r"-{3,}", line.strip()) and names:
            break
        match = re.match(r"\s+\* - (cov_\w+)\s*$", line)
        if match:
            names.append(match.group(1))
    if not names:
        raise CoverageError(f"{path}: the Cover points table names no point")
    return names


def where_hit(files):
    """Testbench files that hit a point, with their counts, then those that declare it only."""
    hit = [f"{name} ({count})" for name, count in sorted(files.items()) if count]
    idle = [name for name, count in sorted(files.items()) if not count]
    parts = []
    if hit:
        parts.append("hit in " + ", ".join(hit))
    if idle:
        parts.append(("not in " if hit else "not hit in ") + ", ".join(idle))
    return ", ".join(parts)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def merge(files, folder):
    """Merge with verilator_coverage and return the merged file."""
    folder.mkdir(parents=True, exist_ok=True)
    merged = folder / "merged.dat"
    merged.unlink(missing_ok=True)
    command = ["verilator_coverage", "--write", str(merged), "--write-info", str(folder / "coverage.info")]
    run = subprocess.run(command + [str(name) for name in files], check=False, text=True,
                         stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    if run.returncode != 0 or not merged.exists():
        raise CoverageError(f"verilator_coverage could not merge the data:\n{run.stdout}")
    return merged


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=pathlib.Path, default=pathlib.Path("build"))
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--top", nargs="*", default=[])
    parser.add_argument("--waivers", type=pathlib.Path, required=True)
    parser.add_argument("--plan", type=pathlib.Path, required=True)
    parser.add_argument("--min", type=float, default=90.0, help="lowest line and branch figure in percent")
    args = parser.parse_args()

    failures = []
    folder = args.build / "coverage"

    # Find the data of every test
    expected = [args.build / "unit" / unit / "coverage.dat" for unit in args.units]
    expected += [args.build / "top" / test / "coverage.dat" for test in args.top]
    if not expected:
        raise CoverageError("no tests named")
    present = [path for path in expected if path.exists()]
    missing = [path for path in expected if not path.exists()]
    print(f"coverage: {len(present)} of {len(expected)} data files found", flush=True)
    for path in missing:
        failures.append(f"no coverage data: {path}")
    if not present:
        raise CoverageError("no coverage data written")

    # Check every file, then merge them. A design of assignments alone has no point to count.
    for path in present:
        if not read_points(path):
            print(f"coverage: {path} holds no coverage point", flush=True)
    print(f"coverage: merging into {folder}/merged.dat", flush=True)
    merged = merge(present, folder)

    # Sum each point over its instances
    counts = collections.Counter()
    spans = {}
    for fields, count in read_points(merged):
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))
        counts[key] += count
        spans[key] = span_lines(fields)

    rtl_keys = [key for key in counts if key[0].startswith("rtl/") and key[3] in ("line", "branch")]
    if not rtl_keys:
        raise CoverageError("the merged data hold no line or branch point of the RTL")
    files = sorted({key[0] for key in rtl_keys})

    # Exclusions
    waivers = read_waivers(args.waivers)
    excluded = set()
    measured = {(key[0], line) for key in rtl_keys for line in spans[key]}
    print("coverage: exclusions")
    for waiver in waivers:
        lines = waived_lines(waiver, files) & measured
        print(f"  {len(lines):4d} lines  {waiver['files']}  {waiver['match']}  ({waiver['reason']})")
        if not lines:
            failures.append(f"exclusion {waiver['where']} excludes no measured line")
        excluded |= lines

    # Lines and branches per unit
    line_hit = collections.defaultdict(bool)
    branches = {}
    for key in rtl_keys:
        # A block that starts in an excluded region goes whole, as its span can reach back to
        # the generate loop around it
        if key[3] == "line" and (key[0], key[1]) in excluded:
            continue
        for line in spans[key]:
            if (key[0], line) not in excluded:
                line_hit[(key[0], line)] |= counts[key] > 0
        is_branch = key[3] == "branch" or key[4] in BRANCH_LINE_KINDS
        if is_branch and not all((key[0], line) in excluded for line in spans[key]):
            branches[key] = counts[key] > 0

    def unit_of(name):
        return name.split("/")[1] if name.count("/") >= 2 else name

    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), hit in line_hit.items():
        table[unit_of(name)][0] += hit
        table[unit_of(name)][1] += 1
    for key, hit in branches.items():
        table[unit_of(key[0])][2] += hit
        table[unit_of(key[0])][3] += 1

    print("coverage: RTL lines and branches, summed over every instance")
    print(f"  {'unit':10s} {'lines':>15s} {'':>7s} {'branches':>15s}")
    totals = [0, 0, 0, 0]
    for unit in sorted(table):
        row = table[unit]
        totals = [total + value for total, value in zip(totals, row)]
        print(f"  {unit:10s} {row[0]:6d} / {row[1]:6d} {percent(row[0], row[1]):6.1f}%"
              f" {row[2]:6d} / {row[3]:6d} {percent(row[2], row[3]):6.1f}%")
    line_figure = percent(totals[0], totals[1])
    branch_figure = percent(totals[2], totals[3])
    print(f"  {'total':10s} {totals[0]:6d} / {totals[1]:6d} {line_figure:6.1f}%"
          f" {totals[2]:6d} / {totals[3]:6d} {branch_figure:6.1f}%")
    if totals[1] == 0 or totals[3] == 0:
        failures.append("no line or no branch is measured")
    if line_figure < args.min:
        failures.append(f"line coverage {line_figure:.1f}% is below {args.min:g}%")
    if branch_figure < args.min:
        failures.append(f"branch coverage {branch_figure:.1f}% is below {args.min:g}%")

    # List the misses in a file of their own, as they are many
    missed_path = folder / "missed.txt"
    with missed_path.open("w") as missed:
        for name, line in sorted(key for key, hit in line_hit.items() if not hit):
            missed.write(f"line    {name}:{line}\n")
        for key in sorted(key for key, hit in branches.items() if not hit):
            missed.write(f"branch  {key[0]}:{key[1]} {key[4]}\n")
    print(f"coverage: every missed line and branch is listed in {missed_path}")

    # Cover points of every testbench, summed by name
    hits = collections.Counter()
    hit_files = collections.defaultdict(collections.Counter)
    for key, count in counts.items():
        if key[3] == "user" and key[0].startswith(TESTBENCH_DIR):
            hits[key[4]] += count
            hit_files[key[4]][key[0]] += count
    names = plan_cover_points(args.plan)
    print(f"coverage: cover points of the test plan ({len(names)})")
    for name in names:
        if name not in hits:
            print(f"  {name:36s} no cover property")
            failures.append(f"{name} has no cover property")
            continue
        print(f"  {name:36s} {hits[name]:10d}  {where_hit(hit_files[name])}")
        if hits[name] == 0:
            failures.append(f"{name} is not hit")
    for name in sorted(set(hits) - set(names)):
        print(f"  {name:36s} {hits[name]:10d}  {where_hit(hit_files[name])}  (not in the test plan)")
        failures.append(f"{name} is not in the test plan")

    if failures:
        print(f"coverage: {len(failures)} problems")
        for failure in failures:
            print(f"  {failure}")
        return 1
    print("coverage: every figure and cover point meets the test plan")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except CoverageError as error:
        print(f"coverage: {error}")
        sys.exit(1)

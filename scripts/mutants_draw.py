#!/usr/bin/env python3
"""Draw one-line RTL mutants for a unit and append them to the mutant table."""
import argparse
import hashlib
import os
import pathlib
import re
import subprocess
import sys

COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

DECLARATION = re.compile(
    r"^(module|endmodule|package|endpackage|import|input|output|inout|logic|wire|reg|bit|int|integer|"
    r"parameter|localparam|typedef|struct|enum|union|function|endfunction|task|endtask|genvar|"
    r"interface|endinterface|modport|always_ff|always_comb|always_latch|always|initial|final|endcase|"
    r"endgenerate|generate|for|`)\b|^[A-Za-z_][A-Za-z0-9_:]*_t\s+[A-Za-z_]|^[.)]|^\)"
)
PREFIX = re.compile(r"^(?:(?:end|else|begin)\b|[\w']+\s*:(?!:))\s*")
ASSERTION = re.compile(r"\b(assert|assume|cover|property|endproperty|sequence|endsequence|disable iff)\b")
CONTROL_NAME = re.compile(
    r"(valid|ready|state|busy|count|ptr|enable|last|done|err|flag|sel|clear|push|pop|free|full|empty|"
    r"abort|start|stop|grant|req|ack|hit|pending|active|idle|first|stall|load|wrap)", re.IGNORECASE
)
SIZED = re.compile(r"(\d+)'([bdh])([0-9a-fA-F_]+)\b")
UNSIZED_BIT = re.compile(r"(?<![\w'])'([01])\b")
DECIMAL = re.compile(r"(?<![\w'.\[:$])(\d+)(?![\w'.])")
MODULE = re.compile(r"^\s*module\s+(\w+)", re.MULTILINE)
PACKAGE = re.compile(r"^\s*package\s+(\w+)", re.MULTILINE)
INSTANCE = re.compile(r"^\s*(\w+)\s*(?:#\s*\(|\w+\s*\()", re.MULTILINE)
INCLUDE = re.compile(r"^\s*`include\s+\"([^\"]+)\"", re.MULTILINE)


def code_lines(path):
    """Yield (line number, text, code) for lines outside comments and assertion blocks."""
    in_block_comment = False
    ifdef_stack = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code = text
        if in_block_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            in_block_comment = False
        code = re.sub(r"/\*.*?\*/", "", code)
        if "/*" in code:
            code = code.split("/*", 1)[0]
            in_block_comment = True
        code = code.split("//", 1)[0].strip()
        directive = re.match(r"`(ifdef|ifndef|else|elsif|endif)\b\s*(\w*)", code)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                ifdef_stack.append(word == "ifndef" and name == "SYNTHESIS")
            elif word == "endif" and ifdef_stack:
                ifdef_stack.pop()
            elif word in ("else", "elsif") and ifdef_stack:
                ifdef_stack[-1] = False
            continue
        if any(ifdef_stack) or not code:
            continue
        yield number, text, code


def split_statement(code):
    """Split off any leading end, else, begin or case label."""
    statement = code
    while True:
        match = PREFIX.match(statement)
        if not match or not match.group(0):
            break
        statement = statement[match.end():]
    return code[:len(code) - len(statement)], statement


def eligible(code):
    statement = split_statement(code)[1]
    if not statement or statement in ("begin", "end"):
        return False
    return not DECLARATION.search(statement) and not ASSERTION.search(code)


def matching_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def top_level_split(text, separator):
    """Split text on a one-character operator outside brackets."""
    parts, depth, last = [], 0, 0
    for index, char in enumerate(text):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif char == separator and depth == 0:
            parts.append(text[last:index])
            last = index + 1
    parts.append(text[last:])
    return parts


def invert_condition(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    open_index = match.end() - 1
    close_index = matching_paren(code, open_index)
    if close_index < 0:
        return None
    condition = code[open_index + 1:close_index]
    return code[:open_index + 1] + f"!({condition})" + code[close_index:]


def swap_equality(code):
    match = re.search(r"(==|!=)(?!=)", code)
    if not match:
        return None
    replacement = "!=" if match.group(1) == "==" else "=="
    return code[:match.start()] + replacement + code[match.end():]


def swap_and_or(code):
    match = re.search(r"&&|\|\|", code)
    if not match:
        return None
    replacement = "||" if match.group(0) == "&&" else "&&"
    return code[:match.start()] + replacement + code[match.end():]


def change_constant(code):
    # Leave widths and bit selects alone, since changing them breaks the build rather than the logic
    match = SIZED.search(code)
    if match:
        width, base, digits = match.groups()
        value = int(digits.replace("_", ""), {"b": 2, "d": 10, "h": 16}[base])
        limit = (1 << int(width)) - 1
        value = value + 1 if value < limit else value - 1
        digits = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
        return code[:match.start()] + f"{width}'{base}{digits}" + code[match.end():]
    match = UNSIZED_BIT.search(code)
    if match:
        flipped = "1" if match.group(1) == "0" else "0"
        return code[:match.start()] + f"'{flipped}" + code[match.end():]
    for match in DECIMAL.finditer(code):
        before = code[:match.start()]
        if before.count("[") > before.count("]"):
            continue
        value = int(match.group(1))
        return code[:match.start()] + str(value + 1) + code[match.end():]
    return None


def swap_ternary(code):
    match = re.match(r"^(.*?(?:<=|=)\s*)(.*?);\s*$", code)
    if not match or "?" not in match.group(2):
        return None
    head, expression = match.groups()
    question = top_level_split(expression, "?")
    if len(question) != 2:
        return None
    branches = top_level_split(question[1], ":")
    if len(branches) != 2:
        return None
    first, second = branches[0].strip(), branches[1].strip()
    if first == second:
        return None
    return f"{head}{question[0].rstrip()} ? {second} : {first};"


def drop_xor_term(code):
    match = re.match(r"^(.*?(?:<=|=)\s*)(.*?);\s*$", code)
    if not match:
        return None
    head, expression = match.groups()
    terms = top_level_split(expression, "^")
    if len(terms) < 2 or any(not term.strip() for term in terms):
        return None
    return head + " ^ ".join(term.strip() for term in terms[:-1]) + ";"


def swap_add_sub(code):
    match = re.match(r"^(.*?(?:<=|=)\s*)(.*?);\s*$", code)
    if not match:
        return None
    head, expression = match.groups()
    for found in re.finditer(r"(?<=[\w)\]}'])\s*([+-])(?![+\-:=])\s*(?=[\w({'$])", expression):
        # Skip bit selects and cast widths, where a swap breaks the build rather than the logic
        if inside_select_or_width(expression, found.start(1)):
            continue
        replacement = "-" if found.group(1) == "+" else "+"
        return head + expression[:found.start(1)] + replacement + expression[found.end(1):] + ";"
    return None


def inside_select_or_width(text, position):
    """Tell whether position lies in square brackets or in a parenthesized cast width."""
    if text[:position].count("[") > text[:position].count("]"):
        return True
    depth = 0
    for index in range(position, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            if depth == 0:
                return text[index + 1:index + 2] == "'"
            depth -= 1
    return False


def hold_register(code):
    match = re.match(r"^(.*?)\b([A-Za-z_][\w]*_r)(\s*(?:\[[^\]]*\])*)\s*<=\s*(.*?);\s*$", code)
    if not match:
        return None
    prefix, name, index, value = match.groups()
    target = f"{name}{index.strip()}"
    if value.strip() == target:
        return None
    return f"{prefix}{target} <= {target};"


def remove_negation(code):
    match = re.search(r"(?<![=!<>])([!~])(?!=)", code)
    if not match:
        return None
    return code[:match.start()] + code[match.end():]


OPERATORS = {
    "control": [invert_condition, swap_equality, swap_and_or, swap_ternary, remove_negation, change_constant,
                hold_register],
    "datapath": [drop_xor_term, swap_add_sub, change_constant, swap_ternary, hold_register, swap_equality,
                 swap_and_or, remove_negation],
}


def classify(code):
    target = re.match(r"^(?:assign\s+)?([A-Za-z_][\w.]*)", code)
    if re.search(r"\b(if|case|unique|priority)\b", code):
        return "control"

    # Count the last line of a condition split over several lines as control, like its if
    if code.endswith("begin") and code.count(")") > code.count("("):
        return "control"
    if target and CONTROL_NAME.search(target.group(1)):
        return "control"
    return "datapath"


def mutate(code, kind, rotation):
    prefix, statement = split_statement(code)
    operators = OPERATORS[kind]
    for step in range(len(operators)):
        operator = operators[(rotation + step) % len(operators)]
        new = operator(statement)
        if new is not None and new != statement:
            return operator.__name__, prefix + new
    return None, None


def random_source(seed, path):
    """Write a fixed byte stream for shuf --random-source."""
    block = hashlib.sha256(f"bethel-rs mutants {seed}".encode()).digest()
    chunks = []
    for _ in range(4096):
        block = hashlib.sha256(block).digest()
        chunks.append(block)
    path.write_bytes(b"".join(chunks))


def source_text(path, headers):
    """Return the text of path without comments and with its includes pasted in."""
    text = re.sub(r"//[^\n]*|/\*.*?\*/", "", path.read_text(), flags=re.DOTALL)
    for name in INCLUDE.findall(text):
        for header in headers.get(name, []):
            text += "\n" + source_text(header, headers)
    return text


def module_graph():
    """Map each module of the RTL and the testbenches to its file, and to the modules it instantiates."""
    headers = {}
    for folder in ("rtl", "dv", "formal"):
        for path in sorted(pathlib.Path(folder).rglob("*.sv*")):
            headers.setdefault(path.name, []).append(path)
    sources = (sorted(pathlib.Path("rtl").rglob("*.sv")) + sorted(pathlib.Path("dv/tb").glob("*.sv"))
               + sorted(pathlib.Path("dv/unit").rglob("*.sv")))
    files, texts = {}, {}
    for path in sources:
        text = source_text(path, headers)
        for name in MODULE.findall(text):
            if name in files:
                sys.exit(f"mutants_draw: module {name} is defined in {files[name]} and {path}")
            files[name] = path
            texts[name] = text
        for name in PACKAGE.findall(text):
            files[name] = path
    children = {name: {found for found in INSTANCE.findall(text) if found in texts and found != name}
                for name, text in texts.items()}
    return files, texts, children


def reachable(top, children):
    seen, stack = set(), [top]
    while stack:
        name = stack.pop()
        if name not in seen:
            seen.add(name)
            stack.extend(children.get(name, ()))
    return seen


def modules_in(path, graph):
    """Return the modules of path, or for a package the modules that refer to it."""
    files, texts, _ = graph
    names = {name for name, source in files.items() if source == path}
    modules = names & texts.keys()
    packages = names - modules
    return modules | {module for module, text in texts.items() for package in packages if f"{package}::" in text}


def benches_of(path, graph):
    """Return the unit tests whose testbench instantiates a module of path."""
    files, _, children = graph
    benches = []
    for folder in sorted(pathlib.Path("dv/unit").iterdir()):
        top = f"tb_{folder.name}"
        if (folder / "tb.f").exists() and top in files and modules_in(path, graph) & reachable(top, children):
            benches.append(f"unit/{folder.name}")
    return benches


def top_tests():
    """Return the names in the Makefile's TOP_TESTS list."""
    found = re.search(r"^TOP_TESTS\s*\??=((?:[^\n]*\\\n)*[^\n]*)", pathlib.Path("Makefile").read_text(), re.MULTILINE)
    if not found:
        sys.exit("mutants_draw: no TOP_TESTS list found in the Makefile")
    return set(found.group(1).replace("\\\n", " ").split())


def check_test(test, path, graph):
    """Fail unless the testbench of test instantiates a module of path."""
    kind, _, target = test.partition("/")
    if kind == "unit" and (pathlib.Path("dv/unit") / target / "tb.f").exists():
        top = f"tb_{target}"
    elif kind == "top" and target in top_tests():
        top = "tb_top"
    else:
        sys.exit(f"mutants_draw: test '{test}' names no testbench, use unit/<folder of dv/unit> or top/<test> "
                 "with a test of TOP_TESTS in the Makefile")
    if not modules_in(path, graph) & reachable(top, graph[2]):
        sys.exit(f"mutants_draw: {top} does not instantiate {path}, so {test} cannot catch its mutants")


def default_test(unit, path, graph):
    """Return the unit's own test when its testbench holds path, else the only one that does."""
    if not (pathlib.Path("dv/unit") / unit / "tb.f").exists():
        sys.exit(f"mutants_draw: {unit} has no testbench of its own in dv/unit, name a test with --test")
    benches = benches_of(path, graph)
    if f"unit/{unit}" in benches:
        return f"unit/{unit}"
    if len(benches) == 1:
        return benches[0]
    if not benches:
        sys.exit(f"mutants_draw: no unit testbench instantiates {path}, name a test with --test")
    sys.exit(f"mutants_draw: {path} is instantiated by {', '.join(benches)}, name one with --test")


def unit_files(unit):
    listing = pathlib.Path("rtl/common/common.f" if unit == "common" else f"rtl/{unit}/bth_{unit}.f")
    if not listing.exists():
        sys.exit(f"mutants_draw: {listing} not found")
    return [pathlib.Path(line.strip()) for line in listing.read_text().splitlines()
            if line.strip().endswith(".sv")]


def read_table(path):
    if not path.exists():
        sys.exit(f"mutants_draw: {path} not found")
    lines = path.read_text().splitlines()
    if not lines or lines[0].split("\t") != COLUMNS:
        sys.exit(f"mutants_draw: {path} must start with the header {' '.join(COLUMNS)}")
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:] if line.strip()]


def named_lines(specs):
    """Map each file of --lines FILE:FIRST-LAST to the line numbers it names."""
    lines = {}
    for spec in specs:
        match = re.fullmatch(r"(.+):(\d+)(?:-(\d+))?", spec)
        if not match:
            sys.exit(f"mutants_draw: --lines {spec} is not FILE:FIRST-LAST")
        path = pathlib.Path(os.path.normpath(match.group(1)))
        first = int(match.group(2))
        last = int(match.group(3) or first)
        if not path.exists():
            sys.exit(f"mutants_draw: --lines names {path}, which does not exist")
        if first < 1 or last < first:
            sys.exit(f"mutants_draw: --lines {spec} has no lines")
        lines.setdefault(path, set()).update(range(first, last + 1))
    return lines


def changed_lines(revision):
    """Map each RTL file to the lines that git diff -U0 revision marks as added or changed."""
    # The lines are read from the working tree, so a range ending elsewhere would name the wrong lines
    if ".." in revision:
        sys.exit(f"mutants_draw: --since takes one revision, not {revision}, because the diff is taken "
                 "against the working tree")
    result = subprocess.run(["git", "diff", "-U0", "--no-color", "--no-ext-diff", revision, "--", "rtl"],
                            capture_output=True, text=True)
    if result.returncode:
        sys.exit(f"mutants_draw: git diff {revision} failed: {result.stderr.strip()}")

    # Read the new-side file from each file header and the new-side lines from each hunk header
    lines, path, header = {}, None, False
    for text in result.stdout.splitlines():
        if text.startswith("diff --git "):
            path, header = None, True
        elif header and text.startswith("+++ "):
            name = text[4:]
            path = pathlib.Path(name[2:]) if name.startswith("b/") else None
        elif text.startswith("@@"):
            header = False
            hunk = re.match(r"@@ -\d+(?:,\d+)? \+(\d+)(?:,(\d+))? @@", text)
            if not hunk:
                sys.exit(f"mutants_draw: unparsed hunk header in git diff {revision}: {text}")
            if path is not None and path.suffix == ".sv":
                first = int(hunk.group(1))
                lines.setdefault(path, set()).update(range(first, first + int(hunk.group(2) or 1)))
    return lines


def untracked(files):
    result = subprocess.run(["git", "ls-files", "--others", "--exclude-standard", "--", *map(str, files)],
                            capture_output=True, text=True, check=True)
    return [pathlib.Path(name) for name in result.stdout.split()]


def draw(candidates, count, source, scratch):
    if count == 0 or not candidates:
        return []
    scratch.write_text("".join(f"{index}\n" for index in range(len(candidates))))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", str(scratch)],
                            check=True, capture_output=True, text=True)
    return [candidates[int(index)] for index in result.stdout.split()]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--count", type=int, required=True, help="rows to draw")
    parser.add_argument("--kind", choices=["half", "control", "datapath"], default="half",
                        help="kind of line to draw from, by default half of each with an odd row going to "
                        "the kind the table holds fewer of")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--files", nargs="*", type=pathlib.Path, help="RTL files, default the unit's list")
    parser.add_argument("--table", type=pathlib.Path, default=pathlib.Path("dv/mutants/table.tsv"))
    parser.add_argument("--test", help="test that must catch the mutants, default the unit test whose "
                        "testbench instantiates the file")
    parser.add_argument("--work", type=pathlib.Path, default=pathlib.Path("build/mutants/draw"))
    parser.add_argument("--limit", type=int, default=30, help="most rows the table may hold")
    parser.add_argument("--dry-run", action="store_true", help="print the rows without adding them")
    parser.add_argument("--lines", action="append", default=[], metavar="FILE:FIRST-LAST",
                        help="draw only from these lines, repeatable")
    parser.add_argument("--since", metavar="REV", help="draw only from the RTL lines that git diff -U0 REV "
                        "marks as added or changed, together with any lines of --lines")
    args = parser.parse_args()

    # Leave the existing rows as they are and refuse to grow the table past its limit
    rows = read_table(args.table)
    if len(rows) + args.count > args.limit:
        sys.exit(f"mutants_draw: {args.table} holds {len(rows)} rows, {args.count} more would pass the limit "
                 f"of {args.limit}")
    owned = sum(row["unit"] == args.unit for row in rows)
    if owned:
        print(f"mutants_draw: {args.unit} already has {owned} rows, drawing {args.count} more")
    taken = {(row["file"], row["line"]) for row in rows}
    files = [pathlib.Path(os.path.normpath(path)) for path in args.files or unit_files(args.unit)]

    # Limit the draw to the named and changed lines
    allowed = None
    if args.lines or args.since:
        allowed = named_lines(args.lines)
        for path in allowed:
            if path not in files:
                sys.exit(f"mutants_draw: --lines names {path}, which is not among the files of the draw")
        if args.since:
            for path in untracked(files):
                print(f"mutants_draw: {path} is untracked, so git diff marks none of its lines")
            for path, numbers in changed_lines(args.since).items():
                allowed.setdefault(path, set()).update(numbers)
        named = [path for path in files if allowed.get(path)]
        for path in named:
            print(f"mutants_draw: {len(allowed[path])} lines of {path} may be drawn")
        if not named:
            print("mutants_draw: no line of the files of the draw is named or changed")

    # Collect the lines that a fault operator applies to, by kind
    candidates = {"control": [], "datapath": []}
    for path in files:
        for number, text, code in code_lines(path):
            if allowed is not None and number not in allowed.get(path, ()):
                continue
            if (str(path), str(number)) in taken or not eligible(code):
                continue
            kind = classify(code)
            if mutate(code, kind, 0)[0] is not None:
                candidates[kind].append((path, number, text, code, kind))
    print(f"mutants_draw: {len(candidates['control'])} control and {len(candidates['datapath'])} datapath "
          f"lines eligible in {len(files)} files")

    # Split the rows between the kinds, giving an odd row to the kind the table holds fewer of
    if args.kind == "half":
        held = {kind: sum(row["kind"] == kind for row in rows) for kind in candidates}
        odd = "datapath" if held["datapath"] < held["control"] else "control"
        counts = {kind: args.count // 2 + (args.count % 2 if kind == odd else 0) for kind in candidates}
    else:
        counts = {kind: args.count if kind == args.kind else 0 for kind in candidates}
    counts = {kind: min(count, len(candidates[kind])) for kind, count in counts.items()}
    if args.kind == "half":
        counts["control"] = min(args.count - counts["datapath"], len(candidates["control"]))
        counts["datapath"] = min(args.count - counts["control"], len(candidates["datapath"]))

    # Name the test of every file that can be drawn, so a bad test fails whatever the seed
    graph = module_graph()
    tests = {}
    drawable = {candidate[0] for kind, entries in candidates.items() if counts[kind] for candidate in entries}
    for path in sorted(drawable):
        if args.test:
            check_test(args.test, path, graph)
            tests[path] = args.test
        else:
            tests[path] = default_test(args.unit, path, graph)
        print(f"mutants_draw: {path} runs against {tests[path]}")

    # Draw the lines with shuf and a fixed random source
    args.work.mkdir(parents=True, exist_ok=True)
    source = args.work / f"random-{args.seed}.bin"
    random_source(args.seed, source)
    drawn = draw(candidates["control"], counts["control"], source, args.work / "control.txt")
    drawn += draw(candidates["datapath"], counts["datapath"], source, args.work / "datapath.txt")
    if len(drawn) < args.count:
        print(f"mutants_draw: only {len(drawn)} eligible lines left for {args.count} rows")

    # Number the new rows after the existing ones and append them
    next_id = 1 + max((int(row["id"].lstrip("M")) for row in rows), default=0)
    added = []
    for path, number, text, code, kind in drawn:
        mutant_id = f"M{next_id:03d}"
        operator, new = mutate(code, kind, next_id)
        old = text.strip()
        new_line = old.replace(code, new, 1) if code in old else new
        test = tests[path]
        added.append("\t".join([mutant_id, args.unit, str(path), str(number), kind, old, new_line, test]) + "\n")
        print(f"mutants_draw: {mutant_id} {path}:{number} {kind} {operator} ({test}): {old} -> {new_line}")
        next_id += 1
    if args.dry_run:
        print(f"mutants_draw: dry run, {args.table} left as it was")
        return 0
    text = args.table.read_text()
    with args.table.open("a") as table:
        if text and not text.endswith("\n"):
            table.write("\n")
        table.writelines(added)
    print(f"mutants_draw: added {len(added)} rows to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Draw one-line RTL mutants for a unit and append them to the mutant table."""
import argparse
import hashlib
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
    found = re.search(r"(?<=[\w)\]}'])\s*([+-])(?![+\-:=])\s*(?=[\w({'$])", expression)
    if not found:
        return None
    replacement = "-" if found.group(1) == "+" else "+"
    return head + expression[:found.start(1)] + replacement + expression[found.end(1):] + ";"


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
    parser.add_argument("--count", type=int, required=True, help="rows to draw, half of them control")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--files", nargs="*", type=pathlib.Path, help="RTL files, default the unit's list")
    parser.add_argument("--table", type=pathlib.Path, default=pathlib.Path("dv/mutants/table.tsv"))
    parser.add_argument("--test", help="test that must catch the mutants, default unit/<unit>")
    parser.add_argument("--work", type=pathlib.Path, default=pathlib.Path("build/mutants/draw"))
    parser.add_argument("--limit", type=int, default=30, help="most rows the table may hold")
    parser.add_argument("--dry-run", action="store_true", help="print the rows without adding them")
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
    files = args.files or unit_files(args.unit)
    test = args.test or f"unit/{args.unit}"

    # Collect the lines that a fault operator applies to, by kind
    candidates = {"control": [], "datapath": []}
    for path in files:
        for number, text, code in code_lines(path):
            if (str(path), str(number)) in taken or not eligible(code):
                continue
            kind = classify(code)
            if mutate(code, kind, 0)[0] is not None:
                candidates[kind].append((path, number, text, code, kind))
    print(f"mutants_draw: {len(candidates['control'])} control and {len(candidates['datapath'])} datapath "
          f"lines eligible in {len(files)} files")

    # Draw half of the rows from control lines with shuf and a fixed random source
    args.work.mkdir(parents=True, exist_ok=True)
    source = args.work / f"random-{args.seed}.bin"
    random_source(args.seed, source)
    control_count = min((args.count + 1) // 2, len(candidates["control"]))
    datapath_count = min(args.count - control_count, len(candidates["datapath"]))
    control_count = min(args.count - datapath_count, len(candidates["control"]))
    drawn = draw(candidates["control"], control_count, source, args.work / "control.txt")
    drawn += draw(candidates["datapath"], datapath_count, source, args.work / "datapath.txt")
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
        added.append("\t".join([mutant_id, args.unit, str(path), str(number), kind, old, new_line, test]) + "\n")
        print(f"mutants_draw: {mutant_id} {path}:{number} {kind} {operator}: {old} -> {new_line}")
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

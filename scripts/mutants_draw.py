#!/usr/bin/env python3
import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
import zlib
from pathlib import Path

TABLE = Path("dv/mutants/table.tsv")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "category", "target"]

SKIP_WORDS = {
    "module", "endmodule", "import", "input", "output", "inout", "logic", "wire", "reg", "bit",
    "int", "integer", "genvar", "localparam", "parameter", "typedef", "function", "endfunction",
    "task", "endtask", "package", "endpackage", "interface", "endinterface", "modport", "generate",
    "endgenerate", "always_ff", "always_comb", "always_latch", "always", "initial", "final",
    "begin", "end", "endcase", "for", "case", "unique", "priority", "return", "default",
}
CHECK_WORDS = re.compile(r"\b(assert|assume|cover|\$error|\$fatal|\$display|\$warning|\$info)\b")
DECLARATION = re.compile(r"^[A-Za-z_][\w:]*\s*(\[[^\]]*\]\s*)*[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*;$")
NONBLOCKING = re.compile(r"^[\w.\[\]:+\-' ]+?<=")
OPEN = "([{"
CLOSE = ")]}"


# EXPRESSION HELPERS
def depth_map(text):
    depth, levels = 0, []
    for char in text:
        if char in CLOSE:
            depth -= 1
        levels.append(depth)
        if char in OPEN:
            depth += 1
    return levels


def top_level(text, pattern):
    levels = depth_map(text)
    return [match for match in re.finditer(pattern, text) if levels[match.start()] == 0]


# Split 'lhs = rhs;' or 'lhs <= rhs;' into the text up to the operator, the right-hand side and ';'
def assignment(code):
    nonblocking = NONBLOCKING.match(code)
    if nonblocking:
        split = nonblocking.end()
    else:
        found = top_level(code, r"(?<![=!<>])=(?!=)")
        if not found:
            return None
        split = found[0].end()
    if not code.endswith(";"):
        return None
    return code[:split], code[split:-1], ";"


def condition(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    start, depth = match.end(), 1
    for position in range(start, len(code)):
        depth += code[position] == "("
        depth -= code[position] == ")"
        if depth == 0:
            return start, position
    return None


# Operators are looked for in the condition of an if, or else in the right-hand side
def search_region(code):
    span = condition(code)
    if span:
        return span
    parts = assignment(code)
    if parts:
        return len(parts[0]), len(parts[0]) + len(parts[1])
    return None


def replace_first(code, pattern, new, region=None):
    start, end = region or (0, len(code))
    match = re.compile(pattern).search(code, start, end)
    if not match:
        return None
    replacement = new(match) if callable(new) else new
    return code[:match.start()] + replacement + code[match.end():]


# Exchanges the first token of the pattern in the search region for its partner in swap
def swap_first(code, pattern, swap):
    return replace_first(code, pattern, lambda match: swap[match.group()], search_region(code))


# MUTATION OPERATORS
def invert_condition(code):
    span = condition(code)
    if not span:
        return None
    return code[:span[0]] + "!(" + code[span[0]:span[1]] + ")" + code[span[1]:]


def swap_and_or(code):
    swap = {"&&": "||", "||": "&&"}
    return swap_first(code, r"&&|\|\|", swap)


def equal_not_equal(code):
    swap = {"==": "!=", "!=": "=="}
    return swap_first(code, r"(?<![=!<>])(==|!=)(?!=)", swap)


def relational(code):
    swap = {"<": "<=", ">": ">=", "<=": "<", ">=": ">"}
    return swap_first(code, r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", swap)


def drop_or_term(code):
    parts = assignment(code)
    if not parts:
        return None
    head, rhs, tail = parts
    for operator in (r"\|\|", r"(?<!\|)\|(?!\|)"):
        # A reduction OR at the start of the expression has no left term to keep
        found = [match for match in top_level(rhs, operator) if rhs[:match.start()].strip()]
        if found:
            return head + rhs[:found[-1].start()].rstrip() + tail
    return None


def swap_ternary(code):
    parts = assignment(code)
    if not parts:
        return None
    head, rhs, tail = parts
    questions = top_level(rhs, r"\?")
    colons = top_level(rhs, r":")
    if len(questions) != 1 or len(colons) != 1 or colons[0].start() < questions[0].start():
        return None
    question, colon = questions[0].start(), colons[0].start()
    when_true, when_false = rhs[question + 1:colon].strip(), rhs[colon + 1:].strip()
    return f"{head}{rhs[:question + 1]} {when_false} : {when_true}{tail}"


def flip_bit(code):
    swap = {"1'b0": "1'b1", "1'b1": "1'b0"}
    parts = assignment(code)
    if condition(code) is None and not (parts and parts[1].strip() in swap):
        return None
    return swap_first(code, r"1'b[01]\b", swap)


def drop_not(code):
    return replace_first(code, r"!(?!=)", "", search_region(code))


def plus_minus(code):
    swap = {"+": "-", "-": "+"}
    return swap_first(code, r"(?<=[\w)\]] )[+-](?= [\w(']|\s*\d)", swap)


def off_by_one(code):
    region = search_region(code)
    if not region:
        return None
    selects = [match.span() for match in re.finditer(r"\[[^\[\]]*\]", code)]
    number = re.compile(r"(\d+'d)(\d+)|(?<![\w'$.])(\d+)(?![\w'.])")
    for match in number.finditer(code, *region):
        if any(start <= match.start() < end for start, end in selects):
            continue
        prefix, value = (match.group(1), match.group(2)) if match.group(1) else ("", match.group(3))
        return code[:match.start()] + prefix + str(int(value) + 1) + code[match.end():]
    return None


def swap_index(code):
    swap = {"[0]": "[1]", "[1]": "[0]"}
    return swap_first(code, r"\[[01]\]", swap)


def swap_shift(code):
    swap = {"<<": ">>", ">>": "<<"}
    return swap_first(code, r"(?<![<>])(<<|>>)(?![<>=])", swap)


def swap_bitwise(code):
    swap = {"&": "|", "|": "&"}
    return swap_first(code, r"(?<=[\w)\]] )(?<![&|])[&|](?![&|=])(?= )", swap)


# A register holds its value, which suits any type. A combinational result is tied to zero, except
# where the right-hand side is a named constant, which is likely an enum that '0 would not build.
def stuck(code):
    parts = assignment(code)
    if not parts or re.fullmatch(r"\s*('0|'1|\d+'[bdh][0-9a-fA-F_]+|\d+|[A-Z][A-Z0-9_]*)\s*", parts[1]):
        return None
    if NONBLOCKING.match(code):
        target = parts[0].rstrip()[:-2].strip()
        return f"{parts[0]} {target}{parts[2]}"
    return parts[0] + " '0" + parts[2]


CONTROL_OPERATORS = [invert_condition, swap_and_or, equal_not_equal, relational, drop_or_term,
                     swap_ternary, flip_bit, drop_not]
DATA_OPERATORS = [plus_minus, off_by_one, swap_index, swap_shift, swap_bitwise]


# CANDIDATE LINES
def code_lines(path):
    in_block = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code = ""
        rest = text
        while rest:
            if in_block:
                end = rest.find("*/")
                if end < 0:
                    rest = ""
                else:
                    in_block, rest = False, rest[end + 2:]
            else:
                block, line_comment = rest.find("/*"), rest.find("//")
                if line_comment >= 0 and (block < 0 or line_comment < block):
                    code += rest[:line_comment]
                    rest = ""
                elif block >= 0:
                    code += rest[:block]
                    in_block, rest = True, rest[block + 2:]
                else:
                    code += rest
                    rest = ""
        yield number, text, code.strip()


def is_logic_statement(code):
    if not code or "\t" in code or CHECK_WORDS.search(code) or code.startswith(("`", ".")):
        return False
    # A fault in the reset condition fails every test at once, so it says nothing about them
    if re.match(r"(end\s+)?(else\s+)?if\s*\(\s*!\s*rst_n\s*\)", code):
        return False
    if re.match(r"(end\s+)?(else\s+)?if\s*\(", code):
        return True
    first = re.match(r"[\w$]+", code)
    if first and first.group() in SKIP_WORDS:
        return False
    if DECLARATION.match(code) or re.match(r"(assign\s+)?unused", code):
        return False
    return assignment(code) is not None


def applicable(code, operators):
    return [(operator.__name__, result) for operator in operators
            if (result := operator(code)) is not None and result != code]


def candidates(files, taken):
    pools = {"control": [], "data": []}
    for path in files:
        for number, text, code in code_lines(path):
            line = text.strip()
            if (str(path), number) in taken or not is_logic_statement(code) or not line.startswith(code):
                continue
            comment = line[len(code):]
            control = [(name, new + comment) for name, new in applicable(code, CONTROL_OPERATORS)]
            data = applicable(code, DATA_OPERATORS) or applicable(code, [stuck])
            data = [(name, new + comment) for name, new in data]
            if control:
                pools["control"].append((path, number, line, control))
            elif data:
                pools["data"].append((path, number, line, data))
    return pools


# DRAW
def random_stream(seed, size=1 << 20):
    blocks = (hashlib.sha256(f"{seed}:{index}".encode()).digest() for index in range(size // 32))
    handle = tempfile.NamedTemporaryFile(prefix="mutants_random_", delete=False)
    handle.write(b"".join(blocks))
    handle.close()
    return Path(handle.name)


def draw(pool, count, source):
    if count == 0:
        return []
    if count > len(pool):
        sys.exit(f"mutants_draw: asked for {count} lines but only {len(pool)} candidates are left")
    keys = [f"{path}:{number}" for path, number, _, _ in pool]
    result = subprocess.run(["shuf", f"--random-source={source}", "-n", str(count)],
                            input="\n".join(keys) + "\n", capture_output=True, text=True, check=True)
    chosen = set(result.stdout.split())
    return [entry for entry in pool if f"{entry[0]}:{entry[1]}" in chosen]


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for text in TABLE.read_text().splitlines():
        if text and not text.startswith("#") and not text.startswith("id\t"):
            fields = text.split("\t")
            if len(fields) != len(COLUMNS):
                sys.exit(f"mutants_draw: cannot parse table row: {text}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Append randomly drawn one-line RTL faults to "
                                     f"{TABLE}.")
    parser.add_argument("files", nargs="+", type=Path, help="RTL files under rtl/<unit>/")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--target", action="append", default=[], metavar="UNIT=TARGET",
                        help="make target that should catch a unit's faults (default test_<unit>)")
    args = parser.parse_args()

    targets = dict(entry.split("=", 1) for entry in args.target)
    for path in args.files:
        if len(path.parts) < 3 or path.parts[0] != "rtl" or not path.is_file():
            sys.exit(f"mutants_draw: {path} is not a file under rtl/<unit>/")

    rows = read_table()
    taken = {(row["file"], int(row["line"])) for row in rows}
    control_rows = sum(row["category"] == "control" for row in rows)
    control_count = min(args.count, max(0, -(-(len(rows) + args.count) // 2) - control_rows))

    pools = candidates(args.files, taken)
    chosen = []
    for category, count in (("control", control_count), ("data", args.count - control_count)):
        source = random_stream(f"{args.seed}:{category}")
        try:
            chosen += [(category, entry) for entry in draw(pools[category], count, source)]
        finally:
            source.unlink()

    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    lines = []
    if not TABLE.exists():
        lines.append("\t".join(COLUMNS))
    lines.append("# " + " ".join(["scripts/mutants_draw.py", "--count", str(args.count), "--seed",
                                  str(args.seed)] + [f"--target {entry}" for entry in args.target]
                                 + [str(path) for path in args.files]))
    for category, (path, number, code, operators) in chosen:
        pick = zlib.crc32(f"{args.seed}:{path}:{number}".encode()) % len(operators)
        unit = path.parts[1]
        new = operators[pick][1]
        lines.append("\t".join([f"M{next_id:03d}", unit, str(path), str(number), code, new, category,
                                targets.get(unit, f"test_{unit}")]))
        next_id += 1

    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("a") as table:
        table.write("\n".join(lines) + "\n")
    print(f"mutants_draw: appended {len(chosen)} rows ({control_count} control) to {TABLE}")


if __name__ == "__main__":
    main()

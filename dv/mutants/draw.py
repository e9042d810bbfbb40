#!/usr/bin/env python3
import argparse
import hashlib
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "operator", "class", "test", "ci", "waiver"]

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|genvar|localparam|parameter|typedef|input|output|inout"
    r"|import|export|module|endmodule|package|endpackage|interface|endinterface|modport|function"
    r"|endfunction|task|endtask|generate|endgenerate|for|initial|final|assert|assume|cover|bind)\b"
)
TYPED_DECLARATION = re.compile(r"^\w+(::\w+)?(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*(\s*,\s*\w+)*\s*;$")
PROCEDURE = re.compile(r"\balways_(ff|comb)\b")
RESET_CONDITION = re.compile(r"^\s*!\s*rst_n\w*\s*$")
LVALUE = re.compile(r"^(assign\s+)?[\w.\[\]{}:,+\-*'\s]+$")


def mask_comments(lines):
    # blank out comments and strings, keeping columns
    masked = []
    in_block = False
    for text in lines:
        out = list(text)
        index = 0
        in_string = False
        while index < len(text):
            pair = text[index:index + 2]
            if in_block:
                if pair == "*/":
                    out[index] = out[index + 1] = " "
                    in_block = False
                    index += 2
                    continue
                out[index] = " "
            elif in_string:
                if text[index] == "\\":
                    out[index] = " "
                    if index + 1 < len(text):
                        out[index + 1] = " "
                    index += 2
                    continue
                if text[index] == '"':
                    in_string = False
                out[index] = " "
            elif pair == "//":
                out[index:] = " " * (len(text) - index)
                break
            elif pair == "/*":
                out[index] = out[index + 1] = " "
                in_block = True
                index += 2
                continue
            elif text[index] == '"':
                in_string = True
                out[index] = " "
            index += 1
        masked.append("".join(out))
    return masked


def closing(code, start):
    depth = 0
    for index in range(start, len(code)):
        if code[index] in "([{":
            depth += 1
        elif code[index] in ")]}":
            depth -= 1
            if depth == 0:
                return index
    return None


def depth_map(code, start, end):
    depth = 0
    depths = []
    for index in range(start, end):
        if code[index] in ")]}":
            depth -= 1
        depths.append(depth)
        if code[index] in "([{":
            depth += 1
    return depths


def top_level(code, start, end):
    # positions at nesting depth zero inside a span
    depths = depth_map(code, start, end)
    return [start + offset for offset, depth in enumerate(depths) if depth == 0]


def outside_brackets(code, start, end):
    # positions of a span that are not inside an index or part select
    depth = 0
    positions = []
    for index in range(start, end):
        if code[index] == "]":
            depth -= 1
        if depth == 0:
            positions.append(index)
        if code[index] == "[":
            depth += 1
    return positions


def statement_span(code, start):
    # right-hand side of an assignment in code[start:], if any
    end = code.rfind(";")
    if end < start or code[end + 1:].strip():
        return None
    returned = re.match(r"\s*return\s+", code[start:])
    if returned:
        return start + returned.end(), end, None
    for index in top_level(code, start, end):
        if code[index:index + 2] == "<=":
            op_end = index + 2
        elif code[index] == "=" and code[index + 1] != "=" and code[index - 1] not in "=!<>":
            op_end = index + 1
        elif code[index] in "()?":
            return None
        else:
            continue
        lhs = code[start:index].strip()
        if not lhs or not LVALUE.match(lhs):
            return None
        while op_end < end and code[op_end] == " ":
            op_end += 1
        target = re.sub(r"\s+", "", re.sub(r"^assign\s+", "", lhs))
        return (op_end, end, target) if op_end < end else None
    return None


def line_spans(code):
    # (start, end, kind, target) for the conditions and expressions of one line
    spans = []
    stripped = code.strip()
    if not stripped or DECLARATION.match(stripped) or TYPED_DECLARATION.match(stripped):
        return spans
    if stripped.startswith("."):
        open_paren = code.find("(")
        close_paren = closing(code, open_paren) if open_paren >= 0 else None
        if close_paren is not None and close_paren > open_paren + 1:
            spans.append((open_paren + 1, close_paren, "port", None))
        return spans

    tail = 0
    for match in re.finditer(r"\b(if|case[zx]?)\s*\(", code):
        if match.start() < tail:
            continue
        open_paren = match.end() - 1
        close_paren = closing(code, open_paren)
        if close_paren is None:
            return []
        kind = "condition" if match.group(1) == "if" else "select"
        spans.append((open_paren + 1, close_paren, kind, None))
        tail = close_paren + 1

    rest = code[tail:]
    skip = re.match(r"\s*((else|begin|end)\b\s*)*", rest).end()
    start = tail + skip
    label = re.match(r"[^:=?()\[]*?[^:]:(?!:)", code[start:]) if not spans else None
    if label and not re.search(r"\bbegin\b", code[start:start + label.end()]):
        start += label.end()
    statement = statement_span(code, start)
    if statement:
        spans.append((statement[0], statement[1], "rhs", statement[2]))
    return spans


def edits_in(code, spans, pattern, replace, nested=False):
    edits = []
    for start, end, _, _ in spans:
        allowed = set(range(start, end)) if nested else set(outside_brackets(code, start, end))
        for match in re.finditer(pattern, code[start:end]):
            position = start + match.start()
            if position in allowed:
                edits.append((position, start + match.end(), replace(match)))
    return edits


def op_cond_invert(code, spans, context):
    # an inverted reset is caught by any test, so it is not worth a draw
    return [(start, end, "!(" + code[start:end].strip() + ")")
            for start, end, kind, _ in spans
            if kind == "condition" and not RESET_CONDITION.match(code[start:end])]


def op_eq_ne(code, spans, context):
    swap = {"==": "!=", "!=": "=="}
    return edits_in(code, spans, r"(?<![=!<>])(==|!=)(?!=)", lambda m: swap[m.group(1)], nested=True)


def op_relational(code, spans, context):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return edits_in(code, spans, r"(?<![<>=!\-])(<=|>=|<|>)(?![<>=])",
                    lambda m: swap[m.group(1)], nested=True)


def op_add_sub(code, spans, context):
    swap = {"+": "-", "-": "+"}
    return edits_in(code, spans, r"(?<=[\w)\]}'\s])(?<![+\-])([+\-])(?![+\-:=])",
                    lambda m: swap[m.group(1)])


def op_and_or(code, spans, context):
    swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}
    return edits_in(code, spans, r"(&&|\|\||(?<![&|~])[&|](?![&|=]))",
                    lambda m: swap[m.group(1)], nested=True)


def op_const_flip(code, spans, context):
    swap = {"0": "1", "1": "0"}
    return edits_in(code, spans, r"(?<![\w'])(1'b|')([01])\b",
                    lambda m: m.group(1) + swap[m.group(2)], nested=True)


def op_term_drop(code, spans, context):
    edits = []
    for start, end, kind, _ in spans:
        if kind == "select":
            continue
        positions = top_level(code, start, end)
        if any(code[index] == "?" for index in positions):
            continue
        operators = [index for index in positions
                     if code[index:index + 2] in ("&&", "||")]
        width = 2
        if not operators:
            operators = [index for index in positions
                         if code[index] in "&|" and code[index - 1] not in "&|~("
                         and code[index + 1] not in "&|="
                         and code[start:index].strip()]
            width = 1
        if not operators:
            continue
        for term in range(len(operators) + 1):
            if term == 0:
                cut_start, cut_end = start, operators[0] + width
            else:
                cut_start = operators[term - 1]
                cut_end = operators[term] if term < len(operators) else end
            kept = (code[start:cut_start] + code[cut_end:end]).strip()
            edits.append((start, end, kept))
    return edits


def op_reset_stuck(code, spans, context):
    if not context["sequential"] or context["reset"]:
        return []
    edits = []
    for start, end, kind, target in spans:
        value = context["reset_values"].get(target) if kind == "rhs" else None
        if value is not None and code[start:end].strip() != value:
            edits.append((start, end, value))
    return edits


def op_off_by_one(code, spans, context):
    def bump(match):
        if match.group("base"):
            width = int(match.group("width"))
            radix = {"d": 10, "h": 16, "b": 2, "o": 8}[match.group("base")[-1].lower()]
            value = int(match.group("digits").replace("_", ""), radix)
            value = value + 1 if value + 1 < (1 << width) else value - 1
            digits = {10: str(value), 16: format(value, "x"), 2: format(value, "b"),
                      8: format(value, "o")}[radix]
            return f"{width}'{match.group('base')}{digits}"
        return str(int(match.group("plain")) + 1)

    pattern = (r"(?<![\w'.$])(?:(?P<width>\d+)'(?P<base>[sS]?[dDhHbBoO])(?P<digits>[0-9a-fA-F_]+)"
               r"|(?P<plain>\d+)(?![\w'.]))")
    edits = edits_in(code, spans, pattern, bump)
    return [edit for edit in edits if not re.match(r"1'[sS]?[bB]", code[edit[0]:edit[1]])]


OPERATORS = {
    "cond-invert": op_cond_invert,
    "eq-ne": op_eq_ne,
    "relational": op_relational,
    "add-sub": op_add_sub,
    "and-or": op_and_or,
    "const-flip": op_const_flip,
    "term-drop": op_term_drop,
    "reset-stuck": op_reset_stuck,
    "off-by-one": op_off_by_one,
}


def scan_file(path):
    # yield (line number, text, code, spans, context), context None outside procedures
    lines = path.read_text().splitlines()
    masked = mask_comments(lines)
    depth = 0
    block = None
    in_function = False
    in_parameters = False
    for number, (text, code) in enumerate(zip(lines, masked), start=1):
        opens = len(re.findall(r"\bbegin\b", code))
        closes = len(re.findall(r"\bend\b", code))
        procedure = PROCEDURE.search(code)
        if procedure and block is None:
            single = opens == 0
            if not (single and code.rstrip().endswith(";")):
                block = {"depth": depth, "sequential": procedure.group(1) == "ff",
                         "reset_values": {}, "reset_depth": None, "reset_next": False,
                         "single": single}
            depth += opens - closes
            yield number, text, code, [], None
            continue

        if block is None:
            if re.match(r"\s*function\b", code):
                in_function = True
            elif re.match(r"\s*endfunction\b", code):
                in_function = False
            if re.search(r"#\s*\($", code):
                in_parameters = True
            elif in_parameters and code.lstrip().startswith(")"):
                in_parameters = False
            spans = [] if in_parameters else line_spans(code)
            # generate conditions choose structure, not logic
            if not in_function and any(span[2] in ("condition", "select") for span in spans):
                spans = []
            depth += opens - closes
            yield number, text, code, spans, None
            continue

        spans = line_spans(code)
        in_reset = block["reset_depth"] is not None or block["reset_next"]
        block["reset_next"] = False
        if re.match(r"\s*end\s+else\b", code) and block["reset_depth"] == depth - 1:
            block["reset_depth"] = None
            in_reset = False
        for start, end, kind, _ in spans:
            if kind == "condition" and RESET_CONDITION.match(code[start:end]):
                in_reset = True
                if opens:
                    block["reset_depth"] = depth
                elif not any(span[2] == "rhs" for span in spans):
                    block["reset_next"] = True
        if in_reset:
            for start, end, kind, target in spans:
                if kind == "rhs":
                    block["reset_values"].setdefault(target, code[start:end].strip())
        context = {"sequential": block["sequential"], "reset": in_reset,
                   "reset_values": block["reset_values"]}

        depth += opens - closes
        if block["reset_depth"] is not None and depth <= block["reset_depth"]:
            block["reset_depth"] = None
        if depth <= block["depth"] and (not block["single"] or code.rstrip().endswith(";")):
            block = None
        yield number, text, code, spans, context


def candidates(path):
    found = []
    for number, text, code, spans, context in scan_file(path):
        if not spans:
            continue
        kind = "control" if context is not None else "data"
        context = context or {"sequential": False, "reset": False, "reset_values": {}}
        operators = {}
        for name, operator in OPERATORS.items():
            edits = [edit for edit in operator(code, spans, context)
                     if text[edit[0]:edit[1]] != edit[2]]
            if edits:
                operators[name] = edits
        if operators:
            found.append((number, text, kind, operators))
    return found


def unit_files(unit):
    listing = REPO / "rtl" / unit / f"{unit}.f"
    if not listing.is_file():
        sys.exit(f"draw: missing {listing.relative_to(REPO)}")
    files = []
    for line in listing.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith(("-", "+")) and line.endswith(".sv"):
            files.append(line)
    return files


def default_test(unit, file):
    folder = Path("dv") / "tests" / "unit" / unit
    module = Path(file).stem.removeprefix("cro_")
    for name in (f"test_{module}.py", f"test_{unit}.py"):
        if (REPO / folder / name).is_file():
            return str(folder / name)
    return str(folder)


def read_table(path):
    lines = path.read_text().splitlines() if path.exists() else []
    rows = [dict(zip(COLUMNS, line.split("\t"))) for line in lines
            if line and not line.startswith("#") and not line.startswith("id\t")]
    return lines, rows


def random_source(seed):
    folder = REPO / "build" / "mutants" / "draw"
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / f"seed-{seed}.bin"
    path.write_bytes(hashlib.shake_256(f"cro-mutants-{seed}".encode()).digest(1 << 20))
    return path


def shuffle(entries, count, source):
    if count <= 0 or not entries:
        return []
    with tempfile.NamedTemporaryFile("w", suffix=".txt") as listing:
        listing.write("".join(entry + "\n" for entry in entries))
        listing.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", listing.name],
                                check=True, capture_output=True, text=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(description="draw one-line RTL mutants for a unit")
    parser.add_argument("--unit", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--test", help="pytest node id for every drawn row")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--dry-run", action="store_true")
    args = parser.parse_args()

    lines, rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}

    pools = {"control": {}, "data": {}}
    for file in unit_files(args.unit):
        for number, text, kind, operators in candidates(REPO / file):
            if (file, str(number)) not in taken:
                pools[kind][f"{file}:{number}"] = (text, operators)

    # half control, half the rest, and the other class makes up a shortfall
    wanted = {"control": (args.count + 1) // 2, "data": args.count // 2}
    for kind, other in (("control", "data"), ("data", "control")):
        shortfall = wanted[kind] - len(pools[kind])
        if shortfall > 0:
            print(f"draw: only {len(pools[kind])} {kind} lines, {shortfall} more from {other}")
            wanted[kind] -= shortfall
            wanted[other] += shortfall

    source = random_source(args.seed)
    numbers = [int(row["id"].lstrip("m")) for row in rows if row["id"].lstrip("m").isdigit()]
    next_id = max(numbers, default=0) + 1
    added = []
    for kind in ("control", "data"):
        for entry in shuffle(sorted(pools[kind], key=lambda key: (key.split(":")[0], int(key.split(":")[1]))),
                             wanted[kind], source):
            file, number = entry.rsplit(":", 1)
            text, operators = pools[kind][entry]
            chooser = random.Random(f"{args.seed}:{entry}")
            operator = chooser.choice(sorted(operators))
            start, end, replacement = chooser.choice(operators[operator])
            mutated = text[:start] + replacement + text[end:]
            added.append({
                "id": f"m{next_id:03d}", "unit": args.unit, "file": file, "line": number,
                "old": text.strip(), "new": mutated.strip(), "operator": operator, "class": kind,
                "test": args.test or default_test(args.unit, file), "ci": "no", "waiver": "-",
            })
            next_id += 1

    if len(added) < args.count:
        print(f"draw: {len(added)} of {args.count} rows drawn, the unit has no more mutable lines")
    for row in added:
        print(f"{row['id']}  {row['file']}:{row['line']}  {row['operator']}  {row['class']}")
        print(f"      - {row['old']}")
        print(f"      + {row['new']}")
    if args.dry_run or not added:
        return
    with args.table.open("a") as table:
        for row in added:
            table.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"draw: {len(added)} rows added to {args.table}")


if __name__ == "__main__":
    main()

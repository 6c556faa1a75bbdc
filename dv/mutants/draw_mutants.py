#!/usr/bin/env python3

import argparse
import fnmatch
import hashlib
import random
import re
import subprocess
import sys
from pathlib import Path

INTRO = [
    "# Deliberate test bugs: each row is one changed RTL line, applied only to a",
    "# copy of the repository in build/mutants/<id>/ by run_mutants.py and run",
    "# against the test named in its row. A later draw only adds rows. A row",
    "# leaves only when it does not build or its line is gone. A row follows its",
    "# old text when edits above it move its line number.",
    "# Classes: control lines name a signal with a control word (valid, ready,",
    "# rst, lock, bank, count and the like, listed in draw_mutants.py), every",
    "# other line with logic is datapath.",
]

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]

# A line is control when one of its names holds one of these words between
# underscores (in_valid_s1, csr_tx_en, swq_count). Every other line is datapath.
CONTROL_WORDS = {
    "valid", "ready", "rst", "reset", "state", "lock", "busy", "req", "ack",
    "done", "fire", "sync", "push", "flush", "queue", "swq", "count", "cnt",
    "ptr", "gap", "txon", "txen", "en", "we", "wr", "rd", "sel", "irq",
    "status", "bank", "byp", "bypass", "resp", "pend", "pending", "head",
    "tail", "full", "empty", "err", "late", "drain", "hold", "arm", "start",
    "stop", "ev", "verdict", "check", "rej", "ok", "awvalid", "wvalid",
    "arvalid", "rvalid", "bvalid", "awready", "wready", "arready", "wait",
    "accept", "finish", "active", "idle", "flag", "mode", "grant", "timeout",
    "chk", "lead", "order", "drop", "gone", "match", "hit", "rule", "moved",
}

OPERATORS = [
    "invert_condition",
    "swap_eq_ne",
    "swap_add_sub",
    "constant_off_by_one",
    "swap_and_or",
    "drop_reset_assignment",
    "swap_compare",
]

SKIP_START = re.compile(
    r"^(module|endmodule|input|output|inout|localparam|parameter|genvar|integer|"
    r"begin|end|else|endcase|generate|endgenerate|default\s*:\s*;|for\s*\(|"
    r"always\s*@|initial|function|endfunction|`|\.|\)|\()"
)
DECLARATION = re.compile(r"^(wire|reg)\b")
INSTANCE = re.compile(r"^[a-z_][a-z0-9_]*\s*(#\s*\(|u_[a-z0-9_]*\s*\()")
IDENT = re.compile(r"[A-Za-z_][A-Za-z0-9_$]*")
LITERAL = re.compile(r"(\d+)?'([sS]?)([bdhBDH])([0-9a-fA-F_]+)|\b(\d+)\b")
GENERATE_BLOCK = re.compile(r"\bbegin\s*:")
REPEAT = re.compile(r"\{\s*(\d+|\([^()]*\)|[A-Za-z_]\w*)\s*\{")
FILL = re.compile(r"\{[^{}]*\{\s*$")
RESET_IF = re.compile(r"\bif\s*\(\s*(!|~)\s*rst\w*\s*\)")


def split_comment(text):
    """Code part and comment part of one line."""
    index = text.find("//")
    if index < 0:
        return text, ""
    return text[:index], text[index:]


def masked(code):
    """Code with selects, replication counts and strings blanked, so that
    edits never land in a bit select, a part select or a replication count."""
    out = list(code)
    depth = 0
    for index, char in enumerate(code):
        if char == "[":
            depth += 1
        if depth:
            out[index] = " "
        if char == "]" and depth:
            depth -= 1
    text = "".join(out)
    text = REPEAT.sub(lambda m: "{" + " " * (len(m.group(0)) - 2) + "{", text)
    text = re.sub(r'"[^"]*"', lambda m: " " * len(m.group(0)), text)
    return text


def rhs_start(code):
    """Index where the expression part of a statement starts."""
    match = re.search(r"(<=|(?<![=!<>])=(?!=))", code)
    if match and not code.lstrip().startswith("if"):
        return match.end()
    return 0


def operand_before(text, index):
    """True when the token before index ends an operand, so the operator at
    index is binary."""
    before = text[:index].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]}'")


def sites(operator, code, in_reset):
    """Spans (start, end, replacement) where the operator applies."""
    view = masked(code)
    start = rhs_start(code)
    found = []
    if operator == "invert_condition":
        match = re.search(r"\bif\s*\(", code)
        if match:
            depth = 0
            for index in range(match.end() - 1, len(code)):
                if code[index] == "(":
                    depth += 1
                elif code[index] == ")":
                    depth -= 1
                    if depth == 0:
                        inner = code[match.end():index]
                        found.append((match.end(), index, "!(" + inner + ")"))
                        break
    elif operator == "swap_eq_ne":
        for match in re.finditer(r"==|!=", view):
            if match.start() >= start or start == 0:
                new = "!=" if match.group(0) == "==" else "=="
                found.append((match.start(), match.end(), new))
    elif operator == "swap_add_sub":
        for match in re.finditer(r"(?<![+\-<>=!])[+\-](?![+\-:=])", view):
            if match.start() < start or not operand_before(view, match.start()):
                continue
            new = "-" if match.group(0) == "+" else "+"
            found.append((match.start(), match.end(), new))
    elif operator == "constant_off_by_one":
        for match in LITERAL.finditer(view):
            if match.start() < start or FILL.search(view[:match.start()]):
                continue
            if match.group(5) is not None:
                value = int(match.group(5))
                new = str(value + 1)
            else:
                width = int(match.group(1)) if match.group(1) else 32
                base = {"b": 2, "d": 10, "h": 16}[match.group(3).lower()]
                digits = match.group(4).replace("_", "")
                try:
                    value = int(digits, base)
                except ValueError:
                    continue
                value = (value + 1) % (1 << width)
                if base == 2:
                    body = format(value, "0%db" % len(digits))
                elif base == 16:
                    body = format(value, "x")
                else:
                    body = str(value)
                prefix = match.group(1) or ""
                new = "%s'%s%s%s" % (prefix, match.group(2), match.group(3), body)
            found.append((match.start(), match.end(), new))
    elif operator == "swap_and_or":
        for match in re.finditer(r"&&|\|\||(?<![&|~^])[&|](?![&|=])", view):
            if match.start() < start and "if" not in code:
                continue
            token = match.group(0)
            if len(token) == 1 and not operand_before(view, match.start()):
                continue
            new = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[token]
            found.append((match.start(), match.end(), new))
    elif operator == "drop_reset_assignment":
        if in_reset and re.match(r"^\s*[A-Za-z_][\w\[\]:]*\s*<=.*;\s*$", code):
            indent = len(code) - len(code.lstrip())
            found.append((indent, len(code.rstrip()), ";"))
    elif operator == "swap_compare":
        for match in re.finditer(r"<=|>=|(?<![<>])<(?![<=])|(?<![<>])>(?![>=])", view):
            if match.start() < start:
                continue
            new = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(0)]
            found.append((match.start(), match.end(), new))
    return found


def eligible_lines(path):
    """Yield (line number, text, class, in_reset) for lines with logic."""
    lines = path.read_text().splitlines()
    in_block_comment = False
    in_constant = False
    reset_depth = None
    depth = 0
    for number, text in enumerate(lines, start=1):
        code, _ = split_comment(text)
        if in_block_comment:
            if "*/" in code:
                in_block_comment = False
            continue
        if "/*" in code:
            in_block_comment = "*/" not in code
            continue
        stripped = code.strip()

        # reset branch tracking by begin/end depth
        opens = len(re.findall(r"\bbegin\b", code))
        closes = len(re.findall(r"\bend\b", code))
        in_reset = reset_depth is not None
        depth -= closes
        if reset_depth is not None and depth < reset_depth:
            reset_depth = None
        if RESET_IF.search(code) and opens:
            reset_depth = depth + 1
        depth += opens

        # constant declarations that run over several lines
        if in_constant:
            in_constant = not stripped.endswith(";")
            continue
        if re.match(r"^(localparam|parameter)\b", stripped) and not stripped.endswith(";"):
            in_constant = not stripped.endswith(",")
            continue

        if not stripped or SKIP_START.match(stripped) or INSTANCE.match(stripped):
            continue
        if GENERATE_BLOCK.search(stripped) or RESET_IF.search(stripped):
            continue
        if DECLARATION.match(stripped) and "=" not in stripped:
            continue
        words = set()
        for name in IDENT.findall(code):
            words.update(part.lower() for part in name.split("_"))
        line_class = "control" if words & CONTROL_WORDS else "datapath"
        if not any(sites(op, code, in_reset) for op in OPERATORS):
            continue
        yield number, text, line_class, in_reset


def unit_files(rtl, units):
    """Map each RTL file to the unit whose tree instantiates it. A unit that
    sits inside another unit's tree keeps its own files, so the innermost
    unit wins. A module that several units instantiate side by side (a shared
    wrapper) belongs to none."""
    modules = {}
    for path in sorted(rtl.glob("*.v")):
        for name in re.findall(r"^\s*module\s+(\w+)", path.read_text(), re.M):
            modules[name] = path
    children = {}
    for name, path in modules.items():
        code = "\n".join(split_comment(line)[0] for line in path.read_text().splitlines())
        found = re.findall(r"^\s*(\w+)\s*(?:#\s*\(|\w+\s*\()", code, re.M)
        children[name] = {child for child in found if child in modules and child != name}
    trees = {}
    for unit in units:
        stack, seen = [unit], set()
        while stack:
            name = stack.pop()
            if name in seen or name not in modules:
                continue
            seen.add(name)
            stack.extend(children[name])
        trees[unit] = seen
    owners = {}
    for unit, seen in trees.items():
        for name in seen:
            owners.setdefault(modules[name], set()).add(unit)
    for path, owner in owners.items():
        outer = {unit for unit in owner
                 if any(other != unit and other in trees[unit] for other in owner)}
        owner -= outer
    return {path: next(iter(owner)) for path, owner in owners.items() if len(owner) == 1}


def unit_test(root, unit):
    """The first test target of the unit's own fragment, else that of the
    top-level testbench."""
    short = unit[len("tmo_"):] if unit.startswith("tmo_") else unit
    for fragment in (root / "dv" / "unit" / unit / "unit.mk",
                     root / "dv" / "unit" / short / "unit.mk",
                     root / "dv" / "tb" / "tb.mk"):
        if fragment.exists():
            match = re.search(r"^\s*TEST_TARGETS\s*\+?=\s*(\S+)", fragment.read_text(), re.M)
            if match:
                return match.group(1)
    return "test-%s" % unit


def random_source(seed, folder):
    """A fixed stream of bytes for shuf, so that a seed gives one draw."""
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / ("random_%d.bin" % seed)
    block = hashlib.sha256(str(seed).encode()).digest()
    with path.open("wb") as handle:
        for _ in range(1 << 15):
            handle.write(block)
            block = hashlib.sha256(block).digest()
    return path


def shuf(items, count, source):
    if not items or count <= 0:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), "--random-source=%s" % source],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


def mutate(text, operator, in_reset, rng):
    code, comment = split_comment(text)
    choices = sites(operator, code, in_reset)
    begin, end, replacement = rng.choice(choices)
    return code[:begin] + replacement + code[end:] + comment


def locate(lines, row):
    """Index in lines of the row's line. A row follows its old text, because
    edits above it move its number: the copy nearest the drawn number wins,
    and None means the text is gone or two copies are equally near."""
    drawn = int(row["line"]) - 1
    found = sorted((index for index, text in enumerate(lines) if text == row["old"]),
                   key=lambda index: abs(index - drawn))
    if not found:
        return None
    if len(found) > 1 and abs(found[0] - drawn) == abs(found[1] - drawn):
        return None
    return found[0]


def read_table(path):
    header, rows = [], []
    if path.exists():
        for line in path.read_text().splitlines():
            if line.startswith("#"):
                header.append(line)
            elif line.startswith("id\t") or not line.strip():
                continue
            else:
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return header, rows


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults into the mutant table.")
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--rtl", default="rtl", help="RTL folder below the root")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", required=True, help="units to draw from")
    parser.add_argument("--files", default="",
                        help="file name patterns that limit the draw (tmo_cap*.v)")
    parser.add_argument("--count", type=int, required=True, help="rows, half of each class")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--note", default="", help="header note for this draw")
    parser.add_argument("--scratch", default="build/mutants", help="folder for the byte stream")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    units = args.units.split()
    table = root / args.table
    header, rows = read_table(table)
    if not header:
        header = list(INTRO)
    taken = set()
    for row in rows:
        path = root / row["file"]
        index = locate(path.read_text().splitlines(), row) if path.exists() else None
        if index is not None:
            taken.add((row["file"], str(index + 1)))

    candidates = {"control": [], "datapath": []}
    details = {}
    owners = unit_files(root / args.rtl, units)
    patterns = args.files.split()
    for path in sorted(owners):
        if patterns and not any(fnmatch.fnmatch(path.name, pattern) for pattern in patterns):
            continue
        unit = owners[path]
        relative = path.relative_to(root).as_posix()
        for number, text, line_class, in_reset in eligible_lines(path):
            if (relative, str(number)) in taken:
                continue
            key = "%s:%d" % (relative, number)
            candidates[line_class].append(key)
            details[key] = (unit, relative, number, text, line_class, in_reset)

    source = random_source(args.seed, root / args.scratch)
    half = args.count // 2
    drawn = shuf(candidates["control"], args.count - half, source)
    drawn += shuf(candidates["datapath"], half, source)
    if len(drawn) < args.count:
        sys.exit("draw: only %d eligible lines for %d rows" % (len(drawn), args.count))

    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    rng = random.Random(args.seed)
    for key in drawn:
        unit, relative, number, text, line_class, in_reset = details[key]
        code, _ = split_comment(text)
        usable = [op for op in OPERATORS if sites(op, code, in_reset)]
        operator = rng.choice(usable)
        rows.append({
            "id": "m%02d" % next_id,
            "unit": unit,
            "file": relative,
            "line": str(number),
            "class": line_class,
            "operator": operator,
            "old": text,
            "new": mutate(text, operator, in_reset, rng),
            "test": unit_test(root, unit),
        })
        next_id += 1

    header.append(
        "# Draw with seed %d: %d rows from %s (%d control lines and %d datapath "
        "lines were eligible).%s" % (
            args.seed, len(drawn), " ".join(units), len(candidates["control"]),
            len(candidates["datapath"]), (" " + args.note) if args.note else "")
    )
    with table.open("w") as handle:
        for line in header:
            handle.write(line + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print("draw: %d rows added to %s" % (len(drawn), table))


if __name__ == "__main__":
    main()

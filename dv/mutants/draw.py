#!/usr/bin/env python3
"""Draw mutant lines across the RTL units and append them to the mutant table."""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

UNITS = ["csr", "rdma", "tile", "pyr", "tmem", "warp", "grad", "sor", "lvl", "out", "wdma"]
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
HEADER = [
    "# Mutant table",
    "# Every row is a deliberate test bug, planted by dv/mutants/run.sh in a copy of rtl/ and",
    "# never in the product. A row leaves the table only when its line is gone or it does not",
    "# build; later draws only add rows.",
    "# The test is a unit test, one top-level case (top:NAME) or the short top-level set (top-quick).",
]

# Fault operators, tried in this order
# Each entry is a name, a pattern on the code part of a line and its replacement.
OPERATORS = [
    ("eq-to-ne", re.compile(r"(?<![=!<>])==(?!=)"), "!="),
    ("ne-to-eq", re.compile(r"!=(?!=)"), "=="),
    ("le-to-lt", re.compile(r"(?<![<>=!])<=(?!=)"), "<"),
    ("ge-to-gt", re.compile(r"(?<![<>=])>=(?!=)"), ">"),
    ("lt-to-le", re.compile(r"(?<![<'])<(?![<=])"), "<="),
    ("gt-to-ge", re.compile(r"(?<![>\-])>(?![>=])"), ">="),
    ("and-to-or", re.compile(r"&&"), "||"),
    ("or-to-and", re.compile(r"\|\|"), "&&"),
    ("bitand-to-bitor", re.compile(r"(?<=[\w\)\]] )&(?= [\w\(\{~!])"), "|"),
    ("bitor-to-bitand", re.compile(r"(?<=[\w\)\]] )\|(?= [\w\(\{~!])"), "&"),
    ("plus-to-minus", re.compile(r"(?<=[\w\)\]] )\+(?= [\w\(\{])"), "-"),
    ("minus-to-plus", re.compile(r"(?<=[\w\)\]] )-(?= [\w\(\{])"), "+"),
    ("one-to-zero", re.compile(r"1'b1"), "1'b0"),
    ("zero-to-one", re.compile(r"1'b0"), "1'b1"),
    ("index-plus-one", re.compile(r"(?<=\[)(\w+) ?\+ ?1(?=\])"), r"\1 + 0"),
    ("drop-not", re.compile(r"!(?!=)(?=[\w\(])"), ""),
]

CONTROL_NAME = re.compile(
    r"(valid|ready|state|count|pointer|busy|done|idle|first|last|step|start|active|"
    r"enable|_en$|^en$|_we$|^we$|_re$|^re$|take|issue|load|push|pop|claim|credit|space|"
    r"free|full|empty|flush|abort|retire|index|row|pair|col|slot|sel|owner|fire|pending|"
    r"seen|ok$|_q$|^in_pass|ahead|tail|flag|inflight|outstanding)", re.IGNORECASE)
SKIP_LINE = re.compile(
    r"^\s*(//|logic\b|input\b|output\b|inout\b|localparam\b|parameter\b|typedef\b|import\b|"
    r"module\b|endmodule|package\b|function\b|endfunction|task\b|genvar\b|assert\b|assume\b|"
    r"cover\b|else \$|\$error|\$fatal|`)")
CAST_WIDTH = re.compile(r"[^()]*\)'")
DECL_ONE_BIT = re.compile(r"^\s*(?:input|output)?\s*logic\s+(\w+)\s*[;,]?\s*$")


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def statement_target(code):
    """Return the assigned name of a statement head, or None."""
    match = re.match(r"^\s*assign\s+([\w\.]+)(?:\[[^\]]*\])*\s*=", code)
    if match:
        return match.group(1)
    match = re.match(r"^\s*([\w\.]+)(?:\[[^\]]*\])*\s*(<=|=)(?!=)", code)
    if match:
        return match.group(1)
    match = re.match(r"^\s*\.(\w+)\s*\(", code)
    if match and not match.group(1).isupper():
        return match.group(1)
    return None


def candidates(path, unit):
    """Yield (line number, kind, old line, new line, operator) for every mutable line."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    one_bit = {m.group(1) for m in (DECL_ONE_BIT.match(strip_comment(l)) for l in lines) if m}

    in_checks = False
    target = None
    head_is_condition = False
    continuing = False
    for number, text in enumerate(lines, start=1):
        code = strip_comment(text)
        if re.match(r"^\s*`ifndef\s+SYNTHESIS", code):
            in_checks = True
        if in_checks:
            if re.match(r"^\s*`endif", code):
                in_checks = False
            continue
        if not code.strip():
            continue

        # Follow the statement the line belongs to
        if not continuing:
            head_is_condition = bool(re.match(r"^\s*(end\s+)?(else\s+)?(if|case|unique case)\b", code))
            target = statement_target(code)
        continuing = not re.search(r"[;{]\s*$|\bbegin\s*$|\bend\s*$|\(\s*$|,\s*$|\)\s*$", code)
        if SKIP_LINE.match(text) or "assert" in code or "rst_n" in code:
            continue

        if head_is_condition:
            kind = "control"
        elif target is None:
            continue
        elif target in one_bit or CONTROL_NAME.search(target.split(".")[-1]):
            kind = "control"
        else:
            kind = "datapath"

        # Pick the operators that apply
        body = code
        assign_at = None
        nba = re.match(r"^(\s*[\w\.]+(?:\[[^\]]*\])*\s*)<=", code)
        if nba:
            assign_at = len(nba.group(1))
        options = []
        for name, pattern, replacement in OPERATORS:
            for found in pattern.finditer(body):
                if assign_at is not None and found.start() == assign_at:
                    continue
                if CAST_WIDTH.match(body, found.end()):
                    continue
                new_code = body[:found.start()] + found.expand(replacement) + body[found.end():]
                options.append((name, new_code))
                break
        if nba and target in one_bit:
            rhs = code[assign_at + 2:].strip()
            if rhs.endswith(";") and not re.match(r"^[\d']", rhs):
                options.append(("negate-nba", code[:assign_at + 2] + " !(" + rhs[:-1].strip() + ");"))
        if not options:
            continue
        digest = hashlib.sha256(f"{path}:{number}".encode()).digest()
        name, new_code = options[digest[0] % len(options)]
        old_line = text.strip()
        new_line = (new_code + text[len(code):]).strip()
        yield number, kind, old_line, new_line, name


def random_bytes(seed, size=1 << 20):
    """Return a fixed byte stream for shuf, derived from the seed."""
    blocks = []
    for counter in range(size // 32):
        blocks.append(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
    return b"".join(blocks)


def shuffle(items, seed):
    with tempfile.NamedTemporaryFile() as source:
        source.write(random_bytes(seed))
        source.flush()
        order = subprocess.run(["shuf", f"--random-source={source.name}", "-i", f"0-{len(items) - 1}"],
                               check=True, capture_output=True, text=True).stdout.split()
    return [items[int(i)] for i in order]


def read_table(path):
    rows = []
    if os.path.exists(path):
        with open(path) as handle:
            for text in handle:
                if text.startswith("#") or not text.strip():
                    continue
                fields = text.rstrip("\n").split("\t")
                if fields[0] != "id":
                    rows.append(dict(zip(COLUMNS, fields)))
    return rows


def relocate(table, root, window):
    """Move each row's line number to the nearest line that still holds its old text."""
    with open(table) as handle:
        texts = handle.read().split("\n")
    moved = gone = 0
    for index, text in enumerate(texts):
        if text.startswith("#") or not text.strip():
            continue
        fields = text.split("\t")
        if fields[0] == "id" or len(fields) < len(COLUMNS):
            continue
        row = dict(zip(COLUMNS, fields))
        path = os.path.join(root, row["file"])
        if not os.path.exists(path):
            print(f"relocate: {row['id']} {row['file']} missing, line gone")
            gone += 1
            continue
        with open(path) as source:
            lines = [line.strip() for line in source.read().split("\n")]
        recorded = int(row["line"])
        matches = [number for number, line in enumerate(lines, start=1)
                   if line == row["old"] and abs(number - recorded) <= window]
        if not matches:
            print(f"relocate: {row['id']} {row['file']}:{recorded} text not found, line gone")
            gone += 1
            continue
        nearest = min(matches, key=lambda number: (abs(number - recorded), number))
        if nearest != recorded:
            print(f"relocate: {row['id']} {row['file']}:{recorded} moved to line {nearest}")
            fields[COLUMNS.index("line")] = str(nearest)
            texts[index] = "\t".join(fields)
            moved += 1
    with open(table, "w") as handle:
        handle.write("\n".join(texts))
    print(f"relocate: {moved} rows moved, {gone} rows with their line gone")


def unit_test(root, unit):
    path = os.path.join(root, "dv", "unit", unit, "test.mk")
    if os.path.exists(path):
        with open(path) as handle:
            match = re.search(r"TEST_NAMES\s*\+=\s*(\w+)", handle.read())
        if match:
            return match.group(1)
    return "top-quick"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="dandiya-ofe")
    parser.add_argument("--units", default=",".join(UNITS))
    parser.add_argument("--root", default=".")
    parser.add_argument("--files", default="",
                        help="comma-separated files of the units that alone are drawn from")
    parser.add_argument("--relocate", action="store_true",
                        help="only update the line numbers of rows whose text moved")
    parser.add_argument("--window", type=int, default=200,
                        help="how far from its recorded line a row's text is looked for")
    args = parser.parse_args()

    # Follow moved lines
    if args.relocate:
        relocate(args.table, args.root, args.window)
        return

    # Collect mutable lines
    units = [u for u in args.units.split(",") if u]
    pool = []
    for unit in units:
        folder = os.path.join(args.root, "rtl", unit)
        if not os.path.isdir(folder):
            print(f"draw: no folder rtl/{unit}, skipped")
            continue
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv") or name.endswith("_pkg.sv"):
                continue
            path = os.path.join("rtl", unit, name)
            if args.files and path not in args.files.split(","):
                continue
            for number, kind, old, new, operator in candidates(os.path.join(args.root, path), unit):
                pool.append((unit, path, number, kind, old, new, operator))
    print(f"draw: {len(pool)} mutable lines in {', '.join(units)}")

    # Skip lines the table already holds
    rows = read_table(args.table)
    taken = {(r["file"], r["old"]) for r in rows}
    pool = [p for p in pool if (p[1], p[4]) not in taken]
    if not pool:
        sys.exit("draw: no new lines to draw")

    # Draw half control and half datapath
    drawn = shuffle(pool, args.seed)
    want_control = (args.count + 1) // 2
    control = [p for p in drawn if p[3] == "control"][:want_control]
    datapath = [p for p in drawn if p[3] == "datapath"][:args.count - len(control)]
    if len(control) < want_control or len(control) + len(datapath) < args.count:
        print(f"draw: only {len(control)} control and {len(datapath)} datapath lines available")
    picked = sorted(control + datapath, key=drawn.index)

    # Append rows
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    fresh = not os.path.exists(args.table) or os.path.getsize(args.table) == 0
    with open(args.table, "a") as handle:
        if fresh:
            handle.write("\n".join(HEADER) + "\n")
            handle.write("\t".join(COLUMNS) + "\n")
        for unit, path, number, kind, old, new, operator in picked:
            row = [str(next_id), unit, path, str(number), kind, old, new, unit_test(args.root, unit)]
            handle.write("\t".join(row) + "\n")
            print(f"draw: {next_id} {path}:{number} {kind} {operator}")
            next_id += 1
    print(f"draw: {len(picked)} rows appended to {args.table}")


if __name__ == "__main__":
    main()

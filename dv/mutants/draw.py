#!/usr/bin/env python3
"""Draw one-line RTL faults for a block's mutant table: python3 dv/mutants/draw.py [--block ul] [UNIT ...]

Lines are drawn with shuf from a fixed seed, half from control units and half from datapath units, and each
drawn line gets the first operator of a fixed list that applies to it. Rows already in the table are kept;
a later draw only adds rows: first for units that have none yet, then, while the table holds fewer than 30
rows, one at a time for the unit of the short class that has the fewest rows, from a draw of its own.
"""
import re
import subprocess
import sys
from pathlib import Path

from blocks import block_from_args

ROOT = Path(__file__).resolve().parents[2]
TOTAL = 30
BLOCK = None
TABLE = None
SEED = None
UNITS = []

# fixed operator list: (name, pattern, replacement), tried in this order
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("ge-to-gt", r"(?<![<>=])>=", ">"),
    ("lt-to-le", r"(?<![<>=])<(?![<=])", "<="),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("true-to-false", r"1'b1", "1'b0"),
    ("false-to-true", r"1'b0", "1'b1"),
    ("invert-if", r"\bif \((.*)\)", r"if (!(\1))"),
    ("drop-not", r"!(?!=)", ""),
    ("one-to-two", r"(?<![\w'])1(?![\w'])", "2"),
]

# declarations of signals of a named type, such as "half_t [1:0] take_half;"
DECLARATION = re.compile(r"^\s*\w+_[te]\b(\s*\[[^]]*\])*\s+\w+(\s*\[[^]]*\])*\s*[;,=]")
SKIP = re.compile(r"^\s*(//|import|localparam|parameter|typedef|module|endmodule|input|output|logic|end|begin|case|default|always|assign\s+unused|\)|\(|genvar|for|bind|\.|`)")


def unit_lines(prefixes):
    lines = []
    for path in sorted((ROOT / "rtl").glob("ykp_*.sv")):
        if not any(path.stem == p or path.stem.startswith(p + "_") for p in prefixes):
            continue
        if path.stem.endswith("_if") or path.stem.endswith("_pkg") or "_chk" in path.stem:
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if not text.strip() or SKIP.match(text) or DECLARATION.match(text):
                continue
            if any(re.search(op[1], outside_brackets(text.split("//")[0])) for op in OPERATORS):
                lines.append(f"{path.relative_to(ROOT)}:{number}")
    return lines


def shuf_seeded(items, count, tag):
    cmd = f"shuf -n {count} --random-source=<(yes '{SEED}-{tag}' | head -c 100000)"
    result = subprocess.run(
        ["bash", "-c", cmd], input="\n".join(items) + "\n", capture_output=True, text=True, check=True
    )
    return [l for l in result.stdout.splitlines() if l]


def test_for(path):
    stem = Path(path).stem
    for prefix, test in BLOCK["tests"]:
        if stem == prefix or stem.startswith(prefix + "_") or (prefix.endswith("_") and stem.startswith(prefix)):
            return test
    return BLOCK["default_test"]


def outside_brackets(code):
    """The code with every character inside [...] replaced by a space, so selects keep their widths."""
    depth, out = 0, []
    for char in code:
        if char == "[":
            depth += 1
        out.append(" " if depth else char)
        if char == "]":
            depth = max(0, depth - 1)
    return "".join(out)


def mutate(text):
    code, _, comment = text.partition("//")
    visible = outside_brackets(code)
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, visible)
        if match:
            start, end = match.span()
            new = code[:start] + match.expand(replacement) + code[end:]
            return name, new + (("//" + comment) if comment else "")
    return None, None


def new_row(rows, name, klass, location):
    path, number = location.rsplit(":", 1)
    text = (ROOT / path).read_text().splitlines()[int(number) - 1]
    op, new = mutate(text)
    next_id = max((int(r[0][1:]) for r in rows), default=0) + 1
    return [f"M{next_id:02d}", name, klass, path, number, op, text.strip(), new.strip(), test_for(path)]


def draw_new_units(rows, wanted):
    """Rows for units that have none, shared out as in the first draw."""
    have_units = {r[1] for r in rows}
    units = [u for u in UNITS if u[0] in wanted and u[0] not in have_units and unit_lines(u[1])]
    per_class = {"control": TOTAL // 2, "data": TOTAL - TOTAL // 2}
    for klass in ("control", "data"):
        members = [u for u in UNITS if u[2] == klass]
        drawable = [u for u in members if u in units]
        if not drawable:
            continue
        share = per_class[klass] // len(members)
        extra = per_class[klass] - share * len(members)
        for index, (name, prefixes, _) in enumerate(members):
            if (name, prefixes, klass) not in drawable:
                continue
            count = share + (1 if index < extra else 0)
            for location in shuf_seeded(unit_lines(prefixes), count, name):
                rows.append(new_row(rows, name, klass, location))


def refill(rows, wanted):
    """Rows that bring the table back to TOTAL, each from the short class and its unit with fewest rows."""
    per_class = {"control": TOTAL // 2, "data": TOTAL - TOTAL // 2}
    while len(rows) < TOTAL:
        counts = {k: sum(1 for r in rows if r[2] == k) for k in per_class}
        short = [k for k in per_class if counts[k] < per_class[k]] or list(per_class)
        klass = min(short, key=lambda k: counts[k] - per_class[k])
        members = [u for u in UNITS if u[2] == klass and u[0] in wanted and unit_lines(u[1])]
        if not members:
            return
        name, prefixes, _ = min(members, key=lambda u: sum(1 for r in rows if r[1] == u[0]))
        taken = {(r[3], r[6]) for r in rows}
        lines = unit_lines(prefixes)
        for location in shuf_seeded(lines, len(lines), f"{name}-refill"):
            path, number = location.rsplit(":", 1)
            text = (ROOT / path).read_text().splitlines()[int(number) - 1].strip()
            if (path, text) not in taken:
                rows.append(new_row(rows, name, klass, location))
                break
        else:
            return


def main():
    global BLOCK, TABLE, SEED, UNITS
    BLOCK, args = block_from_args(sys.argv[1:])
    TABLE, SEED, UNITS = ROOT / BLOCK["table"], BLOCK["seed"], BLOCK["units"]
    rows = []
    if TABLE.exists():
        rows = [l.split("\t") for l in TABLE.read_text().splitlines()[1:] if l.strip()]
    before = len(rows)
    wanted = set(args) or {u[0] for u in UNITS}
    draw_new_units(rows, wanted)
    refill(rows, wanted)
    if len(rows) == before:
        print(f"no row added, {len(rows)} rows")
        return 0
    header = "id\tunit\tclass\tfile\tline\toperator\told\tnew\ttest"
    TABLE.write_text(header + "\n" + "\n".join("\t".join(r) for r in rows) + "\n")
    print(f"{len(rows) - before} rows added, {len(rows)} rows in {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

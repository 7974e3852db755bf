#!/usr/bin/env python3
"""Draw one-line RTL faults with shuf and append them to mutants.rst."""
import argparse
import csv
import hashlib
import io
import os
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.rst"
COLUMNS = ["id", "file", "line", "old", "new", "test", "waiver"]

# Lines of state, handshakes, counters and conditions
CONTROL = re.compile(r"\b(if|else|case)\b|state|valid|ready|count|credit|"
                     r"_seq|ptr|full|empty|==|!=|\s[<>]\s|>=")
# A bare constant assigned as a reset or default value mostly gives an
# equivalent mutant, so such lines are not drawn
BARE_CONSTANT = re.compile(r"^\s*[\w\[\]+:*]+\s*<?=\s*(\{\(?[\w\s*+`-]*\)?\s*)?"
                           r"\{?\d+'[bdhBDH][0-9a-fA-F_]+\}*;")
SKIP = re.compile(r"^\s*(//|`|for\b|input|output|inout|module|endmodule|localparam|"
                  r"parameter|wire\s|reg\s|integer|genvar|\.|\)|$)")


def flip_constant(match):
    width, base, digits = match.group(1), match.group(2).lower(), match.group(3)
    value = int(digits.replace("_", ""), {"b": 2, "d": 10, "h": 16}[base]) ^ 1
    text = {"b": f"{value:b}", "d": f"{value:d}", "h": f"{value:x}"}[base]
    return f"{width}'{base}{text}"


def negate_condition(line):
    start = line.find("if (")
    if start < 0:
        return None
    depth = 0
    for pos in range(start + 3, len(line)):
        depth += {"(": 1, ")": -1}.get(line[pos], 0)
        if depth == 0:
            inner = line[start + 4:pos]
            return f"{line[:start]}if (!({inner})){line[pos + 1:]}"
    return None


# Fixed operator list: name, pattern and replacement (or a function)
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("land_to_lor", r"&&", "||"),
    ("lor_to_land", r"\|\|", "&&"),
    ("and_to_or", r"(?<=\s)&(?=\s)", "|"),
    ("or_to_and", r"(?<=\s)\|(?=\s)", "&"),
    ("inc_to_dec", r"\+ (\d+'[bdh])?1\b", r"- \g<1>1"),
    ("dec_to_inc", r"- (\d+'[bdh])?1\b", r"+ \g<1>1"),
    ("lt_to_le", r"(?<=\s)<(?=\s)", "<="),
    ("gt_to_ge", r"(?<=\s)>(?=\s)", ">="),
    ("ge_to_gt", r"(?<=\s)>=(?=\s)", ">"),
    ("const_bit", r"(\d+)'([bdhBDH])([0-9a-fA-F_]+)", flip_constant),
    ("negate_if", None, negate_condition),
]


def mutations(line):
    """Every (operator, new line) that changes the code of the line."""
    code, mark, comment = line.partition("//")
    found = []
    for name, pattern, replacement in OPERATORS:
        if pattern is None:
            new = replacement(code)
        else:
            new = re.sub(pattern, replacement, code, count=1)
        if new and new != code:
            found.append((name, new + mark + comment))
    return found


def random_source(seed):
    handle = tempfile.NamedTemporaryFile(delete=False)
    for block in range(4096):
        handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
    handle.close()
    return handle.name


def shuf(items, count, seed):
    if not items or count <= 0:
        return []
    source = random_source(seed)
    try:
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source}"],
            input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    finally:
        os.unlink(source)
    return result.stdout.splitlines()


def read_table(path):
    text = path.read_text() if path.exists() else ""
    body = text.split(":header-rows: 1", 1)[1] if ":header-rows: 1" in text else ""
    rows = [[field.strip() for field in r]
            for r in csv.reader(io.StringIO(body.strip("\n")), skipinitialspace=True)
            if len(r) == len(COLUMNS)]
    return text, rows[1:] if rows and rows[0][0] == "id" else rows


def test_for(module, root):
    """The unit test whose folder or name starts the module name, else the
    first one that names the module, as file::first pytest function."""
    unit = module.removeprefix("abd_")
    tests = sorted((root / "dv").glob("unit/*/test_*.py"))

    def key(test):
        names = (test.parent.name, test.stem.removeprefix("test_"))
        return max((len(n) for n in names if unit.startswith(n)), default=0)

    ranked = sorted(tests, key=key, reverse=True)
    if not ranked or key(ranked[0]) == 0:
        ranked = [t for t in tests if module in t.read_text()]
    for test in ranked:
        name = re.search(r"^def (test_\w+)", test.read_text(), re.M)
        if name:
            return f"{test.relative_to(root)}::{name.group(1)}"
    return "dv/top (to be assigned)"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="abha-d2d")
    parser.add_argument("--root", type=Path, default=ROOT)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--only", default="rtl/*/*.v", help="glob under root")
    parser.add_argument("--follow", action="store_true",
                        help="move each row to its old text where the text moved to one "
                             "line, report the rest unchanged, and draw nothing")
    args = parser.parse_args()

    text, rows = read_table(args.table)
    if args.follow:
        return follow(args.table, text, rows, args.root)
    taken = {(r[1], r[2]) for r in rows}
    control, other = [], []
    for path in sorted(args.root.glob(args.only)):
        rel = path.relative_to(args.root).as_posix()
        if rel.startswith(("rtl/common/", "rtl/checkers/")) or path.name == "abd_top.v":
            continue
        # Stubs of units not built yet have no logic to mutate
        if "not built yet" in path.read_text():
            continue
        for number, line in enumerate(path.read_text().splitlines(), 1):
            if (SKIP.match(line) or BARE_CONSTANT.match(line) or not mutations(line)
                    or (rel, str(number)) in taken):
                continue
            (control if CONTROL.search(line) else other).append(f"{rel}:{number}")

    # Half in control logic, topped up from the other pool when one is short
    picked = shuf(control, args.count // 2, args.seed + ":control")
    picked += shuf(other, args.count - len(picked), args.seed + ":other")
    rest = [p for p in control + other if p not in picked]
    picked += shuf(rest, args.count - len(picked), args.seed + ":rest")
    next_id = max((int(r[0][1:]) for r in rows), default=0) + 1
    new_rows = []
    for place in picked:
        rel, number = place.rsplit(":", 1)
        line = (args.root / rel).read_text().splitlines()[int(number) - 1]
        options = mutations(line)
        _, new = options[next_id % len(options)]
        module = Path(rel).stem
        new_rows.append([f"M{next_id:02d}", rel, number, line.strip(), new.strip(),
                         test_for(module, args.root), ""])
        next_id += 1

    if ".. csv-table::" not in text:
        text = (text or HEADER).rstrip("\n") + "\n" + TABLE_START
    out = io.StringIO()
    csv.writer(out, lineterminator="\n").writerows(new_rows)
    block = "".join("   " + row + "\n" for row in out.getvalue().splitlines())
    args.table.write_text(text.rstrip("\n") + "\n" + block)
    print(f"{len(new_rows)} rows added to {args.table}")


def follow(table, text, rows, root):
    """A row whose text stands on exactly one other line moves there. Rows
    whose text is gone or stands on several lines stay as they are, so the
    mutant run fails on them until the table is settled by hand."""
    kept, moved, unsettled = [], [], []
    for row in rows:
        path = root / row[1]
        lines = path.read_text().splitlines() if path.exists() else []
        number = int(row[2])
        if number <= len(lines) and lines[number - 1].strip() == row[3]:
            kept.append(row)
            continue
        places = [n for n, line in enumerate(lines, 1) if line.strip() == row[3]]
        if len(places) == 1:
            moved.append(row[0])
            kept.append(row[:2] + [str(places[0])] + row[3:])
        else:
            unsettled.append(f"{row[0]} ({'gone' if not places else 'on lines ' + ','.join(map(str, places))})")
            kept.append(row)
    out = io.StringIO()
    csv.writer(out, lineterminator="\n").writerows([COLUMNS] + kept)
    block = "".join("   " + line + "\n" for line in out.getvalue().splitlines())
    head = text.split(".. csv-table::", 1)[0].rstrip("\n")
    table.write_text(head + "\n\n.. csv-table::\n   :header-rows: 1\n\n" + block)
    print(f"moved: {' '.join(moved) or 'none'}")
    print(f"not settled: {' '.join(unsettled) or 'none'}")
    return 1 if unsettled else 0


HEADER = """RTL mutants
===========

Every row below is a deliberate test bug: a one-line fault that
``dv/mutants/run_mutants.py`` applies to a copy of the tree, never to the
product, and runs against the test named in its row. A row leaves the table
only if it no longer builds or its line is gone, and later draws only add
rows. A row with a waiver has a reason why no test can catch it.

Joined units:
"""

TABLE_START = """
.. csv-table::
   :header-rows: 1

   id, file, line, old, new, test, waiver
"""

if __name__ == "__main__":
    sys.exit(main())

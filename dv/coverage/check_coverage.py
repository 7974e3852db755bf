#!/usr/bin/env python3
"""Merge the coverage data of make test, report it per RTL file and check the limits and cover points."""
import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COVERAGE = ROOT / "build" / "coverage"
HERE = Path(__file__).resolve().parent
LIMIT = 90.0

RECORD = re.compile(r"^C '((?:\x01[^\x02]*\x02[^\x01']*)+)' (\d+)$")
FIELD = re.compile(r"\x01([^\x02]*)\x02([^\x01]*)")


class CoverageError(Exception):
    pass


def read_data(path):
    """Points of one Verilator coverage file, each a dictionary of its fields and a count."""
    text = path.read_text(errors="strict")
    lines = text.splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CoverageError(f"{path}: not a Verilator coverage file")
    points = []
    for number, line in enumerate(lines[1:], 2):
        match = RECORD.match(line)
        if not match:
            raise CoverageError(f"{path}:{number}: unparsed line {line[:60]!r}")
        fields = dict(FIELD.findall(match.group(1)))
        if "f" not in fields or "l" not in fields:
            raise CoverageError(f"{path}:{number}: point without file or line")
        points.append((fields, int(match.group(2))))
    return points


def shipped_files():
    files = []
    for line in (ROOT / "rtl" / "abd.f").read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith("+"):
            files.append(line)
    return files


def read_exclusions():
    """Exclusion entries (a file, a folder ending in /, or file:line) with their reasons."""
    entries = []
    for number, line in enumerate((HERE / "exclusions.txt").read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        if len(parts) < 2:
            raise CoverageError(f"exclusions.txt:{number}: {parts[0]} has no reason")
        entries.append((parts[0], parts[1]))
    return entries


def relative(path):
    """Source path relative to the tree, for data written from any checkout."""
    path = path.replace("\\", "/")
    index = path.rfind("/rtl/")
    if index >= 0:
        return path[index + 1:]
    return path[2:] if path.startswith("./") else path


def excluded(entries, name, line=None):
    for pattern, _ in entries:
        if pattern.endswith("/") and name.startswith(pattern):
            return True
        if pattern == name:
            return True
        if line is not None and pattern == f"{name}:{line}":
            return True
    return False


def point_lines(fields):
    """Source lines a point stands for: the S ranges when present, else its own line."""
    span = fields.get("S")
    if not span:
        return [int(fields["l"])]
    lines = []
    for part in span.split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.extend(range(int(low), int(high) + 1))
        elif part:
            lines.append(int(part))
    return lines


def merge(files):
    merged = COVERAGE / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, files)], check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", str(COVERAGE / "merged.info"), str(merged)],
                   check=True, stdout=subprocess.DEVNULL)
    return read_data(merged)


def cover_points(problems):
    names = []
    for line in (HERE / "cover_points.txt").read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            names.append(line.split()[0])
    logged = set()
    for path in sorted((COVERAGE / "points").glob("*.txt")):
        logged.update(name.strip() for name in path.read_text().splitlines() if name.strip())
    return names, logged


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--limit", type=float, default=LIMIT)
    args = parser.parse_args()
    problems = []

    # Every announced run must have left a readable data file
    runs = sorted(p.name for p in (COVERAGE / "runs").glob("*")) if (COVERAGE / "runs").is_dir() else []
    if not runs:
        raise CoverageError("no coverage runs recorded, run make test first")
    files = []
    for name in runs:
        path = COVERAGE / "data" / f"{name}.dat"
        if not path.is_file():
            problems.append(f"missing data file of run {name}")
            continue
        read_data(path)
        files.append(path)
    if not files:
        raise CoverageError("no coverage data files")

    points = merge(files)
    entries = read_exclusions()
    shipped = shipped_files()
    used = set()

    lines = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    user = [0, 0]
    user_missed = []
    for fields, count in points:
        name = relative(fields["f"])
        kind = fields.get("t", "")
        if kind == "user":
            user[0] += 1
            user[1] += count > 0
            if not count:
                user_missed.append(f"{fields.get('h', '?')} ({name}:{fields['l']})")
            continue
        if kind not in ("line", "branch") or name not in shipped:
            continue
        if excluded(entries, name):
            used.add(name)
            continue
        for line in point_lines(fields):
            if excluded(entries, name, line):
                continue
            lines[name][line] = lines[name].get(line, 0) + count
        if kind == "branch" and not excluded(entries, name, int(fields["l"])):
            branches[name][0] += 1
            branches[name][1] += count > 0

    # Report per file
    rows = []
    total_lines = [0, 0]
    total_branches = [0, 0]
    for name in shipped:
        if excluded(entries, name):
            continue
        if name not in lines:
            problems.append(f"{name}: no coverage data from any test")
            continue
        hit = sum(1 for count in lines[name].values() if count)
        total_lines[0] += len(lines[name])
        total_lines[1] += hit
        found, taken = branches[name]
        total_branches[0] += found
        total_branches[1] += taken
        rows.append((name, hit, len(lines[name]), taken, found))

    def percent(hit, found):
        return 100.0 * hit / found if found else 100.0

    out = [f"{'File':44s} {'Lines':>15s} {'Branches':>15s}"]
    for name, hit, found, taken, arms in sorted(rows, key=lambda r: percent(r[1], r[2])):
        out.append(f"{name:44s} {hit:5d}/{found:<5d}{percent(hit, found):5.1f}% "
                   f"{taken:5d}/{arms:<5d}{percent(taken, arms):5.1f}%")
    line_total = percent(total_lines[1], total_lines[0])
    branch_total = percent(total_branches[1], total_branches[0])
    out.append(f"{'Total':44s} {total_lines[1]:5d}/{total_lines[0]:<5d}{line_total:5.1f}% "
               f"{total_branches[1]:5d}/{total_branches[0]:<5d}{branch_total:5.1f}%")
    units = defaultdict(lambda: [0, 0, 0, 0])
    for name, hit, found, taken, arms in rows:
        unit = units[name.split("/")[1] if name.count("/") > 1 else "top"]
        for index, value in enumerate((hit, found, taken, arms)):
            unit[index] += value
    out.append("")
    out.append(f"{'Unit folder':44s} {'Lines':>15s} {'Branches':>15s}")
    for unit, (hit, found, taken, arms) in sorted(units.items()):
        out.append(f"{'rtl/' + unit:44s} {hit:5d}/{found:<5d}{percent(hit, found):5.1f}% "
                   f"{taken:5d}/{arms:<5d}{percent(taken, arms):5.1f}%")
    out.append("")
    out.append(f"SVA cover properties hit: {user[1]} of {user[0]}")
    out.extend(f"  never hit: {name}" for name in user_missed)
    out.append(f"Data files merged: {len(files)}")

    if line_total < args.limit:
        problems.append(f"line coverage {line_total:.1f}% is below {args.limit:.0f}%")
    if branch_total < args.limit:
        problems.append(f"branch coverage {branch_total:.1f}% is below {args.limit:.0f}%")

    names, logged = cover_points(problems)
    missed = [name for name in names if name not in logged]
    out.append(f"Test plan cover points hit: {len(names) - len(missed)} of {len(names)}")
    for name in missed:
        problems.append(f"cover point never hit: {name}")
    extra = sorted(logged - set(names))
    if extra:
        out.append(f"Logged but not in the plan: {', '.join(extra)}")

    for pattern, reason in entries:
        if not pattern.endswith("/") and ":" not in pattern and pattern not in shipped:
            problems.append(f"exclusion {pattern} names no shipped file")

    out.extend(f"FAIL: {problem}" for problem in problems)
    report = "\n".join(out)
    (COVERAGE / "report.txt").write_text(report + "\n")
    print(report)
    return 1 if problems else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, UnicodeDecodeError, subprocess.CalledProcessError) as error:
        print(f"FAIL: {error}")
        sys.exit(1)

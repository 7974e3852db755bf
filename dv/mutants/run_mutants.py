#!/usr/bin/env python3
"""Apply each mutant of mutants.rst to a copy of the tree and run its test."""
import argparse
import os
import shutil
import signal
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path
from xml.etree import ElementTree

from draw_mutants import COLUMNS, ROOT, TABLE, read_table

IGNORE = shutil.ignore_patterns("build", "sim_build", "__pycache__", ".git", "*.pyc")
MAX_WAIVERS = 2


def joined_units(text):
    for line in text.splitlines():
        if line.startswith("Joined units:"):
            return set(line.split(":", 1)[1].replace(",", " ").split())
    return set()


def unit_of(path):
    """A row joins by its module (replay for abd_replay.v) or its rtl folder."""
    rel = Path(path)
    return {rel.stem.removeprefix("abd_"), rel.parent.name}


def locate(lines, entry):
    """The row's line, or the one other line that holds its old text."""
    number = int(entry["line"])
    if number <= len(lines) and lines[number - 1].strip() == entry["old"]:
        return number, None
    places = [n for n, line in enumerate(lines, 1) if line.strip() == entry["old"]]
    if len(places) == 1:
        return places[0], None
    if not places:
        return None, "line gone"
    return None, f"old text on lines {', '.join(map(str, places))}"


def run_one(row, args):
    entry = dict(zip(COLUMNS, row))
    copy = args.work / entry["id"]
    shutil.rmtree(copy, ignore_errors=True)
    for part in ("rtl", "dv"):
        shutil.copytree(args.root / part, copy / part, ignore=IGNORE)

    target = copy / entry["file"]
    if not target.exists():
        return entry, None, "file gone"
    lines = target.read_text().splitlines(keepends=True)
    number, reason = locate(lines, entry)
    if reason:
        return entry, number, reason
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + entry["new"] + "\n"
    target.write_text("".join(lines))

    # The watchdog of a test fails it, which is a kill. Our own wall-clock
    # limit is not, because a slow host would then count as a kill.
    # The first failing cocotb test already kills the mutant, so the rest of
    # its module is not run. The copy is built as make test builds the tree,
    # coverage counters included, so that ccache can reuse the objects of
    # every module the mutant leaves alone.
    env = dict(os.environ, COCOTB_MAX_FAILURES="1", ABD_COVERAGE="1",
               CCACHE_DIR=os.environ.get("CCACHE_DIR", str(args.root / "build" / "ccache")))
    test = subprocess.Popen(
        [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider",
         entry["test"].removeprefix("dv/")],
        cwd=copy / "dv", stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
        env=env, start_new_session=True)
    try:
        output, _ = test.communicate(timeout=args.timeout)
    except subprocess.TimeoutExpired:
        os.killpg(test.pid, signal.SIGKILL)
        test.communicate()
        return entry, number, f"timeout after {args.timeout} s"
    (copy / "test.log").write_text(output)
    if test.returncode == 0:
        return entry, number, "survived"

    # Only a failure that the simulation reported is a kill. Without one the
    # build failed or the simulator never got to report.
    for results in (copy / "build").glob("*/results_*.xml"):
        if ElementTree.parse(results).find(".//failure") is not None:
            return entry, number, "killed"
    return entry, number, "no build"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=Path, default=ROOT)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--work", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--timeout", type=int, default=900, help="seconds per mutant")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--id", nargs="*", help="run these rows, joined or not")
    args = parser.parse_args()

    if not args.table.exists():
        print(f"no mutant table at {args.table}")
        return 1
    text, rows = read_table(args.table)
    waived = [r for r in rows if r[6]]
    if len(waived) > MAX_WAIVERS:
        print(f"{len(waived)} waivers, at most {MAX_WAIVERS} allowed")
        return 1
    joined = joined_units(text)
    chosen = [r for r in rows
              if (r[0] in args.id if args.id else unit_of(r[1]) & joined)]
    print(f"{len(chosen)} of {len(rows)} mutants to run, joined: {' '.join(sorted(joined))}")

    args.work.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(lambda r: run_one(r, args), chosen))

    failed = moved = 0
    for entry, number, outcome in results:
        waiver = entry["waiver"]
        bad = outcome != "killed" and not (outcome == "survived" and waiver)
        failed += bad
        if waiver and outcome == "survived":
            outcome += f", waived ({waiver})"
        if number and number != int(entry["line"]):
            moved += 1
            outcome += f", moved to line {number}"
        print(f"{entry['id']:5} {'FAIL' if bad else 'ok':4} {entry['file']}:{entry['line']}: {outcome}")
    print(f"{len(results)} run, {failed} failed, {moved} moved")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Apply each listed mutant to a copy of the repository and run its test."""

import argparse
import csv
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("table.csv")
WAIVERS = Path(__file__).with_name("waivers.csv")
COPY_ITEMS = ["rtl", "dv", "sw", "Makefile", "syn"]


def apply(row, work):
    """Copy the tree and replace the mutant's line; return False if the line is gone."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in COPY_ITEMS:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, work / item, ignore=shutil.ignore_patterns("build", "__pycache__"))
        elif source.exists():
            shutil.copy2(source, work / item)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return False
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", action="append", help="run only these units")
    parser.add_argument("--id", action="append", help="run only these mutants")
    parser.add_argument("--build", default="build")
    args = parser.parse_args()

    rows = list(csv.DictReader(TABLE.open()))
    waived = {r["id"]: r["reason"] for r in csv.DictReader(WAIVERS.open())} if WAIVERS.exists() else {}
    if args.unit:
        rows = [r for r in rows if r["unit"] in args.unit]
    if args.id:
        rows = [r for r in rows if r["id"] in args.id]
    if not rows:
        print("mutants: nothing selected", file=sys.stderr)
        return 1

    results = []
    for row in rows:
        work = ROOT / args.build / "mutants" / f"m{row['id']}"
        print(f"mutants: {row['id']} {row['file']}:{row['line']} ({row['test']})", flush=True)
        if not apply(row, work):
            results.append((row, "line gone"))
            continue

        # Build and run the catching test on the copy
        build = subprocess.run(["make", "-C", str(work), f"{row['test']}_build"], capture_output=True, text=True)
        if build.returncode != 0:
            results.append((row, "no build"))
            continue
        run = subprocess.run(["make", "-C", str(work), row["test"]], capture_output=True, text=True)
        if run.returncode != 0:
            results.append((row, "killed"))
        elif row["id"] in waived:
            results.append((row, "waived"))
        else:
            results.append((row, "survived"))
        shutil.rmtree(work, ignore_errors=True)

    # Report every mutant
    print(f"{'id':>4} {'unit':8} {'result':9} line")
    for row, result in results:
        print(f"{row['id']:>4} {row['unit']:8} {result:9} {row['file']}:{row['line']}")
    bad = [r for r, result in results if result in ("survived", "no build", "line gone")]
    print(f"mutants: {sum(1 for _, x in results if x == 'killed')} killed, "
          f"{sum(1 for _, x in results if x == 'waived')} waived, {len(bad)} not killed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL over the CI suite."""

import argparse
import collections
import fnmatch
import os
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.join(ROOT, "dv", "coverage")
TARGET = 90.0


def read_exclusions(path):
    """Rows of file pattern, line range, kind and reason; every row must give a reason."""
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 3)
            if len(fields) < 4 or fields[2] not in ("line", "branch", "all"):
                sys.exit(f"run_coverage: {path}:{number}: expected 'FILE LINES KIND REASON', got '{line}'")
            first, _, last = fields[1].partition("-")
            rows.append({"file": fields[0], "first": int(first), "last": int(last or first), "kind": fields[2],
                         "reason": fields[3], "used": 0})
    return rows


def excluded(rows, path, line, kind):
    for row in rows:
        if row["kind"] in (kind, "all") and row["first"] <= line <= row["last"] and fnmatch.fnmatch(path, row["file"]):
            row["used"] += 1
            return True
    return False


def parse_info(path):
    """Per file: line hit counts and branch hit counts from verilator_coverage --write-info."""
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    source = None
    with open(path) as handle:
        for text in handle:
            text = text.strip()
            if text.startswith("SF:"):
                source = os.path.relpath(os.path.abspath(os.path.join(ROOT, text[3:])), ROOT)
            elif text.startswith("DA:"):
                line, count = text[3:].split(",")[:2]
                lines[source][int(line)] = max(lines[source].get(int(line), 0), int(count))
            elif text.startswith("BRDA:"):
                # One line can hold several branch points of the same name, so number them in order
                line, block, branch, count = text[5:].split(",")
                hits = 0 if count == "-" else int(count)
                number = 0
                while (int(line), block, branch, number) in branches[source]:
                    number += 1
                branches[source][(int(line), block, branch, number)] = hits
    return lines, branches


def parse_points(path):
    """Cover points of the merged data file, as (type, file, line, name, hierarchy) -> count."""
    points = {}
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            body, _, count = text.rstrip("\n").rpartition("' ")
            fields = {}
            for item in body[3:].split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            key = (fields.get("page", "").split("/")[0], fields.get("f", ""), int(fields.get("l", "0") or 0),
                   fields.get("o", ""), fields.get("h", ""))
            points[key] = points.get(key, 0) + int(count)
    return points


def run(command, log=None):
    print("run_coverage: " + " ".join(command), flush=True)
    result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT if log else None)
    return result.returncode


def main():
    parser = argparse.ArgumentParser(description="Coverage of the RTL over the CI suite")
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--suite", default="suite.txt")
    parser.add_argument("--exclusions", default=os.path.join(HERE, "exclusions.txt"))
    parser.add_argument("--cover-points", default=os.path.join(HERE, "cover_points.txt"))
    parser.add_argument("--skip-run", action="store_true", help="report on the data of the last run")
    args = parser.parse_args()
    build = os.path.abspath(os.path.join(ROOT, args.build))
    out = os.path.join(build, "coverage")
    data = os.path.join(out, "data")
    begin = time.time()

    # Run the suite's top-level tests on the coverage build, each writing its own data file
    if not args.skip_run:
        if os.path.isdir(data):
            for name in os.listdir(data):
                os.remove(os.path.join(data, name))
        status = run([sys.executable, os.path.join(ROOT, "dv", "run_tests.py"), "--build", args.build,
                      "--suite", args.suite, "--jobs", str(args.jobs), "--top-only", "--sim-target", "sim_coverage",
                      "--sim", os.path.join(out, "olt_sim"), "--coverage-dir", data,
                      "--log-dir", os.path.join(out, "logs")])
        if status != 0:
            print("run_coverage: the suite failed on the coverage build; figures below still count every run")
    files = sorted(os.path.join(data, name) for name in os.listdir(data)) if os.path.isdir(data) else []
    if not files:
        sys.exit("run_coverage: FAIL, no coverage data was written")
    print(f"run_coverage: merging {len(files)} data files", flush=True)

    # Merge, annotate and convert with verilator_coverage
    merged = os.path.join(out, "merged.dat")
    info = os.path.join(out, "merged.info")
    annotated = os.path.join(out, "annotated")
    if run(["verilator_coverage", "--write", merged] + files) != 0:
        sys.exit("run_coverage: FAIL, verilator_coverage could not merge the data")
    if run(["verilator_coverage", "--write-info", info, merged]) != 0:
        sys.exit("run_coverage: FAIL, verilator_coverage could not write the info file")
    if run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", merged],
           open(os.path.join(out, "annotate.log"), "w")) != 0:
        sys.exit("run_coverage: FAIL, verilator_coverage could not annotate the sources")

    # Line and branch figures of the RTL, after the listed exclusions
    rows = read_exclusions(args.exclusions)
    lines, branches = parse_info(info)
    totals = {"line": [0, 0, 0], "branch": [0, 0, 0]}
    per_file = []
    missed_lines = []
    for source in sorted(set(lines) | set(branches)):
        if not source.startswith("rtl/"):
            continue
        counts = {"line": [0, 0], "branch": [0, 0]}
        for line, hits in sorted(lines.get(source, {}).items()):
            if excluded(rows, source, line, "line"):
                totals["line"][2] += 1
                continue
            counts["line"][0] += 1
            counts["line"][1] += hits > 0
            if not hits:
                missed_lines.append(f"{source}:{line}")
        for (line, _, _, _), hits in sorted(branches.get(source, {}).items()):
            if excluded(rows, source, line, "branch"):
                totals["branch"][2] += 1
                continue
            counts["branch"][0] += 1
            counts["branch"][1] += hits > 0
        for kind in counts:
            totals[kind][0] += counts[kind][0]
            totals[kind][1] += counts[kind][1]
        per_file.append((source, counts))

    print("\nCoverage by file")
    print(f"  {'file':<44} {'lines':>14} {'branches':>14}")
    for source, counts in per_file:
        cells = []
        for kind in ("line", "branch"):
            total, hit = counts[kind]
            cells.append(f"{hit}/{total} {100.0 * hit / total:5.1f}%" if total else "-")
        print(f"  {source:<44} {cells[0]:>14} {cells[1]:>14}")

    failed = False
    print("\nCoverage summary")
    figures = {}
    for kind in ("line", "branch"):
        total, hit, dropped = totals[kind]
        if total == 0:
            print(f"  {kind}: FAIL, no points found in the RTL")
            failed = True
            continue
        figures[kind] = 100.0 * hit / total
        print(f"  {'lines' if kind == 'line' else 'branches'}: {hit} of {total} hit, {figures[kind]:.1f}% ({dropped} excluded), target {TARGET:.0f}%")
        if figures[kind] < TARGET:
            failed = True
    unused = [row for row in rows if row["used"] == 0]
    for row in unused:
        print(f"  exclusion matches nothing: {row['file']} {row['first']}-{row['last']} {row['kind']}")

    # Cover properties of the design, each reported hit or missed
    points = parse_points(merged)
    cover = collections.defaultdict(int)
    for (kind, source, line, name, hierarchy), count in points.items():
        source = os.path.relpath(os.path.abspath(os.path.join(ROOT, source)), ROOT)
        if kind == "v_user" and (source.startswith("rtl/") or source.startswith("dv/coverage/")):
            cover[(source, line, name or hierarchy)] += count
    print("\nCover points")
    if not cover:
        print("  FAIL, no cover property found in the data")
        failed = True
    hit = 0
    for (source, line, label), count in sorted(cover.items()):
        hit += count > 0
        print(f"  {'hit   ' if count else 'MISSED'} {count:>10}  {source}:{line} {label}")
    if cover:
        print(f"  {hit} of {len(cover)} cover points hit")
    with open(os.path.join(out, "missed_lines.txt"), "w") as handle:
        handle.write("\n".join(missed_lines) + "\n")
    print(f"\nrun_coverage: annotated sources in {annotated}, missed lines in {out}/missed_lines.txt")
    print(f"run_coverage: {'FAILED' if failed else 'passed'} in {time.time() - begin:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

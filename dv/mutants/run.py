#!/usr/bin/env python3
"""Apply each listed mutant to a copy of the repository and run its test."""

import argparse
import concurrent.futures
import json
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

from table import read_equivalent, read_known, read_table, read_waivers

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import results_path, source_digest  # noqa: E402

SLANG = "slang"
COPY_ITEMS = ["rtl", "dv", "sw", "syn", "Makefile"]

# What each test prints when one of its checks, an assertion or its cycle watchdog fails
ASSERTION = r"%Error: .*Assertion failed"
CHECKS = {
    "test-dma": re.compile(rf"^ERROR cycle |^FAIL watchdog|{ASSERTION}", re.MULTILINE),
    "dfe_test": re.compile(
        rf": FAIL at result |: FAIL, \d+ results|{ASSERTION}|^tb_dfe: (watchdog expired|sample_valid at|"
        r"no sample_valid|register access not answered|write not answered|\d+ timing failures)", re.MULTILINE),
    "platform_test": re.compile(rf"^\[\d+\] ERROR |^FAIL: |{ASSERTION}", re.MULTILINE),
    "loop_test": re.compile(
        rf"^  FAIL: |^loop_cordic: FAIL|^cordic: watchdog|: mismatch on channel |: watchdog after |{ASSERTION}",
        re.MULTILINE),
    "track_test": re.compile(rf"^ERROR \[\d+\] |{ASSERTION}", re.MULTILINE),
    "acq_test": re.compile(
        rf"^\[\w+\] FAIL (?!bench exit)|^FAIL: (write|watchdog)|^error: register access timed out|{ASSERTION}",
        re.MULTILINE),
}


def track_cases():
    """Return the cases of track_test as (test, seed) pairs, from TRACK_CASES in dv/dv.mk."""
    text = (ROOT / "dv" / "dv.mk").read_text()
    match = re.search(r"^TRACK_CASES\s*\??=((?:.*\\\n)*.*)$", text, re.MULTILINE)
    if not match:
        sys.exit("mutants: no TRACK_CASES in dv/dv.mk")
    return [(item.split(":")[0], int(item.split(":")[1])) for item in match.group(1).replace("\\", " ").split()]


def test_cases(test):
    """Return the suite runs that make up a mutant's test: the top-level cases of track_test, or the make target."""
    if test == "track_test":
        return [("top", name, seed) for name, seed in track_cases()]
    return [("make", test, 1)]


def read_results(build):
    """Return the test stage's record if it was made on the present sources, else None."""
    path = Path(results_path(str(build)))
    if not path.exists():
        return None
    record = json.loads(path.read_text())
    if record.get("digest") != source_digest(str(ROOT)):
        print("mutants: the sources changed since make test, so its results are not used", flush=True)
        return None
    return record


def passed_in_stage(record, test):
    """True when every run of the test passed in the test stage."""
    if record is None:
        return False
    for kind, name, seed in test_cases(test):
        if not any(run["kind"] == kind and run["name"] == name and seed in run["seeds"] and run["status"] == "pass"
                   for run in record["runs"]):
            return False
    return True


def read_reach(path):
    """Lines of the RTL that a coverage run reached (True) or certainly never executed (False)."""
    reached = set()
    idle = set()
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            body, _, count = text.rstrip("\n").rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in body[3:].split("\x01") if "\x02" in item)
            kind = fields.get("page", "").split("/")[0]
            if kind not in ("v_line", "v_branch"):
                continue
            source = os.path.relpath(os.path.abspath(os.path.join(ROOT, fields.get("f", ""))), ROOT)
            lines = set()
            for span in (fields.get("S") or fields.get("l", "")).split(","):
                first, _, last = span.partition("-")
                if first.isdigit():
                    lines.update(range(int(first), int(last or first) + 1))

            # A branch point's own line holds the condition or case label, which is evaluated even when
            # the branch is not taken, so an untaken branch says nothing about that line
            head = int(fields["l"]) if fields.get("l", "").isdigit() else None
            if int(count) > 0:
                reached.update((source, line) for line in lines | ({head} if head else set()))
            else:
                idle.update((source, line) for line in lines if not (kind == "v_branch" and line == head))
    reach = {key: False for key in idle}
    reach.update({key: True for key in reached})
    return reach


def reaching_cases(row, record):
    """Cases of the row's test whose coverage run reached its line, fastest first; every case when unknown."""
    cases = test_cases(row["test"])
    if row["test"] != "track_test" or record is None or not record.get("coverage_dir"):
        return cases, "every case"
    seconds = {(run["name"], seed): run["seconds"] for run in record["runs"] for seed in run["seeds"]}
    key = (row["file"], int(row["line"]))
    reached = []
    for kind, name, seed in cases:
        path = Path(record["coverage_dir"]) / f"{name}_{seed}.dat"
        if not path.exists():
            return cases, f"no coverage data for {name} seed {seed}"
        if path not in REACH:
            REACH[path] = read_reach(path)

        # Keep a case unless its data shows that it never executed the line
        if REACH[path].get(key, True):
            reached.append((kind, name, seed))
    if not reached:
        return cases, "no case reached the line"
    reached.sort(key=lambda case: seconds.get((case[1], case[2]), 0))
    return reached, f"{len(reached)} of {len(cases)} cases reach the line"


REACH = {}


def read_builds(tree):
    """Return the shipped builds of rtl/builds.mk as (top, file list, parameters) triples."""
    text = (tree / "rtl" / "builds.mk").read_text()
    match = re.search(r"^BUILDS\s*\??=((?:.*\\\n)*.*)$", text, re.MULTILINE)
    if not match:
        return []
    builds = []
    for item in match.group(1).replace("\\", " ").split():
        top, filelist, params = (item.split(":", 2) + [""])[:3]
        builds.append((top, filelist, params))
    return builds


def list_files(tree, filelist):
    """Return the sources of a file list, following nested -f lists."""
    files = []
    for line in (tree / filelist).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("+"):
            continue
        if line.startswith("-f "):
            files += list_files(tree, line[3:].strip())
        else:
            files.append(line)
    return files


def lint_build(tree, source):
    """Return the smallest shipped build whose file list holds the source, or None."""
    holders = []
    for top, filelist, params in read_builds(tree):
        files = list_files(tree, filelist)
        if source in files:
            holders.append((len(files), top, filelist, params))
    return min(holders)[1:] if holders else None


def copy_tree(work):
    """Copy the sources into a fresh folder, leaving build outputs behind."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in COPY_ITEMS:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, work / item, ignore=shutil.ignore_patterns("build", "obj*", "__pycache__"))
        elif source.exists():
            shutil.copy2(source, work / item)


def apply(row, work):
    """Replace the mutant's line in the copy; return False if the line is gone."""
    target = work / row["file"]
    if not target.exists():
        return False
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return False
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def make(work, target, timeout, log, variables=()):
    """Run one make target in the copy; return (exit code or None on time-out, output)."""
    try:
        result = subprocess.run(["make", "-C", str(work), target, "BUILD=build", *variables], capture_output=True,
                                text=True, timeout=timeout)
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") + (expired.stderr or b"").decode(errors="replace")
        code = None
    log.write_text(output)
    return code, output


def slang(work, builds, timeout, log):
    """Elaborate builds of the copy with slang as make lint does; return (accepted, seconds)."""
    started = time.monotonic()
    output = ""
    accepted = True
    for top, filelist, params in builds:
        overrides = [option for param in params.split(",") if param for option in ("-G", param)]
        try:
            result = subprocess.run([SLANG, "-q", "-f", filelist, "--top", top] + overrides, cwd=work,
                                    capture_output=True, text=True, timeout=timeout)
            output += f"slang {top} {filelist}: exit {result.returncode}\n" + result.stdout + result.stderr
            accepted = accepted and result.returncode == 0
        except subprocess.TimeoutExpired:
            output += f"slang {top} {filelist}: time-out\n"
            accepted = False
    log.write_text(output)
    return accepted, time.monotonic() - started


def judge(work, test, builds, timeout, log_dir, name, cases=None):
    """Elaborate, build and run a test in the copy and classify the outcome."""
    accepted, seconds = slang(work, builds, timeout, log_dir / f"{name}.slang.log")
    print(f"mutants: {name} slang {'accepts' if accepted else 'rejects'} the copy in {seconds:.2f} s", flush=True)
    if not accepted:
        return "no build"
    code, _ = make(work, f"{test}_build", timeout, log_dir / f"{name}.build.log")
    if code is None:
        return "build time-out"
    if code != 0:
        return "no build"

    # Run the top-level cases in the given order and end each at its first failed check, and end the
    # acquisition test at its first failing case
    variables = []
    if test == "track_test" and cases is not None:
        variables = ["TRACK_CASES=" + " ".join(f"{case}:{seed}" for _, case, seed in cases),
                     "SIM_ARGS=--stop-on-error"]
    if test == "acq_test" and cases is not None:
        variables = ["ACQ_ARGS=--stop-on-error"]
    code, output = make(work, test, timeout, log_dir / f"{name}.run.log", variables)
    if code is None:
        return "time-out"
    if code == 0:
        return "survived"
    if CHECKS[test].search(output):
        return "killed"
    return "crashed"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", action="append", help="run only these units")
    parser.add_argument("--id", action="append", help="run only these mutants")
    parser.add_argument("--build", default="build", help="build folder of the repository")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit per make call in seconds")
    parser.add_argument("--jobs", type=int, default=1, help="mutants run side by side")
    parser.add_argument("--slang", default=os.environ.get("SLANG", "slang"), help="slang executable")
    args = parser.parse_args()

    global SLANG
    SLANG = args.slang

    rows = read_table()
    waived = read_waivers()
    known = read_known()
    equivalent = read_equivalent()
    if args.unit:
        rows = [r for r in rows if r["unit"] in args.unit]
    if args.id:
        rows = [r for r in rows if r["id"] in args.id]
    if not rows:
        print("mutants: nothing selected", file=sys.stderr)
        return 1

    unknown = sorted({r["test"] for r in rows} - set(CHECKS))
    if unknown:
        print(f"mutants: no check pattern for {' '.join(unknown)}, so a kill cannot be told from a crash",
              file=sys.stderr)
        return 1

    # Find the build that make lint reads each mutated file in, so slang can reject what lint would
    builds = {}
    for row in rows:
        build = lint_build(ROOT, row["file"])
        if build is None:
            print(f"mutants: no shipped build in rtl/builds.mk holds {row['file']} (row {row['id']}), "
                  "so slang cannot check it", file=sys.stderr)
            return 1
        builds[row["id"]] = build

    base = (ROOT / args.build / "mutants").resolve()
    log_dir = base / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)

    # Check that every test passes unmutated, or no kill would mean anything. A test that passed in make test
    # on the same sources is not run again.
    record = read_results(ROOT / args.build)
    for test in sorted({r["test"] for r in rows}):
        if passed_in_stage(record, test):
            print(f"mutants: {test} passed in make test on these sources, so it has no clean run", flush=True)
            continue
        work = base / "clean"
        print(f"mutants: clean run of {test}", flush=True)
        copy_tree(work)
        test_builds = sorted({builds[r["id"]] for r in rows if r["test"] == test})
        outcome = judge(work, test, test_builds, args.timeout, log_dir, f"clean.{test}")
        if outcome != "survived":
            print(f"mutants: {test} does not pass unmutated ({outcome}), see {log_dir}", file=sys.stderr)
            return 1
        shutil.rmtree(work, ignore_errors=True)

    def run_one(row):
        work = base / f"m{row['id']}"
        started = time.monotonic()
        print(f"mutants: {row['id']} {row['file']}:{row['line']} {row['operator']} ({row['test']})", flush=True)
        copy_tree(work)
        if not apply(row, work):
            outcome = "line gone"
        else:
            cases, reason = reaching_cases(row, record)
            if row["test"] == "track_test":
                print(f"mutants: {row['id']} runs {' '.join(f'{c}:{s}' for _, c, s in cases)} ({reason})", flush=True)
            outcome = judge(work, row["test"], [builds[row["id"]]], args.timeout, log_dir, f"m{row['id']}", cases)
        if outcome == "survived" and row["id"] in equivalent:
            outcome = "equivalent"
        elif outcome == "survived" and row["id"] in waived:
            outcome = "waived"
        elif row["id"] in known:
            outcome = "known issue" if outcome in ("survived", "crashed") else f"{outcome} (listed)"
        print(f"mutants: {row['id']} {outcome} in {time.monotonic() - started:.0f} s", flush=True)
        shutil.rmtree(work, ignore_errors=True)
        return row, outcome

    # Run the mutants, each in its own copy
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(run_one, rows))

    # Report every mutant
    print(f"{'id':>4} {'unit':9} {'class':8} {'result':15} line")
    for row, outcome in results:
        print(f"{row['id']:>4} {row['unit']:9} {row['class']:8} {outcome:15} {row['file']}:{row['line']}")
        if outcome == "waived":
            print(f"{'':4} waived: {waived[row['id']]}")
        if row["id"] in known:
            print(f"{'':4} known issue: {known[row['id']]}")
        if outcome == "equivalent":
            print(f"{'':4} proved equivalent by eqy: {equivalent[row['id']]}")
    killed = sum(1 for _, outcome in results if outcome == "killed")
    waived_count = sum(1 for _, outcome in results if outcome == "waived")
    known_count = sum(1 for _, outcome in results if outcome == "known issue")
    equivalent_count = sum(1 for _, outcome in results if outcome == "equivalent")
    bad = [(r, outcome) for r, outcome in results
           if outcome not in ("killed", "waived", "known issue", "equivalent")]
    print(f"mutants: {killed} killed, {equivalent_count} proved equivalent, {waived_count} waived, "
          f"{known_count} listed as known issues, "
          f"{len(bad)} not killed or listed wrongly")
    for row, outcome in bad:
        if outcome.startswith(("no build", "line gone")):
            print(f"mutants: {row['id']} {outcome}, so its row leaves the table")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())

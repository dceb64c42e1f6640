#!/usr/bin/env python3
"""Formal proof runner."""

import argparse
import concurrent.futures
import csv
import io
import json
import pathlib
import re
import subprocess
import sys

FORMAL_DIR = pathlib.Path(__file__).resolve().parent


def read_known(path):
    known = {}
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        known[name] = reason.strip()
    return known


def model_properties(workdir, flavor):
    # List the assertions or covers that the elaborated model holds
    design = workdir / "model" / "design.json"
    if not design.exists():
        return None
    names = []
    for module in json.loads(design.read_text())["modules"]:
        for sort in module["cell_sorts"]:
            if sort["type"] not in ("$check", "$assert", "$cover"):
                continue
            for cell in sort["cells"]:
                kind = cell["parameters"].get("FLAVOR", sort["type"].lstrip("$"))
                if kind == flavor:
                    names.append(cell["name"].replace("\\", ""))
    return names


def task_depth(sby_file, task):
    cfg = subprocess.run(["sby", "--dumpcfg", str(sby_file), task], capture_output=True,
                         text=True, check=True).stdout
    match = re.search(r"^depth\s+(\d+)", cfg, re.M)
    return int(match.group(1)) if match else None


def property_rows(workdir, task):
    # Read the latest status of every property of one task
    result = subprocess.run(["sby", "--statusfmt", "csv", "--latest", str(workdir)],
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"{workdir}: no status database ({result.stderr.strip()})")
    rows = list(csv.DictReader(io.StringIO(result.stdout)))
    return [row for row in rows if row["task_name"] in (task, "")]


def task_seconds(workdir):
    # Read the task's wall-clock time from its log
    log = workdir / "logfile.txt"
    if not log.exists():
        return None
    match = re.search(r"Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", log.read_text())
    return int(match.group(1)) if match else None


def short_name(name):
    name = name.split(".", 1)[1] if "." in name else name
    return name.replace("\\", "")


# Start the longest proofs first, in the order of their times in the last full run, so the two workers finish
# together; every other task follows in file order
LONG_TASKS = ["olt_acq_replica:prove", "olt_apb_code:prove", "olt_handoff:prove", "olt_dma_axi:response",
              "olt_dma_axi:write", "olt_dump_queue:bmc", "olt_dump_queue:small", "olt_handoff:cover",
              "olt_codemem:data", "olt_dump_queue:cover"]


def task_names(sby_file):
    info = json.loads(subprocess.run(["sby", "--dumptaskinfo", str(sby_file)],
                                     capture_output=True, text=True, check=True).stdout)
    return list(info)


def run_task(sby_file, task, build):
    # Run one task of one proof file on one core, in a folder of its own so that it keeps its own status
    # database, which a run of another task of the same file would otherwise reset
    workdir = build / f"{sby_file.stem}_{task}"
    subprocess.run(["sby", "-f", "-j", "1", "-d", str(workdir), str(sby_file), task],
                   stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
    seconds = task_seconds(workdir)
    print(f"formal: {sby_file.stem}:{task} done in {seconds} s", flush=True)


def read_job(sby_file, build):
    name = sby_file.stem
    prefix = build / name
    info = json.loads(subprocess.run(["sby", "--dumptaskinfo", str(sby_file)],
                                     capture_output=True, text=True, check=True).stdout)
    results = []
    for task, task_info in info.items():
        workdir = pathlib.Path(f"{prefix}_{task}")
        engines = "; ".join(" ".join(e) for group in task_info["engines"].values() for e in group)
        mode = task_info["mode"]
        depth = task_depth(sby_file, task)
        seconds = task_seconds(workdir)
        status_file = workdir / "status"
        task_status = status_file.read_text().split()[0] if status_file.exists() else "MISSING"
        flavor = "cover" if mode == "cover" else "assert"
        cells = model_properties(workdir, flavor)
        rows = property_rows(workdir, task) if status_file.exists() else []
        status_of = {short_name(row["name"]): row for row in rows}
        if not cells:
            results.append({"property": f"{name}:{task}", "instances": 0,
                            "task": f"{name}:{task}", "mode": mode, "engine": engines,
                            "result": "ERROR", "depth": "-", "task_status": task_status,
                            "seconds": seconds})
            cells = []
        groups = {}
        for cell in cells:
            groups.setdefault(cell.split(".")[-1], []).append(status_of.get(cell))
        for label, found in sorted(groups.items()):
            statuses = {row["status"] if row else "UNDECIDED" for row in found}
            if statuses == {"PASS"}:
                status = "PASS"
            elif "FAIL" in statuses:
                status = "FAIL"
            elif task_status == "ERROR":
                status = "ERROR"
            else:
                status = "UNDECIDED"
            if status != "PASS":
                bound = "-"
            elif mode == "prove":
                bound = "unbounded"
            elif mode == "cover":
                steps = [int(row["depth"]) for row in found if row["depth"]]
                bound = f"reached at step {max(steps)}"
            else:
                bound = f"{depth} cycles"
            results.append({
                "property": label, "instances": len(found), "task": f"{name}:{task}",
                "mode": mode, "engine": engines, "result": status, "depth": bound,
                "task_status": task_status, "seconds": seconds})
        print(f"formal: {name}:{task} {task_status} in {seconds} s", flush=True)
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("jobs_to_run", nargs="*")
    args = parser.parse_args()

    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    known = read_known(FORMAL_DIR / "known_issues.txt")
    sby_files = sorted(FORMAL_DIR.glob("*.sby"))
    if args.jobs_to_run:
        sby_files = [f for f in sby_files if f.stem in args.jobs_to_run]
    if not sby_files:
        print("formal: no proof files found")
        return 1

    # Run every task of every file on a shared pool of workers, the longest first
    tasks = []
    broken = {}
    for sby_file in sby_files:
        try:
            tasks += [(sby_file, task) for task in task_names(sby_file)]
        except (subprocess.CalledProcessError, OSError, ValueError) as error:
            broken[sby_file] = error
    rank = {name: index for index, name in enumerate(LONG_TASKS)}
    tasks.sort(key=lambda item: rank.get(f"{item[0].stem}:{item[1]}", len(rank)))
    print(f"formal: {len(tasks)} tasks from {len(sby_files)} files on {args.jobs} workers", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(lambda item: run_task(item[0], item[1], build), tasks))

    # Read the results file by file
    results = []
    for sby_file in sby_files:
        try:
            if sby_file in broken:
                raise broken[sby_file]
            results.extend(read_job(sby_file, build))
        except (RuntimeError, subprocess.CalledProcessError, OSError, ValueError) as error:
            print(f"formal: {sby_file.name}: {error}")
            results.append({"property": sby_file.stem, "instances": 0, "task": sby_file.stem,
                            "mode": "-", "engine": "-", "result": "ERROR", "depth": "-",
                            "task_status": "ERROR", "seconds": None})

    # Print the table and decide
    failures = 0
    header = f"{'property':34} {'task':28} {'engine':22} {'result':18} {'time':>6}  depth"
    print(header)
    print("-" * len(header))
    for row in results:
        result = row["result"]
        if row["property"] in known:
            if result == "FAIL":
                result = "FAIL (known issue)"
            else:
                result = f"{result} (listed as known)"
                failures += 1
        elif result != "PASS":
            failures += 1
        seconds = "-" if row["seconds"] is None else f"{row['seconds']} s"
        print(f"{row['property']:34} {row['task']:28} {row['engine']:22} {result:18} "
              f"{seconds:>6}  {row['depth']}")
    for name in known if not args.jobs_to_run else []:
        if not any(row["property"] == name for row in results):
            print(f"formal: known issue {name} has no proof")
            failures += 1
    print(f"formal: {len(results)} properties, {failures} failing")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

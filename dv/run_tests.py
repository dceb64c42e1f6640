#!/usr/bin/env python3
"""Test runner behind make test."""

import argparse
import concurrent.futures
import hashlib
import json
import os
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
SUITES = os.path.join(ROOT, "dv", "tests")
# The unit benches bind in the formal checkers named here, so they are hashed though dv/formal is not
SOURCES = ["rtl", "dv", "sw", "Makefile", "dv/formal/dma_bind.sv", "dv/formal/dma_record_bind.sv",
           "dv/formal/olt_unit_sva.sv", "dv/formal/platform_bind.sv"]
NOT_TESTED = ["dv/formal", "dv/mutants", "dv/gates"]


def source_digest(root=ROOT):
    """Hash of the sources that a test run depends on, so a later stage can tell whether a result still holds."""
    digest = hashlib.sha256()
    skip = tuple(os.path.join(root, item) for item in NOT_TESTED)
    for item in SOURCES:
        top = os.path.join(root, item)
        paths = [top] if os.path.isfile(top) else sorted(
            os.path.join(folder, name) for folder, dirs, names in os.walk(top)
            if "__pycache__" not in folder and not folder.startswith(skip) for name in names)
        for path in paths:
            digest.update(os.path.relpath(path, root).encode() + b"\0")
            with open(path, "rb") as handle:
                digest.update(handle.read())
    return digest.hexdigest()


def results_path(build):
    return os.path.join(build, "test_results.json")


def read_suite(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) != 4 or fields[1] not in ("top", "make") or fields[3] not in ("-", "known"):
                sys.exit(f"run_tests: {path}:{number}: cannot parse '{line}'")
            seeds = [int(seed) for seed in fields[2].split(",")]
            tests.append({"name": fields[0], "kind": fields[1], "seeds": seeds, "known": fields[3] == "known"})
    return tests


def command_for(test, seed, build, sim, coverage_dir):
    if test["kind"] == "top":
        command = [sim, "--test", test["name"], "--seed", str(seed)]
        if coverage_dir:
            command += ["--coverage", os.path.join(coverage_dir, f"{test['name']}_{seed}.dat")]
        return command
    return ["make", "--no-print-directory", f"BUILD={build}", test["name"], f"SEED={seed}"]


def cycle_limits(sim):
    """Cycle limit of every top-level test, used to start the longest runs first."""
    try:
        listing = subprocess.run([sim, "--list"], capture_output=True, text=True, timeout=60).stdout
    except OSError:
        return {}
    limits = {}
    for line in listing.splitlines():
        fields = line.split()
        if len(fields) >= 3 and fields[0] == "test" and fields[2].isdigit():
            limits[fields[1]] = int(fields[2])
    return limits


def seed_text(seed):
    return ",".join(str(s) for s in seed) if isinstance(seed, tuple) else str(seed)


def run_one(test, seed, build, log_dir, wall_limit, sim, coverage_dir):
    log_path = os.path.join(log_dir, f"{test['name']}_{seed_text(seed).replace(',', '_')}.log")
    begin = time.time()
    status = "pass"
    with open(log_path, "w") as log:
        for one in seed if isinstance(seed, tuple) else (seed,):
            command = command_for(test, one, build, sim, coverage_dir)
            if test["kind"] == "top" and not os.path.exists(command[0]):
                log.write(f"{command[0]} does not exist\n")
                return "cannot run", time.time() - begin, log_path
            try:
                log.flush()
                result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                        timeout=wall_limit)
                if result.returncode != 0:
                    status = "fail"
            except subprocess.TimeoutExpired:
                status = "timeout"
            except OSError as error:
                log.write(f"run_tests: {error}\n")
                status = "cannot run"
            if status != "pass":
                break
    return status, time.time() - begin, log_path


def build_sim(build, target):
    print(f"run_tests: building the harness (make {target})", flush=True)
    begin = time.time()
    result = subprocess.run(["make", "--no-print-directory", f"BUILD={build}", target], cwd=ROOT)
    print(f"run_tests: build {'done' if result.returncode == 0 else 'FAILED'} in {time.time() - begin:.0f} s",
          flush=True)
    return result.returncode == 0


def outcome(status, known):
    if known:
        return "unexpected pass" if status == "pass" else f"known issue ({status})"
    return status


def main():
    parser = argparse.ArgumentParser(description="Run the unit and top-level tests")
    parser.add_argument("--build", default="build")
    parser.add_argument("--test")
    parser.add_argument("--seed", type=int, default=None)
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("TEST_JOBS") or 2),
                        help="parallel runs, default TEST_JOBS or 2")
    parser.add_argument("--suite", default="suite.txt", help="suite file in dv/tests")
    parser.add_argument("--wall-limit", type=int, default=900,
                        help="seconds allowed for one run, raised for long top-level runs to their cycle limit "
                             "at 2,000 cycles per second")
    parser.add_argument("--sim-target", default="sim", help="make target that builds the harness")
    parser.add_argument("--sim", help="harness binary, default BUILD/olt_sim")
    parser.add_argument("--coverage-dir", help="write each top-level run's coverage file here")
    parser.add_argument("--top-only", action="store_true", help="run the top-level tests only")
    parser.add_argument("--log-dir", help="log folder, default BUILD/sim/logs")
    args = parser.parse_args()
    build = os.path.abspath(os.path.join(ROOT, args.build))

    # COVERAGE=1 runs the top-level tests on the coverage build and keeps their data for make coverage
    if os.environ.get("COVERAGE") == "1" and not args.sim:
        args.sim_target = "sim_coverage"
        args.sim = os.path.join(build, "coverage", "olt_sim")
        args.coverage_dir = os.path.join(build, "coverage", "data")
        if not args.test and os.path.isdir(args.coverage_dir):
            for name in os.listdir(args.coverage_dir):
                os.remove(os.path.join(args.coverage_dir, name))
    sim = os.path.abspath(args.sim) if args.sim else os.path.join(build, "olt_sim")
    log_dir = os.path.abspath(args.log_dir) if args.log_dir else os.path.join(build, "sim", "logs")
    os.makedirs(log_dir, exist_ok=True)
    coverage_dir = os.path.abspath(args.coverage_dir) if args.coverage_dir else None
    if coverage_dir:
        os.makedirs(coverage_dir, exist_ok=True)

    suite = read_suite(os.path.join(SUITES, args.suite))
    if args.test:
        everything = suite + [test for name in sorted(os.listdir(SUITES)) if name.startswith("suite")
                              and name != args.suite for test in read_suite(os.path.join(SUITES, name))]
        matches = [test for test in everything if test["name"] == args.test]
        if matches:
            test = dict(matches[0])
        else:
            print(f"run_tests: {args.test} is not in the suite, running it as a top-level test", flush=True)
            test = {"name": args.test, "kind": "top", "seeds": [1], "known": False}
        test["seeds"] = [args.seed if args.seed is not None else test["seeds"][0]]
        suite = [test]

    # Seeds of one make target share its build products, so they run in turn in one job
    if args.top_only:
        suite = [test for test in suite if test["kind"] == "top"]
    jobs = [(test, seed) for test in suite if test["kind"] == "top" for seed in test["seeds"]]
    jobs += [(test, tuple(test["seeds"])) for test in suite if test["kind"] == "make"]
    # Stop on a failed harness build, so that no test runs on an older binary
    if any(test["kind"] == "top" for test, _ in jobs) and not build_sim(build, args.sim_target):
        print("run_tests: the harness did not build, so no test ran", flush=True)
        return 1
    digest = source_digest()
    if os.path.exists(results_path(build)):
        os.remove(results_path(build))

    # Start the make targets, which build their own benches, then the longest top-level runs
    limits = cycle_limits(sim)
    order = sorted(range(len(jobs)), key=lambda k: (jobs[k][0]["kind"] == "top",
                                                     -limits.get(jobs[k][0]["name"], 0), k))
    jobs = [jobs[k] for k in order]

    print(f"run_tests: {len(jobs)} runs on {args.jobs} workers", flush=True)
    results = []
    begin = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # The cycle watchdog decides a top-level run; the wall limit only catches a hung process
        def wall_limit(test):
            return max(args.wall_limit, limits.get(test["name"], 0) // 2000)

        futures = {pool.submit(run_one, test, seed, build, log_dir, wall_limit(test), sim, coverage_dir): (test, seed)
                   for test, seed in jobs}
        for done, future in enumerate(concurrent.futures.as_completed(futures), 1):
            test, seed = futures[future]
            status, seconds, log_path = future.result()
            results.append((test, seed, status, seconds, log_path))
            print(f"[{done}/{len(jobs)}] {test['name']} seed {seed_text(seed)}: {outcome(status, test['known'])} "
                  f"({seconds:.1f} s)", flush=True)
            if status != "pass" and not test["known"]:
                with open(log_path) as log:
                    tail = log.readlines()[-15:]
                print("".join("    " + line for line in tail), end="", flush=True)

    # Record the outcome of a whole suite for the mutant runner, which reuses its passing runs
    if not args.test and not args.top_only:
        with open(results_path(build), "w") as handle:
            json.dump({"suite": args.suite, "digest": digest, "coverage_dir": coverage_dir,
                       "runs": [{"name": test["name"], "kind": test["kind"],
                                 "seeds": list(seed) if isinstance(seed, tuple) else [seed],
                                 "status": status, "seconds": round(seconds, 1)}
                                for test, seed, status, seconds, _ in results]}, handle, indent=1)

    # Summary
    order = {(test["name"], seed): index for index, (test, seed) in enumerate(jobs)}
    results.sort(key=lambda item: order[(item[0]["name"], item[1])])
    print(f"\n{'test':<28} {'seed':>5} {'kind':<5} {'result':<24} {'time':>8}")
    failed = 0
    for test, seed, status, seconds, log_path in results:
        print(f"{test['name']:<28} {seed_text(seed):>5} {test['kind']:<5} {outcome(status, test['known']):<24} {seconds:>7.1f}s")
        if status != "pass" and not test["known"]:
            failed += 1
    passed = sum(1 for result in results if result[2] == "pass")
    known = sum(1 for result in results if result[0]["known"] and result[2] != "pass")
    print(f"\nrun_tests: {passed} passed, {failed} failed, {known} known issues, "
          f"{time.time() - begin:.0f} s; logs in {log_dir}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

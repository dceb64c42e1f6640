#!/usr/bin/env python3
"""Run the DMA, platform and hand-off benches with the formal checkers bound in."""

import argparse
import json
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import results_path, source_digest  # noqa: E402

DMA_TESTS = ["regs", "basic", "ready_after_valid", "coalesce", "meas_timing", "error", "reset", "stress", "room_edge"]

# Unit test targets of make test whose benches carry the checkers, and the folders they build in
STAGE_RUNS = {"dma": ("test-dma", "dma/obj"), "platform": ("platform_test", "platform/tb")}

PLATFORM_SOURCES = [
    "-f", "rtl/olt_regs.f", "rtl/time/olt_time_pkg.sv", "rtl/time/olt_time_seq.sv",
    "rtl/time/olt_pps.sv", "rtl/time/olt_time_mark.sv", "rtl/time/olt_time.sv",
    "rtl/codemem/olt_code_arbiter.sv", "rtl/codemem/olt_codemem.sv", "rtl/dfe/olt_dfe_pkg.sv",
    "dv/formal/olt_unit_sva.sv", "dv/formal/platform_bind.sv",
    "dv/unit/platform/olt_platform_tb.sv",
]

HANDOFF_SOURCES = [
    "rtl/olt_pkg.sv", "rtl/track/olt_track_pkg.sv", "rtl/track/olt_ctx_csr.sv",
    "rtl/track/olt_handoff.sv", "rtl/track/olt_ctx_flags.sv", "dv/formal/olt_handoff_slice.sv",
    "dv/formal/olt_handoff_ref.sv", "dv/formal/olt_handoff_sva.sv", "dv/formal/handoff_bind.sv",
    "dv/formal/olt_handoff_tb.sv",
]

FAILED = re.compile(r"[Aa]ssertion (?:failed in |)([\w.\[\]]*\w_a\b)")
CHECKER = re.compile(r"u_(?:dma|ring|axi|arbiter|codemem|regs|handoff)_sva")


def build(command, log):
    # Build one bench and keep its log
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    log.write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        print(result.stdout[-3000:] + result.stderr[-3000:])
    return result.returncode == 0


def run(name, command, log, passed):
    # Run one test, list failing assertions and check the bench's own verdict
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    text = result.stdout + result.stderr
    log.write_text(text)
    failed = sorted({m.group(1) for m in FAILED.finditer(text)})
    for assertion in failed:
        print(f"formal_unit_sva: {name}: assertion {assertion} failed")
    ok = result.returncode == 0 and not failed and passed(text)
    print(f"formal_unit_sva: {name} {'PASS' if ok else 'FAIL'}", flush=True)
    return ok


def stage_record(test_build):
    """Return the record of make test if it was made on the present sources, else None with the reason."""
    path = pathlib.Path(results_path(str(test_build)))
    if not path.exists():
        return None, f"{path} does not exist"
    record = json.loads(path.read_text())
    if record.get("digest") != source_digest(str(ROOT)):
        return None, f"{path} was made on other sources"
    return record, ""


def dma_stage_tests():
    """Return the tests that test-dma runs, from DMA_TESTS in dv/unit/dma/dma.mk."""
    match = re.search(r"^DMA_TESTS\s*:?=(.*)$", (ROOT / "dv/unit/dma/dma.mk").read_text(), re.M)
    return match.group(1).split() if match else []


def read_stage(bench, record, reason, seed, test_build):
    """Take a bench's run from the record of make test; return the check result and the bench folder."""
    test, folder = STAGE_RUNS[bench]
    if record is None:
        print(f"formal_unit_sva: {bench}: no usable record of make test ({reason}); run make test first, "
              "or pass FORMAL_OWN_RUNS=1 to build and run the bench here")
        return [False], None
    if bench == "dma":
        missing = sorted(set(DMA_TESTS) - set(dma_stage_tests()))
        if missing:
            print(f"formal_unit_sva: dma: test-dma does not run {' '.join(missing)}")
            return [False], None
    runs = [run for run in record["runs"] if run["kind"] == "make" and run["name"] == test
            and seed in run["seeds"]]
    if not runs:
        print(f"formal_unit_sva: {bench}: make test did not run {test} at seed {seed}")
        return [False], None
    ok = all(run["status"] == "pass" for run in runs)
    names = DMA_TESTS if bench == "dma" else [bench]
    for name in names:
        print(f"formal_unit_sva: {bench} {name} {'PASS' if ok else 'FAIL'} (read from {test} seed {seed} "
              f"in make test, status {runs[0]['status']})", flush=True)
    return [ok] * len(names), test_build / folder


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal/unit_sva")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rtl", default="rtl", help="RTL tree to build, a copy for fault runs")
    parser.add_argument("--bench", choices=["dma", "platform", "handoff", "all"], default="all")
    parser.add_argument("--test-build", default="build", help="build folder of make test, which holds its record")
    parser.add_argument("--own-runs", action="store_true",
                        help="build and run the DMA and platform benches here instead of reading make test's runs")
    args = parser.parse_args()

    build_dir = pathlib.Path(args.build).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    rtl = pathlib.Path(args.rtl)
    own_runs = args.own_runs or args.rtl != "rtl"
    test_build = (ROOT / args.test_build).resolve()
    record, reason = (None, "") if own_runs else stage_record(test_build)
    results = []

    benches = []

    # Check the DMA bench with the ring, write manager and record checkers, and the platform bench
    # with the arbiter, code SRAM and register file checkers
    for name, run_bench in (("dma", run_dma), ("platform", run_platform)):
        if args.bench not in (name, "all"):
            continue
        if own_runs:
            benches.append((name, build_dir / name))
            results.extend(run_bench(args, build_dir, rtl))
        else:
            checks, folder = read_stage(name, record, reason, args.seed, test_build)
            results.extend(checks)
            if folder:
                benches.append((name, folder))

    # Build the hand-off bench with its ownership checker
    if args.bench in ("handoff", "all"):
        benches.append(("handoff", build_dir / "handoff"))
        results.extend(run_handoff(args, build_dir, rtl))

    # Check that the checkers were bound in
    for name, bench in benches:
        text = "".join(p.read_text(errors="ignore") for p in bench.glob("*.h"))
        found = sorted(set(CHECKER.findall(text)))
        print(f"formal_unit_sva: {name} checkers bound in {bench}: {', '.join(found) or 'none'}")
        if not found:
            results.append(False)

    failures = results.count(False)
    print(f"formal_unit_sva: {len(results)} checks, {failures} failing, seed {args.seed}")
    return 1 if failures else 0


def run_dma(args, build_dir, rtl):
    results = []
    print("formal_unit_sva: building the DMA bench", flush=True)
    dma_files = [line.strip() for line in (ROOT / "rtl/olt_dma.f").read_text().splitlines()
                 if line.strip()]
    dma_files = [f.replace("rtl/", f"{rtl}/", 1) if f.startswith(("rtl/", "+incdir+rtl/"))
                 else f for f in dma_files]
    dma_files = [f.replace("+incdir+rtl/", f"+incdir+{rtl}/") for f in dma_files]
    dma_obj = build_dir / "dma"
    command = ["verilator", "--cc", "--exe", "--build", "-j", "2", "--assert", "-Wno-fatal",
               "-Wno-lint", "-Wno-style", "-O2", "-CFLAGS", "-O1", "--x-assign", "unique",
               "--x-initial", "unique", "-Mdir", str(dma_obj), f"-I{rtl}/common"] + dma_files + [
               "dv/formal/dma_bind.sv", "dv/formal/dma_record_bind.sv",
               "dv/unit/dma/olt_dma_tb.sv", "dv/unit/dma/olt_dma_tb.cpp",
               "--top-module", "olt_dma_tb"]
    if build(command, build_dir / "dma_build.log"):
        for test in DMA_TESTS:
            results.append(run(f"dma {test}", [str(dma_obj / "Volt_dma_tb"), "--test", test,
                                               "--seed", str(args.seed),
                                               "+verilator+error+limit+20"],
                               build_dir / f"dma_{test}.log",
                               lambda text: "FAIL" not in text))
    else:
        print("formal_unit_sva: DMA bench build failed")
        results.append(False)

    return results


def run_binary(args, build_dir, rtl, name, label, sources, top):
    # Build a bench that Verilator runs alone, then run it at the seed and read its verdict
    results = []
    print(f"formal_unit_sva: building the {label} bench", flush=True)
    sources = [s.replace("rtl/", f"{rtl}/", 1) if s.startswith("rtl/") else s for s in sources]
    obj = build_dir / name
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
               "-Wno-style", "-O1", "-j", "2", "--Mdir", str(obj), "-o", top, "--top-module", top,
               f"-I{rtl}/common"] + sources
    if build(command, build_dir / f"{name}_build.log"):
        results.append(run(name, [str(obj / top), f"+verilator+seed+{args.seed}",
                                  "+verilator+error+limit+20"],
                           build_dir / f"{name}.log",
                           lambda text: re.search(r"^PASS", text, re.M) is not None))
    else:
        print(f"formal_unit_sva: {label} bench build failed")
        results.append(False)

    return results


def run_platform(args, build_dir, rtl):
    return run_binary(args, build_dir, rtl, "platform", "platform", PLATFORM_SOURCES, "olt_platform_tb")


def run_handoff(args, build_dir, rtl):
    return run_binary(args, build_dir, rtl, "handoff", "hand-off", HANDOFF_SOURCES, "olt_handoff_tb")


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Run the DMA, platform and hand-off benches with the formal checkers bound in."""

import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]

DMA_TESTS = ["regs", "basic", "coalesce", "meas_timing", "error", "reset", "stress", "room_edge"]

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
    "dv/formal/olt_handoff_sva.sv", "dv/formal/handoff_bind.sv", "dv/formal/olt_handoff_tb.sv",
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal/unit_sva")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rtl", default="rtl", help="RTL tree to build, a copy for fault runs")
    parser.add_argument("--bench", choices=["dma", "platform", "handoff", "all"], default="all")
    args = parser.parse_args()

    build_dir = pathlib.Path(args.build).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    rtl = pathlib.Path(args.rtl)
    results = []

    benches = []

    # Build the DMA bench with the ring, write manager and record checkers
    if args.bench in ("dma", "all"):
        benches.append(build_dir / "dma")
        results.extend(run_dma(args, build_dir, rtl))

    # Build the platform bench with the arbiter, code SRAM and register file checkers
    if args.bench in ("platform", "all"):
        benches.append(build_dir / "platform")
        results.extend(run_platform(args, build_dir, rtl))

    # Build the hand-off bench with its ownership checker
    if args.bench in ("handoff", "all"):
        benches.append(build_dir / "handoff")
        results.extend(run_handoff(args, build_dir, rtl))

    # Check that the checkers were bound in
    for bench in benches:
        text = "".join(p.read_text(errors="ignore") for p in bench.glob("*.h"))
        found = sorted(set(CHECKER.findall(text)))
        print(f"formal_unit_sva: {bench.name} checkers bound: {', '.join(found) or 'none'}")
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


def run_platform(args, build_dir, rtl):
    results = []
    print("formal_unit_sva: building the platform bench", flush=True)
    sources = [s.replace("rtl/", f"{rtl}/", 1) if s.startswith("rtl/") else s
               for s in PLATFORM_SOURCES]
    platform_obj = build_dir / "platform"
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
               "-Wno-style", "-O1", "-j", "2", "--Mdir", str(platform_obj), "-o",
               "olt_platform_tb", "--top-module", "olt_platform_tb", f"-I{rtl}/common"] + sources
    if build(command, build_dir / "platform_build.log"):
        results.append(run("platform", [str(platform_obj / "olt_platform_tb"),
                                        f"+verilator+seed+{args.seed}",
                                        "+verilator+error+limit+20"],
                           build_dir / "platform.log",
                           lambda text: re.search(r"^PASS", text, re.M) is not None))
    else:
        print("formal_unit_sva: platform bench build failed")
        results.append(False)

    return results


def run_handoff(args, build_dir, rtl):
    results = []
    print("formal_unit_sva: building the hand-off bench", flush=True)
    sources = [s.replace("rtl/", f"{rtl}/", 1) if s.startswith("rtl/") else s
               for s in HANDOFF_SOURCES]
    handoff_obj = build_dir / "handoff"
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
               "-Wno-style", "-O1", "-j", "2", "--Mdir", str(handoff_obj), "-o",
               "olt_handoff_tb", "--top-module", "olt_handoff_tb", f"-I{rtl}/common"] + sources
    if build(command, build_dir / "handoff_build.log"):
        results.append(run("handoff", [str(handoff_obj / "olt_handoff_tb"),
                                       f"+verilator+seed+{args.seed}",
                                       "+verilator+error+limit+20"],
                           build_dir / "handoff.log",
                           lambda text: re.search(r"^PASS", text, re.M) is not None))
    else:
        print("formal_unit_sva: hand-off bench build failed")
        results.append(False)

    return results


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Build and run the concurrent-assertion bench of the formal properties."""

import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
FORMAL_DIR = ROOT / "dv" / "formal"

SOURCES = [
    "rtl/olt_pkg.sv",
    "rtl/common/olt_ram_1p.sv",
    "rtl/codemem/olt_code_arbiter.sv",
    "rtl/codemem/olt_codemem.sv",
    "rtl/regs/olt_regs_pkg.sv",
    "rtl/regs/olt_regs.sv",
    "rtl/dfe/olt_dfe_pkg.sv",
    "rtl/dfe/olt_dfe_requant.sv",
    "rtl/dma/olt_dma_pkg.sv",
    "rtl/dma/olt_dma_ring.sv",
    "rtl/dma/olt_dma_axi.sv",
    "rtl/track/olt_track_pkg.sv",
    "rtl/track/olt_dump_queue.sv",
    "dv/formal/olt_unit_sva.sv",
    "dv/formal/dma_bind.sv",
    "dv/formal/platform_bind.sv",
    "dv/formal/unit_bind.sv",
    "dv/formal/olt_formal_tb.sv",
]

FAILED = re.compile(r"Assertion failed in ([\w.\[\]]+)")
KNOWN = re.compile(r"known issue: assertion ([\w.\[\]]+) failed")


def read_known():
    known = set()
    for line in (FORMAL_DIR / "known_issues.txt").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            known.add(line.split()[0])
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal/sva")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=200000)
    args = parser.parse_args()

    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)

    # Build the bench
    print("formal_sva: building with Verilator", flush=True)
    command = ["verilator", "--binary", "--timing", "--assert", "-j", "2", "-O2",
               "--Mdir", str(build / "obj"), "-o", "olt_formal_tb", "--top-module",
               "olt_formal_tb", "-Irtl/common", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "-CFLAGS", "-O1"] + SOURCES
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    (build / "build.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        print(result.stdout[-4000:] + result.stderr[-4000:])
        print("formal_sva: build failed")
        return 1

    # Run it, letting every assertion failure through
    print(f"formal_sva: running {args.cycles} cycles, seed {args.seed}", flush=True)
    binary = build / "obj" / "olt_formal_tb"
    run = subprocess.Popen([str(binary), f"+verilator+seed+{args.seed}",
                            "+verilator+error+limit+1000000", f"+cycles={args.cycles}"],
                           cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    failed = {}
    known_hits = {}
    done = False
    log = []
    for line in run.stdout:
        log.append(line)
        if line.startswith("tb:"):
            print(line.rstrip(), flush=True)
        if line.startswith("tb: done"):
            done = True
        match = KNOWN.search(line)
        if match:
            name = match.group(1).split(".")[-1]
            known_hits[name] = known_hits.get(name, 0) + 1
            continue
        match = FAILED.search(line)
        if match:
            name = match.group(1)
            if name not in failed:
                print(line.rstrip(), flush=True)
            failed[name] = failed.get(name, 0) + 1
    code = run.wait()
    (build / "run.log").write_text("".join(log))

    # Report
    known = read_known()
    failures = 0
    for name, count in sorted(failed.items()):
        print(f"formal_sva: FAIL {name} ({count} times)")
        failures += 1
    for name in sorted(known):
        count = known_hits.get(name, 0)
        state = f"fails {count} times (known issue)" if count else "not hit in this run"
        print(f"formal_sva: {name} {state}")
    if not done or code != 0:
        print(f"formal_sva: bench did not finish (exit {code})")
        failures += 1
    print(f"formal_sva: {len(failed)} failing assertions, seed {args.seed}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Prove a mutant equivalent to the original RTL with eqy."""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

from run import ROOT, apply  # noqa: E402
from table import read_table  # noqa: E402

# Module under proof, its file list, whether to partition by single bits and the unchanged submodules
# kept as black boxes
DESIGNS = {
    "5": ("olt_dfe_hist", "rtl/olt_dfe.f", False, ()),
    "11": ("olt_loop_filter", "rtl/olt_loop.f", True, ()),
    "13": ("olt_cordic", "rtl/olt_loop.f", False, ()),
    "32": ("olt_ctx_flags", "rtl/olt_ctx.f", False, ()),
    "37": ("olt_shadow", "rtl/olt_ctx.f", False, ("olt_ram_1p",)),
}

PROVED = "Successfully proved designs equivalent"


def read_script(tree, filelist, top, boxes):
    """Yosys commands that read one copy of the tree."""
    includes = []
    files = []
    for line in (tree / filelist).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("//"):
            continue
        if line.startswith("+incdir+"):
            includes.append(f"-I {tree / line[len('+incdir+'):]}")
        else:
            files.append(str(tree / line))
    # Keep the hierarchy only where a submodule is boxed, because the RAM behind a wrapper is a memory that the
    # sat strategy skips
    hierarchy = "--best-effort-hierarchy " if boxes else ""
    blackbox = "".join(f"blackbox {name}$*\n" for name in boxes)
    return (f"read_slang -DSYNTHESIS {hierarchy}{' '.join(includes)} --top {top} {' '.join(files)}\n"
            f"{blackbox}"
            f"prep -top {top}\n"
            "memory_map\n"
            "flatten\n"
            "opt_clean\n")


def prove(row, base, timeout, depth, sat_timeout):
    top, filelist, split, boxes = DESIGNS[row["id"]]
    work = base / f"m{row['id']}"
    if work.exists():
        shutil.rmtree(work)
    gold = work / "gold"
    gate = work / "gate"

    # Copy the RTL twice and mutate the gate copy
    for tree in (gold, gate):
        tree.mkdir(parents=True)
        shutil.copytree(ROOT / "rtl", tree / "rtl")
    if not apply(row, gate):
        print(f"eqy: {row['id']} line gone, nothing to prove")
        return False

    config = work / f"m{row['id']}.eqy"
    config.write_text(
        ("[options]\nsplitnets on\n\n" if split else "") +
        "[gold]\n" + read_script(gold, filelist, top, boxes) + "\n"
        "[gate]\n" + read_script(gate, filelist, top, boxes) + "\n"
        "[strategy sat]\n"
        "use sat\n"
        f"depth {depth}\n" +
        (f"timeout {sat_timeout}\n\n"
         "[strategy pdr]\n"
         "use sby\n"
         "engine abc pdr\n"
         "xprop off\n" if sat_timeout else ""))

    print(f"eqy: {row['id']} {row['file']}:{row['line']} on {top}", flush=True)
    log = work / "eqy.log"
    try:
        result = subprocess.run(["eqy", "-j", "2", "-f", config.name, "-d", "run"], cwd=work, capture_output=True,
                                text=True, timeout=timeout)
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired:
        output = ""
        code = None
    log.write_text(output)

    # Accept only a clean exit that states the proof
    if code == 0 and PROVED in output:
        print(f"eqy: {row['id']} PASS, equivalent ({log})")
        return True
    reason = "time-out" if code is None else f"exit {code}"
    print(f"eqy: {row['id']} FAIL, not proved ({reason}, see {log})")
    return False


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--id", action="append", help="rows to prove (all listed here by default)")
    parser.add_argument("--build", default="build", help="build folder of the repository")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit per proof in seconds")
    parser.add_argument("--depth", type=int, default=5, help="induction depth of the sat strategy")
    parser.add_argument("--sat-timeout", type=int, default=0,
                        help="hand a partition that sat has not decided in this many seconds to abc pdr")
    args = parser.parse_args()

    ids = args.id or sorted(DESIGNS, key=int)
    unknown = [i for i in ids if i not in DESIGNS]
    if unknown:
        print(f"eqy: no design set up for rows {' '.join(unknown)}", file=sys.stderr)
        return 1
    rows = {r["id"]: r for r in read_table()}
    base = (ROOT / args.build / "eqy").resolve()
    failures = 0
    for row_id in ids:
        if row_id not in rows:
            print(f"eqy: {row_id} FAIL, not in the table")
            failures += 1
        elif not prove(rows[row_id], base, args.timeout, args.depth, args.sat_timeout):
            failures += 1
    print(f"eqy: {len(ids) - failures} of {len(ids)} proved equivalent")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

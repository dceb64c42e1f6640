#!/usr/bin/env python3
"""Summarize make synth per kept unit: cells, flops, macros and the worst path."""

import re
import sys
from collections import Counter
from pathlib import Path

SKIPPED = {"wires", "cells", "ports", "memories", "processes", "submodules"}


def cell_kind(cell):
    """Classify a mapped cell type."""
    if cell.startswith(("fakeram7_", "fakeregfile_")):
        return "macro"
    if cell.startswith("ICG"):
        return "gate"
    if re.match(r"^(ASYNC_DFF|DFF|SDF)", cell):
        return "flop"
    if re.match(r"^(DHL|DLL)", cell):
        return "latch"
    return "logic"


def parse_stat(path):
    """Return {module: Counter(cell type)} from a Yosys stat report."""
    modules = {}
    current = None
    for line in path.read_text().splitlines():
        match = re.match(r"^=== (.+) ===$", line)
        if match:
            name = match.group(1).lstrip("\\")
            current = None if name == "design hierarchy" else modules.setdefault(name, Counter())
            continue
        match = re.match(r"^\s+(\d+)\s+(?:\S+\s+)?(\S+)$", line)
        if current is not None and match and match.group(2) not in SKIPPED:
            current[match.group(2).lstrip("\\")] += int(match.group(1))
    return modules


def parse_instances(path, modules):
    """Return {module: [(instance, module)]} for the kept modules in a netlist."""
    children = {name: [] for name in modules}
    current = None
    pattern = re.compile(r"^\s*(\\?\S+)\s+(\\\S+ |\S+)\s*\($")
    with path.open() as netlist:
        for line in netlist:
            if line.startswith("module "):
                current = line.split()[1].split("(")[0].lstrip("\\")
                continue
            match = pattern.match(line)
            if current and match:
                kind = match.group(1).lstrip("\\")
                if kind in modules:
                    children[current].append((match.group(2).strip().lstrip("\\"), kind))
    return children


def units_of(top, children):
    """Walk the kept hierarchy and return [(instance path, module)]."""
    result = []

    def walk(path, module):
        result.append((path, module))
        for instance, kind in children.get(module, []):
            walk(f"{path}/{instance}" if path != top else instance, kind)

    walk(top, top)
    return result


def parse_paths(path):
    """Return (slack, startpoint, endpoint) for each path of an OpenSTA report."""
    paths = []
    for block in path.read_text().split("Startpoint: ")[1:]:
        start = block.split()[0]
        end = re.search(r"Endpoint: (\S+)", block)
        slack = re.search(r"^\s*(-?[\d.]+)\s+slack", block, re.MULTILINE)
        if not end or not slack:
            raise ValueError(f"unparsed timing path from {start}")
        paths.append((float(slack.group(1)), start, end.group(1)))
    return paths


def short(name, unit):
    """Strip the unit path and the cell suffix from a pin name."""
    name = name.replace("\\", "")
    if name.startswith(unit + "/"):
        name = name[len(unit) + 1:]
    return re.sub(r"_reg/[A-Z]+$", "", name)


def usage(path):
    """Return (seconds, GB) from a time -f '%e %M' file."""
    seconds, kbytes = path.read_text().split()[-2:]
    return float(seconds), int(kbytes) / 1e6


def main():
    out, top = Path(sys.argv[1]), sys.argv[2]
    stat = parse_stat(out / "cells.txt")
    summary = dict(line.split() for line in (out / "timing_summary.txt").read_text().splitlines())
    if top not in stat or "wns_ps" not in summary:
        print("synth: report incomplete", file=sys.stderr)
        return 1
    children = parse_instances(out / f"{top}.v", stat)
    units = units_of(top, children)

    # Join the timing of each unit with its paths in report order
    timing = {}
    lines = (out / "timing_units.txt").read_text().splitlines()
    paths = parse_paths(out / "timing_groups.rpt")
    if len(lines) != len(paths):
        print("synth: timing_units.txt and timing_groups.rpt disagree", file=sys.stderr)
        return 1
    for line, path in zip(lines, paths):
        name, count, failing, tns, wns = line.rsplit(maxsplit=4)
        timing[name.replace("\\", "")] = (int(count), int(failing), float(tns), float(wns), path)

    # Print cells, flops and timing per kept instance
    print(f"{'unit':34s} {'module':16s} {'cells':>9s} {'flops':>8s} {'macros':>6s} "
          f"{'endpoints':>9s} {'failing':>7s} {'wns ps':>9s} {'tns ps':>11s}")
    totals = Counter()
    macros = Counter()
    for path, module in units:
        kinds = Counter()
        for cell, count in stat[module].items():
            if cell not in stat:
                kinds[cell_kind(cell)] += count
                if cell_kind(cell) == "macro":
                    macros[cell] += count
        cells = sum(kinds.values())
        totals.update(kinds)
        count, failing, tns, wns, _ = timing.get(path, (0, 0, 0.0, float("nan"), None))
        print(f"{path[:34]:34s} {module.split('$')[0][:16]:16s} {cells:9d} {kinds['flop']:8d} {kinds['macro']:6d} "
              f"{count:9d} {failing:7d} {wns:9.1f} {tns:11.1f}")
    print(f"{'total':51s} {sum(totals.values()):9d} {totals['flop']:8d} {totals['macro']:6d}")
    print(f"latches {totals['latch']}, clock gates {totals['gate']}, "
          f"buffers added by repair_design {summary['buffers']}")

    # Print the macros by type
    print("macros by type: " + (", ".join(f"{cell} {count}" for cell, count in sorted(macros.items()))
                                or "none"))

    # Print the arrays left in flops
    arrays = [line.split() for line in (out / "flop_arrays.txt").read_text().splitlines()]
    for module, cell, shape, bits in arrays:
        if int(bits) > 4096:
            print(f"array in flops: {module} {cell.lstrip(chr(92))} {shape} ({bits} bits)")

    # Print the worst path of each unit
    print("worst path per unit (slack ps, startpoint -> endpoint)")
    for path, _ in units:
        if path in timing:
            slack, start, end = timing[path][4]
            print(f"{slack:9.1f}  {path}: {short(start, path)} -> {short(end, path)}")

    wns = float(summary["wns_ps"])
    print(f"clock period {summary['period_ps']} ps, worst setup slack {wns:.1f} ps, "
          f"total negative slack {float(summary['tns_ps']):.1f} ps")
    for stage in ("yosys", "sta"):
        seconds, gbytes = usage(out / f"{stage}.time")
        print(f"{stage}: {seconds / 60:.1f} min, peak memory {gbytes:.2f} GB")
    if wns < 0:
        print("synth: negative slack, see timing_groups.rpt and timing_paths.rpt")
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())

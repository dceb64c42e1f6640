#!/usr/bin/env python3
"""Summarize cell counts per unit and the timing result of make synth."""

import re
import sys
from pathlib import Path


def parse_cells(path):
    """Return {module: cell count} from a Yosys stat report."""
    counts = {}
    module = None
    for line in path.read_text().splitlines():
        match = re.match(r"^=== (\S+) ===", line)
        if match:
            module = match.group(1)
            continue
        match = re.match(r"^\s+(\d+)\s+\S+\s+cells$", line) or re.match(r"^\s+Number of cells:\s+(\d+)", line) or re.match(r"^\s+(\d+)\s+cells$", line)
        if match and module:
            counts[module] = int(match.group(1))
    return counts


def group(name):
    """Reduce a flop or port name to its register, without bit index or cell suffix."""
    name = re.sub(r"_reg(_\d+)?$", "", name.split("/")[0])
    return re.sub(r"\[\d+\]", "", name)


def parse_paths(path):
    """Return (slack, start, end, named nets) for each path of an OpenSTA full report."""
    paths = []
    for block in path.read_text().split("Startpoint: ")[1:]:
        start = block.split()[0]
        end = re.search(r"Endpoint: (\S+)", block)
        slack = re.search(r"^\s*(-?[\d.]+)\s+slack", block, re.MULTILINE)
        if not end or not slack:
            raise ValueError(f"unparsed timing path from {start}")
        nets = [n for n in re.findall(r"^\s*(\S+) \(net\)", block, re.MULTILINE) if not n.startswith("_")]
        paths.append((float(slack.group(1)), group(start), group(end.group(1)), nets))
    return paths


def main():
    out = Path(sys.argv[1])
    cells = parse_cells(out / "cells.txt")
    flat = parse_cells(out / "cells_flat.txt")
    summary = dict(line.split() for line in (out / "timing_summary.txt").read_text().splitlines())
    if not cells or not flat or "wns_ps" not in summary:
        print("synth: report incomplete", file=sys.stderr)
        return 1

    # Print cells per module, largest first
    print(f"{'module':60s} {'cells':>10s}")
    for module, count in sorted(cells.items(), key=lambda item: -item[1]):
        print(f"{module[:60]:60s} {count:10d}")
    total = max(flat.values())
    print(f"{'total (flat)':60s} {total:10d}")

    # Print the timing result against the clock
    wns = float(summary["wns_ps"])
    print(f"clock period {summary['period_ps']} ps, worst setup slack {wns:.1f} ps, "
          f"total negative slack {float(summary['tns_ps']):.1f} ps")

    # Print the worst path into each register
    print("worst path into each register (slack ps, startpoint -> endpoint, named nets between)")
    for slack, start, end, nets in parse_paths(out / "timing_groups.rpt")[:15]:
        between = ", ".join(dict.fromkeys(group(n) for n in nets if group(n) not in (start, end)))
        print(f"{slack:8.1f}  {start} -> {end}" + (f"  via {between}" if between else ""))

    if wns < 0:
        print("synth: negative slack, see timing_paths.rpt")
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())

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
        match = re.match(r"^\s+(\d+)\s+[\d.]+\s+cells$", line) or re.match(r"^\s+Number of cells:\s+(\d+)", line) or re.match(r"^\s+(\d+)\s+cells$", line)
        if match and module:
            counts[module] = int(match.group(1))
    return counts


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
    if wns < 0:
        print("synth: negative slack, see timing_paths.rpt")
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())

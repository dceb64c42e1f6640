#!/usr/bin/env python3
"""File list of olt_top with some units taken from their netlists."""

import argparse
import os


def own_files(unit):
    """Source files of a unit's file list, without the shared ones and the packages."""
    files = []
    with open(f"rtl/{unit}.f") as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith(("-f", "+")):
                continue
            if line.startswith("rtl/common/") or line.endswith("_pkg.sv"):
                continue
            files.append(line)
    return files


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", required=True, help="units replaced by their netlists")
    parser.add_argument("--netlists", required=True, help="folder with one folder of netlist per unit")
    parser.add_argument("--cells", nargs="+", required=True, help="cell and macro models")
    args = parser.parse_args()
    units = args.units.split()

    # Drop the RTL of every replaced unit
    dropped = set()
    for unit in units:
        dropped.update(own_files(unit))
    lines = []
    with open("rtl/olt.f") as handle:
        for line in handle:
            line = line.strip()
            if line and line not in dropped:
                lines.append(line)

    # Add the netlists and the models
    for unit in units:
        netlist = os.path.join(args.netlists, unit, f"{unit}.v")
        if not os.path.exists(netlist):
            raise SystemExit(f"gates_filelist: no netlist {netlist}")
        lines.append(netlist)
    lines += args.cells
    print("\n".join(lines))


if __name__ == "__main__":
    main()

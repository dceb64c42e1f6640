#!/usr/bin/env python3
"""File list of olt_top with some units, or the whole top, taken from their netlists."""

import argparse
import os
import re
import sys

# Width of olt_merge_probe_t: valid, channel and sample count
PROBE_BITS = 1 + 7 + 64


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


def design_files():
    """Every line of the design's file list, with the shared list expanded."""
    lines = []
    with open("rtl/olt.f") as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("-f "):
                with open(line[3:].strip()) as shared:
                    lines += [entry.strip() for entry in shared if entry.strip()]
            elif line:
                lines.append(line)
    return lines


def write_probe(netlist, path):
    """Assignment of the merge probe from the bits that the netlist of olt_ctx_shared keeps."""
    bits = set()
    module = ""
    with open(netlist) as handle:
        for line in handle:
            found = re.match(r"\s*module\s+(\S+)", line)
            if found:
                module = found.group(1)
                continue
            if not module.startswith("\\olt_ctx_shared$"):
                continue
            found = re.match(r"\s*(?:wire|reg)\s+\\merge_probe\[(\d+)\]\s*;", line)
            if found:
                bits.add(int(found.group(1)))
    missing = sorted(set(range(PROBE_BITS)) - bits)
    if missing:
        raise SystemExit(f"gates_filelist: {netlist} lacks merge_probe bits {missing[:8]}")
    terms = [f"u_dut.u_ctx.u_shared.\\merge_probe[{bit}] " for bit in reversed(range(PROBE_BITS))]
    with open(path, "w") as handle:
        handle.write("// Merge probe bits kept in the netlist of olt_ctx_shared, written by dv/gates/gates_filelist.py\n")
        handle.write("assign merge_probe = {\n  " + ",\n  ".join(terms) + "\n};\n")
    print(f"gates_filelist: {PROBE_BITS} merge probe bits found", file=sys.stderr)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", required=True, help="units replaced by their netlists, or olt_top alone")
    parser.add_argument("--netlists", required=True, help="folder with one folder of netlist per unit")
    parser.add_argument("--cells", nargs="+", required=True, help="cell and macro models")
    parser.add_argument("--probe", help="include file for the merge probe of a netlist of olt_top")
    args = parser.parse_args()
    units = args.units.split()

    # Keep only the packages and include folders for a netlist of the whole top
    if "olt_top" in units:
        if len(units) != 1:
            raise SystemExit("gates_filelist: olt_top replaces every unit and goes alone")
        lines = [line for line in design_files() if line.startswith("+") or line.endswith("_pkg.sv")]
        netlist = os.path.join(args.netlists, "olt_top", "olt_top.v")
        if not os.path.exists(netlist):
            raise SystemExit(f"gates_filelist: no netlist {netlist}")
        if not args.probe:
            raise SystemExit("gates_filelist: a netlist of olt_top needs --probe")
        write_probe(netlist, args.probe)
        lines.append(f"+incdir+{os.path.dirname(args.probe)}")
        print("\n".join(lines + [netlist] + args.cells))
        return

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

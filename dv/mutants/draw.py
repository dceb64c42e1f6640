#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to the mutant table."""

import argparse
import random
import re
import subprocess
import sys
from pathlib import Path

from table import FIELDS, read_table, write_table

ROOT = Path(__file__).resolve().parents[2]

# Units as RTL folders; the platform unit draws from one pool of its three folders
UNIT_DIRS = {
    "track": ["rtl/track"],
    "loop": ["rtl/loop"],
    "dma": ["rtl/dma"],
    "dfe": ["rtl/dfe"],
    "acq": ["rtl/acq"],
    "platform": ["rtl/regs", "rtl/time", "rtl/codemem"],
}

# Fault operators, tried in a seeded order per line
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("true_to_false", r"1'b1", "1'b0"),
    ("false_to_true", r"1'b0", "1'b1"),
    ("ge_to_gt", r">=", ">"),
    ("gt_to_ge", r"(?<= )>(?=[ (\w])", ">="),
    ("le_to_lt", r"(?<= )<=(?= )", "<"),
    ("lt_to_le", r"(?<= )<(?= )", "<="),
    ("drop_not", r"!(?=[\w(])", ""),
    ("plus_to_minus", r"(?<= )\+(?= )", "-"),
    ("minus_to_plus", r"(?<= )-(?= )", "+"),
    ("bit_and_to_or", r"(?<= )&(?= )", "|"),
    ("bit_or_to_and", r"(?<= )\|(?= )", "&"),
    ("xor_to_or", r"(?<= )\^(?= )", "|"),
]

CONTROL = re.compile(
    r"\b(if|else|case|state\w*|\w*valid\w*|\w*ready\w*|\w*busy\w*|\w*arm\w*|go|\w*_en|we\w*|\w*req\w*|"
    r"\w*grant\w*|\w*full\w*|\w*empty\w*|\w*done\w*|\w*last\w*|start\w*|stop\w*|\w*flush\w*|\w*halt\w*|"
    r"\w*accept\w*|\w*drop\w*|\w*alloc\w*|\w*pop\w*|\w*push\w*|\w*take\w*|\w*release\w*|\w*abandon\w*)\b"
    r"|<?=\s*1'b[01]\s*;")

SKIP_START = ("`", "import", "localparam", "parameter", "input", "output", "inout", "logic", "wire", "reg",
              "typedef", "module", "endmodule", "package", "endpackage", "function", "endfunction",
              "assert", "assume", "cover", "property", "endproperty", "generate", "endgenerate",
              "genvar", "int ", "bit ", "olt_", "initial", "final")


def candidate_lines(dirs):
    """Return (file, number, text) of synthesized lines that carry logic."""
    lines = []
    for folder in dirs:
        for path in sorted((ROOT / folder).glob("*.sv")):
            depth = 0
            skipping = False
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                body = text.split("//")[0]
                stripped = body.strip()

                # Skip the continuation lines of assertion macros and simulation-only blocks
                if depth > 0:
                    depth += body.count("(") - body.count(")")
                    continue
                if stripped.startswith(("`ifndef SYNTHESIS", "`ifdef VERILATOR", "// pragma translate_off")):
                    skipping = True
                if skipping:
                    if stripped.startswith(("`endif", "`else")) or "translate_on" in text:
                        skipping = False
                    continue
                if stripped.startswith("`OLT_") or re.match(r"\w+\s*:\s*(assert|assume|cover)\b", stripped):
                    depth = body.count("(") - body.count(")")
                    continue

                if not stripped or stripped.startswith(SKIP_START):
                    continue
                if "$" in body or "/*" in body or re.search(r"if \(!?rst_ni\)", body):
                    continue
                lines.append((path.relative_to(ROOT).as_posix(), number, text))
    return lines


def shuffled(lines, seed):
    """Shuffle with shuf so a draw can be repeated from its seed."""
    data = "\n".join(f"{f}\t{n}" for f, n, _ in lines) + "\n"
    result = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes {seed})"],
        input=data, capture_output=True, text=True, check=True)
    index = {(f, n): t for f, n, t in lines}
    return [(f, int(n), index[(f, int(n))]) for f, n in (row.split("\t") for row in result.stdout.split("\n") if row)]


def assignment_end(code):
    """Return where the right-hand side starts, so an assignment's <= is never mutated."""
    match = re.match(r"\s*(assign\s+)?[\w.\[\]:+\-' ]+?\s*<?=(?!=)", code)
    return match.end() if match else 0


def mutate(text, rng):
    """Apply the first matching operator in a seeded order, or return None."""
    code, sep, comment = text.partition("//")
    start = assignment_end(code)
    for name, pattern, replacement in rng.sample(OPERATORS, len(OPERATORS)):
        match = re.compile(pattern).search(code, start)
        if match:
            new_code = code[:match.start()] + replacement + code[match.end():]
            return name, new_code + sep + comment
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True, choices=sorted(UNIT_DIRS))
    parser.add_argument("--control", type=int, required=True, help="faults to draw on control lines")
    parser.add_argument("--data", type=int, required=True, help="faults to draw on data lines")
    parser.add_argument("--test", required=True, help="make target that must catch the faults")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rows = read_table()
    taken = {(r["file"], int(r["line"])) for r in rows}
    next_id = 1 + max((int(r["id"]) for r in rows), default=0)
    rng = random.Random(args.seed)

    lines = candidate_lines(UNIT_DIRS[args.unit])
    if not lines:
        print(f"draw: no lines in {UNIT_DIRS[args.unit]}", file=sys.stderr)
        return 1
    print(f"draw: {args.unit}, {len(lines)} candidate lines, seed {args.seed}", flush=True)

    # Walk the shuffled lines and take the first ones of each class that an operator changes
    wanted = {"control": args.control, "data": args.data}
    added = []
    for file, number, text in shuffled(lines, args.seed):
        if (file, number) in taken:
            continue
        kind = "control" if CONTROL.search(text.split("//")[0]) else "data"
        if wanted[kind] == 0:
            continue
        result = mutate(text, rng)
        if result is None:
            continue
        operator, new = result
        added.append({"id": next_id, "unit": args.unit, "file": file, "line": number, "class": kind,
                      "operator": operator, "old": text.strip(), "new": new.strip(), "test": args.test,
                      "seed": args.seed})
        next_id += 1
        wanted[kind] -= 1
        if not any(wanted.values()):
            break

    if any(wanted.values()):
        print(f"draw: not enough lines, short by {wanted}", file=sys.stderr)
        return 1

    write_table(rows + added)
    for row in added:
        print(f"draw: {row['id']:3d} {row['class']:7s} {row['operator']:13s} {row['file']}:{row['line']}")
        print(f"        {row['old']}")
        print(f"     -> {row['new']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to the mutant table."""

import argparse
import csv
import random
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("table.csv")
FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test"]

# Fault operators, tried in a seeded order per line
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("true_to_false", r"1'b1", "1'b0"),
    ("false_to_true", r"1'b0", "1'b1"),
    ("ge_to_gt", r">=", ">"),
    ("le_to_lt", r"(?<=[\w)\]] )<=(?= [\w(])", "<"),
    ("drop_not", r"!(?=[\w(])", ""),
    ("plus_to_minus", r"(?<= )\+(?= )", "-"),
    ("minus_to_plus", r"(?<= )-(?= )", "+"),
    ("shift_arith", r">>>", ">>"),
    ("bit_and_to_or", r"(?<= )&(?= )", "|"),
    ("bit_or_to_and", r"(?<= )\|(?= )", "&"),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|busy|arm|go|en|we|req|grant|full|empty|done|last|start|stop)\b|_en\b|_q\s*<=\s*1'b")


def candidate_lines(unit_dir):
    """Return (file, number, text) of lines that carry logic."""
    lines = []
    for path in sorted(unit_dir.glob("*.sv")):
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            body = text.split("//")[0]
            stripped = body.strip()
            if not stripped or stripped.startswith(("`", "import", "localparam", "parameter", "input", "output", "logic", "typedef", "module", "endmodule", "assert", "cover")):
                continue
            if "OLT_ASSERT" in body or "$" in body:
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


def mutate(text, rng):
    """Apply the first matching operator in a seeded order, or return None."""
    code, sep, comment = text.partition("//")
    for name, pattern, replacement in rng.sample(OPERATORS, len(OPERATORS)):
        match = re.search(pattern, code)
        if match:
            new_code = code[:match.start()] + replacement + code[match.end():]
            return name, new_code + sep + comment
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True, help="RTL folder under rtl/, e.g. loop")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", required=True, help="make target that must catch the faults")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rows = list(csv.DictReader(TABLE.open())) if TABLE.exists() else []
    taken = {(r["file"], r["line"]) for r in rows}
    next_id = 1 + max((int(r["id"]) for r in rows), default=0)
    rng = random.Random(args.seed)

    # Draw control and data lines in equal shares
    lines = candidate_lines(ROOT / "rtl" / args.unit)
    if not lines:
        print(f"draw: no lines in rtl/{args.unit}", file=sys.stderr)
        return 1
    wanted = {"control": (args.count + 1) // 2, "data": args.count // 2}
    added = []
    for file, number, text in shuffled(lines, args.seed):
        if (file, str(number)) in taken:
            continue
        kind = "control" if CONTROL.search(text.split("//")[0]) else "data"
        if wanted[kind] == 0:
            continue
        result = mutate(text, rng)
        if result is None:
            continue
        _, new = result
        added.append({"id": next_id, "unit": args.unit, "file": file, "line": number, "class": kind,
                      "old": text.strip(), "new": new.strip(), "test": args.test})
        next_id += 1
        wanted[kind] -= 1
        if not any(wanted.values()):
            break

    # Fill a short class from the other one
    for file, number, text in shuffled(lines, args.seed + 1):
        if len(added) >= args.count:
            break
        if (file, str(number)) in taken or any(a["file"] == file and a["line"] == number for a in added):
            continue
        result = mutate(text, rng)
        if result is None:
            continue
        kind = "control" if CONTROL.search(text.split("//")[0]) else "data"
        added.append({"id": next_id, "unit": args.unit, "file": file, "line": number, "class": kind,
                      "old": text.strip(), "new": result[1].strip(), "test": args.test})
        next_id += 1

    write_header = not TABLE.exists()
    with TABLE.open("a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        if write_header:
            writer.writeheader()
        for row in added:
            writer.writerow(row)
            print(f"draw: {row['id']:3d} {row['class']:7s} {row['file']}:{row['line']}  {row['old']}  ->  {row['new']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

"""Read and write the mutant table, whose leading comment lines say what it holds, and move its rows."""

import argparse
import csv
import io
from pathlib import Path

TABLE = Path(__file__).with_name("table.csv")
WAIVERS = Path(__file__).with_name("waivers.csv")
KNOWN = Path(__file__).with_name("known.csv")
EQUIVALENT = Path(__file__).with_name("equivalent.csv")
FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "seed"]
NOTE = [
    "# Deliberate test bugs: every row is a one-line fault that dv/mutants/run.py applies to a copy of",
    "# the tree to check that the named test catches it. None of these edits belongs in the RTL.",
]


def _rows(path):
    """Return the CSV rows of a file, skipping its comment lines."""
    if not path.exists():
        return []
    text = "".join(line for line in path.read_text().splitlines(keepends=True) if not line.startswith("#"))
    return list(csv.DictReader(io.StringIO(text)))


def read_table():
    return _rows(TABLE)


def read_waivers():
    return {row["id"]: row["reason"] for row in _rows(WAIVERS)}


def read_equivalent():
    """Mutants proved equivalent by eqy, with the reason the proof holds."""
    return {row["id"]: row["proof"] for row in _rows(EQUIVALENT)}


def read_known():
    """Survivors that are listed as known issues until their test exists."""
    return {row["id"]: row["reason"] for row in _rows(KNOWN)}


def write_table(rows):
    """Write the whole table, note first."""
    with TABLE.open("w", newline="") as handle:
        handle.write("\n".join(NOTE) + "\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow({field: row[field] for field in FIELDS})


def relocate(rows, root, window):
    """Find each row's old text near its line; return (row, new line or None, note) for every row."""
    found = []
    for row in rows:
        path = Path(root) / row["file"]
        if not path.exists():
            found.append((row, None, "file gone"))
            continue
        lines = [line.strip() for line in path.read_text().splitlines()]
        number = int(row["line"])
        if number <= len(lines) and lines[number - 1] == row["old"]:
            found.append((row, number, "in place"))
            continue
        matches = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
        near = [match for match in matches if abs(match - number) <= window]
        if len(near) == 1:
            found.append((row, near[0], f"moved by {near[0] - number:+d}"))
        elif near:
            found.append((row, None, "ambiguous, old text on lines " + ", ".join(str(m) for m in near)))
        elif matches:
            found.append((row, None, f"gone within {window} lines, old text on lines "
                          + ", ".join(str(m) for m in matches)))
        else:
            found.append((row, None, "gone"))
    return found


def main():
    parser = argparse.ArgumentParser(description="Move mutant rows to the lines their old text moved to")
    parser.add_argument("--window", type=int, default=150, help="lines searched on each side of a row's line")
    parser.add_argument("--write", action="store_true", help="write the moved line numbers into table.csv")
    args = parser.parse_args()

    # Report every row that is not in place
    rows = read_table()
    moved = 0
    unresolved = 0
    for row, number, note in relocate(rows, TABLE.parents[2], args.window):
        if note == "in place":
            continue
        print(f"table: row {row['id']} {row['file']}:{row['line']} {note}")
        if number is None:
            unresolved += 1
        else:
            row["line"] = str(number)
            moved += 1
    print(f"table: {len(rows)} rows, {moved} moved, {unresolved} gone or ambiguous")

    # Write the moved rows only; a gone or ambiguous row is left for a decision
    if args.write and moved:
        write_table(rows)
        print("table: table.csv written")
    return 1 if unresolved else 0


if __name__ == "__main__":
    raise SystemExit(main())

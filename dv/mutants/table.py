"""Read and write the mutant table, whose leading comment lines say what it holds."""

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

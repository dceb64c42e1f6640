#!/usr/bin/env python3
"""Share the 30 mutants among the units by their RTL line counts."""

import re
import sys
from pathlib import Path

from draw import UNIT_DIRS

ROOT = Path(__file__).resolve().parents[2]
TOTAL = 30


def logic_lines(dirs):
    """Count the lines of a unit's RTL that are neither blank nor comment."""
    count = 0
    for folder in dirs:
        for path in (ROOT / folder).glob("*.sv"):
            count += sum(1 for line in path.read_text().splitlines()
                         if line.strip() and not re.match(r"\s*//", line))
    return count


def main():
    counts = {unit: logic_lines(dirs) for unit, dirs in UNIT_DIRS.items()}
    total = sum(counts.values())

    # Give each unit the floor of its exact share, then the largest remainders one more
    exact = {unit: TOTAL * count / total for unit, count in counts.items()}
    shares = {unit: int(value) for unit, value in exact.items()}
    for unit in sorted(exact, key=lambda u: exact[u] - shares[u], reverse=True)[:TOTAL - sum(shares.values())]:
        shares[unit] += 1

    # Split each share in halves, giving the odd one to control and data in turn, largest unit first
    split = {}
    extra_to_control = True
    for unit in sorted(shares, key=lambda u: -shares[u]):
        half = shares[unit] // 2
        if shares[unit] % 2:
            split[unit] = (half + 1, half) if extra_to_control else (half, half + 1)
            extra_to_control = not extra_to_control
        else:
            split[unit] = (half, half)

    print(f"{'unit':10} {'lines':>6} {'exact':>6} {'share':>6} {'control':>8} {'data':>5}")
    for unit in sorted(shares, key=lambda u: -shares[u]):
        print(f"{unit:10} {counts[unit]:6d} {exact[unit]:6.2f} {shares[unit]:6d} {split[unit][0]:8d} {split[unit][1]:5d}")
    print(f"{'total':10} {total:6d} {TOTAL:6.2f} {sum(shares.values()):6d} "
          f"{sum(c for c, _ in split.values()):8d} {sum(d for _, d in split.values()):5d}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

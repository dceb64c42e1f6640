#!/usr/bin/env python3
"""Correlator SNR loss of adapting notch sections, from the model's front end."""

import argparse
import subprocess
import sys

import numpy as np
from scipy import stats

SETTLE_DUMPS = 20
BLOCK = 100
FIELDS = 9
BOTH = "0:0x066666,1:0xf9999a"

# Name, sections under test, reference path and CW offset. Both sections start at +1 MHz and -1 MHz, and with one
# CW the reference is section 0 alone from the same phase, so the loss is the cost of the spare section.
CASES = [
    ("section 0 from 0 MHz", "0:0x000000", "bypass", None),
    ("section 0 from +10 MHz", "0:0x400000", "bypass", None),
    ("both sections, no CW", BOTH, "bypass", None),
    ("both sections, CW at +2.3 MHz", BOTH, "0:0x066666", 2.3e6),
]


def snr(prompts):
    """Coherent SNR of 1 ms prompts: the mean's power over the variance about it."""
    mean = prompts.mean()
    noise = np.mean(np.abs(prompts - mean) ** 2)
    return np.abs(mean) ** 2 / noise


def megahertz(phases):
    """Signed notch frequencies in MHz of 24-bit phases."""
    return np.where(phases >= 1 << 23, phases - (1 << 24), phases) * 40.0 / (1 << 24)


def run_case(args, name, test, reference, tone):
    """Run one case and print its loss; False when it could not be measured."""
    command = [args.tool, "--seed", str(args.seed), "--dumps", str(args.dumps), "--cn0", str(args.cn0),
               "--test", test, "--reference", reference]
    if tone is not None:
        command += ["--tone", str(tone)]
    print(f"notch_loss: {name}: running {' '.join(command)}", flush=True)
    run = subprocess.run(command, capture_output=True, text=True)
    if run.returncode != 0:
        print(f"notch_loss: FAIL, tool exit {run.returncode}: {run.stderr.strip()}")
        return False
    rows = [line.split() for line in run.stdout.splitlines() if line and not line.startswith("#")]
    if len(rows) != args.dumps or any(len(row) != FIELDS for row in rows):
        print(f"notch_loss: FAIL, {len(rows)} rows parsed, expected {args.dumps} of {FIELDS} fields")
        return False
    values = np.array([[float(field) for field in row[1:]] for row in rows])[SETTLE_DUMPS:]
    if len(values) < 2 * BLOCK:
        print(f"notch_loss: FAIL, {len(values)} dumps after settling, at least {2 * BLOCK} needed")
        return False
    bypass = values[:, 0] + 1j * values[:, 1]
    base = values[:, 2] + 1j * values[:, 3]
    notch = values[:, 4] + 1j * values[:, 5]

    # Take the loss per block of dumps, paired on the same noise, then its mean and 95 % interval
    blocks = len(notch) // BLOCK
    losses = []
    for k in range(blocks):
        part = slice(k * BLOCK, (k + 1) * BLOCK)
        losses.append(10 * np.log10(snr(base[part]) / snr(notch[part])))
    losses = np.array(losses)
    mean = losses.mean()
    half = stats.t.ppf(0.975, blocks - 1) * losses.std(ddof=1) / np.sqrt(blocks)

    # Report the SNR of every path and the range of every adapting section
    print(f"notch_loss: {name}: {len(notch)} dumps, SNR {10 * np.log10(snr(bypass)):.2f} dB bypassed, "
          f"{10 * np.log10(snr(base)):.2f} dB on the reference ({reference}), "
          f"{10 * np.log10(snr(notch)):.2f} dB under test")
    for section in sorted({int(item.split(":")[0]) for item in test.split(",")}):
        frequency = megahertz(values[:, 6 + section].astype(np.int64))
        print(f"notch_loss: {name}: section {section} from {frequency.min():+.3f} to {frequency.max():+.3f} MHz, "
              f"median {np.median(frequency):+.3f} MHz")
    print(f"notch_loss: {name}: loss {mean:.3f} dB +- {half:.3f} dB against {reference} (95 %, {blocks} blocks "
          f"of {BLOCK} dumps)")
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tool", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--dumps", type=int, default=1020)
    parser.add_argument("--cn0", type=float, default=45.0)
    args = parser.parse_args()

    failures = 0
    for name, test, reference, tone in CASES:
        if not run_case(args, name, test, reference, tone):
            failures += 1
    print(f"notch_loss: {failures} failure(s)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

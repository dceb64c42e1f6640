#!/usr/bin/env python3
"""Correlator SNR loss of an adapting notch section with no tone, from the model's front end."""

import argparse
import subprocess
import sys

import numpy as np
from scipy import stats

SETTLE_DUMPS = 20
BLOCK = 100

# Section and starting phase: the reset phase (0 Hz) and +10 MHz (0x400000)
CASES = [(0, 0), (0, 0x400000)]


def snr(prompts):
    """Coherent SNR of 1 ms prompts: the mean's power over the variance about it."""
    mean = prompts.mean()
    noise = np.mean(np.abs(prompts - mean) ** 2)
    return np.abs(mean) ** 2 / noise


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tool", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--dumps", type=int, default=1020)
    parser.add_argument("--cn0", type=float, default=45.0)
    args = parser.parse_args()

    failures = 0
    for section, start in CASES:
        # Prompts of both paths from the model's front end
        command = [args.tool, "--seed", str(args.seed), "--dumps", str(args.dumps), "--cn0",
                   str(args.cn0), "--section", str(section), "--phase", hex(start)]
        print(f"notch_loss: running {' '.join(command)}", flush=True)
        run = subprocess.run(command, capture_output=True, text=True)
        if run.returncode != 0:
            print(f"notch_loss: FAIL, tool exit {run.returncode}: {run.stderr.strip()}")
            failures += 1
            continue
        rows = [line.split() for line in run.stdout.splitlines() if line and not line.startswith("#")]
        if len(rows) != args.dumps or any(len(row) != 6 for row in rows):
            print(f"notch_loss: FAIL, {len(rows)} rows parsed, expected {args.dumps} of 6 fields")
            failures += 1
            continue
        values = np.array([[float(field) for field in row[1:]] for row in rows])
        bypass = values[SETTLE_DUMPS:, 0] + 1j * values[SETTLE_DUMPS:, 1]
        notch = values[SETTLE_DUMPS:, 2] + 1j * values[SETTLE_DUMPS:, 3]
        phase = values[SETTLE_DUMPS:, 4].astype(np.int64)
        if len(bypass) < 2 * BLOCK:
            print(f"notch_loss: FAIL, {len(bypass)} dumps after settling, at least {2 * BLOCK} needed")
            failures += 1
            continue

        # Loss per block of dumps, paired on the same noise, then its mean and 95 % interval
        blocks = len(bypass) // BLOCK
        losses = []
        for k in range(blocks):
            part = slice(k * BLOCK, (k + 1) * BLOCK)
            losses.append(10 * np.log10(snr(bypass[part]) / snr(notch[part])))
        losses = np.array(losses)
        mean = losses.mean()
        half = stats.t.ppf(0.975, blocks - 1) * losses.std(ddof=1) / np.sqrt(blocks)
        signed = np.where(phase >= 1 << 23, phase - (1 << 24), phase) * 40e6 / (1 << 24)
        whole_bypass = 10 * np.log10(snr(bypass))
        whole_notch = 10 * np.log10(snr(notch))
        section = f"{section} from {start * 40e6 / (1 << 24) / 1e6:.0f} MHz"
        print(f"notch_loss: section {section}: {len(bypass)} dumps, SNR {whole_bypass:.2f} dB bypassed, "
              f"{whole_notch:.2f} dB with the notch adapting")
        print(f"notch_loss: section {section}: notch frequency from {signed.min() / 1e6:+.3f} to "
              f"{signed.max() / 1e6:+.3f} MHz, median {np.median(signed) / 1e6:+.3f} MHz")
        print(f"notch_loss: section {section}: loss {mean:.3f} dB +- {half:.3f} dB (95 %, {blocks} blocks "
              f"of {BLOCK} dumps)")
    print(f"notch_loss: {failures} failure(s)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Notch response check: converged RTL coefficients against the figures of the specification."""

import argparse
import os
import subprocess
import sys

import numpy as np
from scipy import signal

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_dfe_test import Case  # noqa: E402

SAMPLE_RATE = 40e6
TONE = 2.3e6
AMPLITUDE = 3.0
SIGMA = 1.5
RHO_SHIFT = 5
STEP = 64
FIRST_READ = 48000
READ_SPACING = 1000
NUM_READS = 16
OFFSET = 1e6

# Two-tone cases at the ends of the stated spacings, the weaker tone farther from its start
TWO_TONE_CASES = [(6e6, (3.0, 1.5)), (1e6, (1.5, 3.0))]
TWO_TONE_STARTS = (0x066666, 0xF9999A)
TWO_TONE_FIRST_READ = 320000

# Limits stated in the specification
MEDIAN_DEPTH_DB = 30.0
MIN_DEPTH_DB = 20.0
SIDE_LIMIT_DB = 1.0
FREQ_LIMIT_HZ = 5e3


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def run_section(section, simulator, build, seed):
    base = 0x20 + 0x10 * section
    case = Case(f"notch_check{section}", seed)
    case.tones = [(AMPLITUDE, TONE)]
    case.sigma = SIGMA
    case.write(base + 0x4, STEP)
    case.write(base + 0x8, 0)
    case.write(base, (RHO_SHIFT << 8) | 3)
    case.samples(FIRST_READ)
    for read in range(NUM_READS):
        case.commands.append(f"R {0x300 + base + 0xC:x}")
        case.commands.append(f"R {0x300 + base + 0x8:x}")
        if read < NUM_READS - 1:
            case.samples(READ_SPACING)
    reads = run_case(case, simulator, build)
    if reads is None:
        return False
    if len(reads) != 2 * NUM_READS:
        print(f"  section {section}: FAIL, {len(reads)} reads, expected {2 * NUM_READS}")
        return False

    rho = 1 - 2.0 ** -RHO_SHIFT
    freqs = np.array([TONE - OFFSET, TONE, TONE + OFFSET])
    depths, sides, tracked = [], [], []
    for k in range(NUM_READS):
        coef = int(reads[2 * k][1], 16)
        phase = int(reads[2 * k + 1][1], 16)
        zero = complex(signed(coef & 0xFFFF, 16), signed(coef >> 16, 16)) / 32768
        _, response = signal.freqz([1, -zero], [1, -rho * zero], worN=freqs, fs=SAMPLE_RATE)
        gain = 20 * np.log10(np.abs(response))
        depths.append(-gain[1])
        sides.extend([gain[0], gain[2]])
        tracked.append(signed(phase, 24) * SAMPLE_RATE / 2 ** 24)
    median_depth = float(np.median(depths))
    median_freq = float(np.median(tracked))
    print(f"  section {section}: depth at tone median {median_depth:.1f} dB, "
          f"min {min(depths):.1f} dB; response at +/-1 MHz {min(sides):+.2f} to "
          f"{max(sides):+.2f} dB; tracked {median_freq / 1e6:.4f} MHz")
    ok = True
    if median_depth < MEDIAN_DEPTH_DB:
        print(f"  section {section}: FAIL, median depth below {MEDIAN_DEPTH_DB} dB")
        ok = False
    if min(depths) < MIN_DEPTH_DB:
        print(f"  section {section}: FAIL, a depth below {MIN_DEPTH_DB} dB")
        ok = False
    if max(abs(s) for s in sides) > SIDE_LIMIT_DB:
        print(f"  section {section}: FAIL, response at +/-1 MHz beyond {SIDE_LIMIT_DB} dB")
        ok = False
    if abs(median_freq - TONE) > FREQ_LIMIT_HZ:
        print(f"  section {section}: FAIL, tracked frequency off by more than {FREQ_LIMIT_HZ} Hz")
        ok = False
    if ok:
        print(f"  section {section}: PASS")
    return ok


def run_case(case, simulator, build):
    """Run a command list on the testbench and return its register reads, or None."""
    commands = os.path.join(build, f"{case.name}.cmd")
    results = os.path.join(build, f"{case.name}.out")
    with open(commands, "w") as handle:
        handle.write("\n".join(case.commands) + "\n")
    proc = subprocess.run([simulator, commands, results], capture_output=True, text=True,
                          timeout=600)
    if proc.returncode != 0 or proc.stdout.strip() or proc.stderr.strip():
        print((proc.stdout + proc.stderr).strip())
        print(f"  {case.name}: FAIL (testbench exit {proc.returncode})")
        return None
    with open(results) as handle:
        reads = [line.split() for line in handle if line.startswith("R")]
    if any(r[2] != "0" for r in reads):
        print(f"  {case.name}: FAIL, a refused read")
        return None
    return reads


def depth_db(coef, hz):
    zero = complex(signed(coef & 0xFFFF, 16), signed(coef >> 16, 16)) / 32768
    rho = 1 - 2.0 ** -RHO_SHIFT
    _, response = signal.freqz([1, -zero], [1, -rho * zero], worN=[hz], fs=SAMPLE_RATE)
    return -20 * np.log10(np.abs(response[0]))


def run_two_tone(spacing, amplitudes, simulator, build, seed):
    """Two-tone case of the specification with both sections adapting from +1 MHz and -1 MHz."""
    tones = [TONE, TONE - spacing]
    case = Case(f"notch_two_tone_{int(spacing / 1e5)}", seed)
    case.tones = list(zip(amplitudes, tones))
    case.sigma = SIGMA
    case.nearest = True
    for section, start in enumerate(TWO_TONE_STARTS):
        base = 0x20 + 0x10 * section
        case.write(base + 0x4, STEP)
        case.write(base + 0x8, start)
    for section in range(2):
        case.write(0x20 + 0x10 * section, (RHO_SHIFT << 8) | 3)
    case.samples(TWO_TONE_FIRST_READ)
    for read in range(NUM_READS):
        for offset in (0x2C, 0x28, 0x3C, 0x38):
            case.commands.append(f"R {0x300 + offset:x}")
        if read < NUM_READS - 1:
            case.samples(READ_SPACING)
    reads = run_case(case, simulator, build)
    if reads is None:
        return False
    if len(reads) != 4 * NUM_READS:
        print(f"  {case.name}: FAIL, {len(reads)} reads")
        return False

    # Median tracked frequency of each section and the cascade depth at each tone
    tracked = []
    depths = [[], []]
    for section in range(2):
        phases = [signed(int(reads[4 * k + 2 * section + 1][1], 16), 24) * SAMPLE_RATE / 2**24
                  for k in range(NUM_READS)]
        tracked.append(float(np.median(phases)))
    for k in range(NUM_READS):
        coefs = [int(reads[4 * k + 2 * section][1], 16) for section in range(2)]
        for t, hz in enumerate(tones):
            depths[t].append(depth_db(coefs[0], hz) + depth_db(coefs[1], hz))
    held = [int(np.argmin([abs(f - hz) for hz in tones])) for f in tracked]
    errors = [abs(tracked[k] - tones[held[k]]) for k in range(2)]
    medians = [float(np.median(d)) for d in depths]
    print(f"  {case.name}: sections at {tracked[0] / 1e6:+.4f} and {tracked[1] / 1e6:+.4f} MHz; "
          f"cascade depth medians {medians[0]:.1f} and {medians[1]:.1f} dB, min "
          f"{min(min(d) for d in depths):.1f} dB")
    ok = True
    if held[0] == held[1] or max(errors) > FREQ_LIMIT_HZ:
        print(f"  {case.name}: FAIL, the sections are not each within {FREQ_LIMIT_HZ} Hz of a "
              "different tone")
        ok = False
    if min(medians) < MEDIAN_DEPTH_DB:
        print(f"  {case.name}: FAIL, median cascade depth below {MEDIAN_DEPTH_DB} dB")
        ok = False
    if min(min(d) for d in depths) < MIN_DEPTH_DB:
        print(f"  {case.name}: FAIL, a cascade depth below {MIN_DEPTH_DB} dB")
        ok = False
    if ok:
        print(f"  {case.name}: PASS")
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    ok = True
    for section in range(2):
        print(f"dfe_notch_check: section {section}, CW {TONE / 1e6} MHz, seed {args.seed + section}")
        ok = run_section(section, args.sim, args.build, args.seed + section) and ok
    for spacing, amplitudes in TWO_TONE_CASES:
        print(f"dfe_notch_check: two CWs {spacing / 1e6} MHz apart, amplitudes {amplitudes}, "
              f"seed {args.seed}")
        ok = run_two_tone(spacing, amplitudes, args.sim, args.build, args.seed) and ok
    if not ok:
        print("dfe_notch_check: FAILED")
        sys.exit(1)
    print("dfe_notch_check: passed")


if __name__ == "__main__":
    main()

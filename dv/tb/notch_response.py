#!/usr/bin/env python3
"""Notch response of top-level coefficient readings against the specification's limits."""

import argparse
from collections import defaultdict
import sys

import numpy as np
from scipy import signal

SAMPLE_RATE = 40e6
OFFSET = 1e6

# Limits of a converged section
MEDIAN_DEPTH_DB = 30.0
MIN_DEPTH_DB = 20.0
SIDE_LIMIT_DB = 1.0
FREQ_LIMIT_HZ = 5e3
READS = 16


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def section_list(text):
    sections = []
    for item in text.split(","):
        band, section = item.split(":")
        sections.append((int(band), int(section)))
    return sorted(sections)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("readings")
    parser.add_argument("--sections", type=section_list, default=[(0, 0), (0, 1), (1, 0), (1, 1)],
                        help="band:section pairs that must have readings, comma separated")
    parser.add_argument("--two-cw", action="store_true",
                        help="a second CW is present, so the tracked frequency is reported but not held to the "
                             "limit stated for one CW")
    args = parser.parse_args()

    # Group the readings by band and section
    groups = defaultdict(list)
    with open(args.readings) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != 7:
                sys.exit(f"notch_response: line {number} cannot be parsed: {line.strip()}")
            band, section, _, rho_shift = (int(field) for field in fields[:4])
            coef, phase, tone = int(fields[4], 16), int(fields[5], 16), float(fields[6])
            groups[(band, section)].append((rho_shift, coef, phase, tone))
    if sorted(groups) != args.sections:
        sys.exit(f"notch_response: readings of {sorted(groups)}, expected {args.sections}")

    ok = True
    for (band, section), reads in sorted(groups.items()):
        if len(reads) != READS:
            print(f"band {band} section {section}: FAIL, {len(reads)} readings, expected {READS}")
            ok = False
            continue

        # Response of each coefficient at the tone and 1 MHz either side
        depths, sides, tracked = [], [], []
        tone = reads[0][3]
        freqs = np.array([tone - OFFSET, tone, tone + OFFSET])
        for rho_shift, coef, phase, _ in reads:
            rho = 1 - 2.0 ** -rho_shift
            zero = complex(signed(coef & 0xFFFF, 16), signed(coef >> 16, 16)) / 32768
            _, response = signal.freqz([1, -zero], [1, -rho * zero], worN=freqs, fs=SAMPLE_RATE)
            gain = 20 * np.log10(np.abs(response))
            depths.append(-gain[1])
            sides.extend([gain[0], gain[2]])
            tracked.append(signed(phase, 24) * SAMPLE_RATE / 2 ** 24)
        median_depth = float(np.median(depths))
        median_freq = float(np.median(tracked))
        print(f"band {band} section {section}: CW {tone / 1e6:+.4f} MHz, depth median {median_depth:.1f} dB, "
              f"min {min(depths):.1f} dB, response at 1 MHz either side {min(sides):+.2f} to {max(sides):+.2f} dB, "
              f"tracked {median_freq / 1e6:+.4f} MHz")
        failures = []
        if median_depth < MEDIAN_DEPTH_DB:
            failures.append(f"median depth below {MEDIAN_DEPTH_DB} dB")
        if min(depths) < MIN_DEPTH_DB:
            failures.append(f"a depth below {MIN_DEPTH_DB} dB")
        if max(abs(side) for side in sides) > SIDE_LIMIT_DB:
            failures.append(f"response at 1 MHz beyond {SIDE_LIMIT_DB} dB")
        if abs(median_freq - tone) > FREQ_LIMIT_HZ:
            if args.two_cw:
                print(f"band {band} section {section}: tracked frequency {(median_freq - tone) / 1e3:+.1f} kHz from "
                      f"the CW, beyond the one-CW limit of {FREQ_LIMIT_HZ / 1e3:.0f} kHz (not applied with two CWs)")
            else:
                failures.append(f"tracked frequency more than {FREQ_LIMIT_HZ:.0f} Hz from the CW")
        for failure in failures:
            print(f"band {band} section {section}: FAIL, {failure}")
        ok = ok and not failures

    print("notch_response: " + ("passed" if ok else "FAILED"))
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Notch response of top-level coefficient readings against the specification's limits."""

import argparse
from collections import defaultdict
import sys

import numpy as np
from scipy import signal

SAMPLE_RATE = 40e6
OFFSET = 1e6

# Limits of a converged section, and of the cascade with two CWs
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


def gain_db(rho_shift, coef, freqs):
    rho = 1 - 2.0 ** -rho_shift
    zero = complex(signed(coef & 0xFFFF, 16), signed(coef >> 16, 16)) / 32768
    _, response = signal.freqz([1, -zero], [1, -rho * zero], worN=np.asarray(freqs), fs=SAMPLE_RATE)
    return 20 * np.log10(np.abs(response))


def tracked_hz(phase):
    return signed(phase, 24) * SAMPLE_RATE / 2 ** 24


def check_one_tone(band, section, reads):
    """Depth at the tone, response 1 MHz either side and tracked frequency of one section."""
    tone = reads[0][3][0]
    depths, sides, tracked = [], [], []
    for rho_shift, coef, phase, _ in reads:
        gain = gain_db(rho_shift, coef, [tone - OFFSET, tone, tone + OFFSET])
        depths.append(-gain[1])
        sides.extend([gain[0], gain[2]])
        tracked.append(tracked_hz(phase))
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
        failures.append(f"tracked frequency more than {FREQ_LIMIT_HZ:.0f} Hz from the CW")
    return [f"band {band} section {section}: FAIL, {failure}" for failure in failures]


def check_two_tones(band, first, second):
    """Each section on a different tone, and the cascade's depth at both tones from readings taken together."""
    tones = first[0][3]
    medians = [float(np.median([tracked_hz(read[2]) for read in reads])) for reads in (first, second)]
    failures = []
    taken = None
    for order in ((0, 1), (1, 0)):
        if all(abs(medians[k] - tones[order[k]]) <= FREQ_LIMIT_HZ for k in range(2)):
            taken = order
    print(f"band {band}: CWs {tones[0] / 1e6:+.4f} and {tones[1] / 1e6:+.4f} MHz, sections tracked "
          f"{medians[0] / 1e6:+.4f} and {medians[1] / 1e6:+.4f} MHz")
    if taken is None:
        failures.append(f"the sections are not each within {FREQ_LIMIT_HZ / 1e3:.0f} kHz of a different CW")

    # Cascade depth at each tone
    for tone in tones:
        depths = []
        for read0, read1 in zip(first, second):
            total = gain_db(read0[0], read0[1], [tone])[0] + gain_db(read1[0], read1[1], [tone])[0]
            depths.append(-total)
        median_depth = float(np.median(depths))
        print(f"band {band}: cascade at {tone / 1e6:+.4f} MHz, depth median {median_depth:.1f} dB, "
              f"min {min(depths):.1f} dB")
        if median_depth < MEDIAN_DEPTH_DB:
            failures.append(f"median cascade depth below {MEDIAN_DEPTH_DB} dB at {tone / 1e6:+.4f} MHz")
        if min(depths) < MIN_DEPTH_DB:
            failures.append(f"a cascade depth below {MIN_DEPTH_DB} dB at {tone / 1e6:+.4f} MHz")
    return [f"band {band}: FAIL, {failure}" for failure in failures]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("readings", help="lines of band, section, reading, RHO_SHIFT, coefficient, phase and the "
                                         "CW frequency, or two frequencies separated by a comma")
    parser.add_argument("--sections", type=section_list, default=[(0, 0), (0, 1), (1, 0), (1, 1)],
                        help="band:section pairs that must have readings, comma separated")
    args = parser.parse_args()

    # Group the readings by band and section
    groups = defaultdict(list)
    with open(args.readings) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            try:
                if len(fields) != 7:
                    raise ValueError("expected 7 fields")
                band, section, _, rho_shift = (int(field) for field in fields[:4])
                coef, phase = int(fields[4], 16), int(fields[5], 16)
                tones = tuple(float(tone) for tone in fields[6].split(","))
                if len(tones) not in (1, 2):
                    raise ValueError("one or two CW frequencies")
            except ValueError as error:
                sys.exit(f"notch_response: line {number} cannot be parsed ({error}): {line.strip()}")
            groups[(band, section)].append((rho_shift, coef, phase, tones))
    if sorted(groups) != args.sections:
        sys.exit(f"notch_response: readings of {sorted(groups)}, expected {args.sections}")

    failures = []
    for key, reads in sorted(groups.items()):
        if len(reads) != READS:
            failures.append(f"band {key[0]} section {key[1]}: FAIL, {len(reads)} readings, expected {READS}")
        if any(read[3] != reads[0][3] for read in reads):
            failures.append(f"band {key[0]} section {key[1]}: FAIL, the CW frequencies change between readings")
    if failures:
        print("\n".join(failures))
        print("notch_response: FAILED")
        sys.exit(1)

    # One CW per section, or two CWs on both sections of a band
    for band in sorted({key[0] for key in groups}):
        sections = [key for key in sorted(groups) if key[0] == band]
        two = [key for key in sections if len(groups[key][0][3]) == 2]
        if not two:
            for key in sections:
                failures += check_one_tone(key[0], key[1], groups[key])
        elif len(two) == 2 and groups[two[0]][0][3] == groups[two[1]][0][3]:
            failures += check_two_tones(band, groups[two[0]], groups[two[1]])
        else:
            failures.append(f"band {band}: FAIL, two CWs need readings of both sections with the same CWs")

    for failure in failures:
        print(failure)
    print("notch_response: " + ("FAILED" if failures else "passed"))
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Two-tone settling of the notch cascade, bit exact to the front-end arithmetic, over many seeds."""

import argparse
import sys

import numpy as np

SAMPLE_RATE = 40e6
HZ_PER_UNIT = SAMPLE_RATE / 2**24
SAMPLE_MAX = 2047
TABLE = np.round(32767 * np.sin(2 * np.pi * np.arange(1025) / 1024)).astype(np.int64)


def sine(theta):
    k = theta >> 10
    low = TABLE[k]
    return low + (((TABLE[k + 1] - low) * (theta & 1023) + 512) >> 10)


def coefficient(phase):
    u = phase >> 4
    return sine((u + (1 << 18)) & 0xFFFFF), sine(u)


def word(hz):
    return int(round(hz / HZ_PER_UNIT)) & 0xFFFFFF


def signed_hz(phase):
    return np.where(phase >= 1 << 23, phase - (1 << 24), phase) * HZ_PER_UNIT


def quantize(value, rounding):
    """Round to the nearest code (halves away from zero) or down, then limit to the 4-bit input."""
    if rounding == "nearest":
        value = np.sign(value) * np.floor(np.abs(value) + 0.5)
    else:
        value = np.floor(value)
    return np.clip(value, -8, 7).astype(np.int8)


def raw_samples(seed, tones, sigma, count, rounding="nearest"):
    """Tones and complex noise, quantized to the 4-bit input."""
    rng = np.random.default_rng(seed)
    n = np.arange(count)
    z = rng.normal(0, sigma, count) + 1j * rng.normal(0, sigma, count)
    for amplitude, hz in tones:
        start = rng.uniform(0, 2 * np.pi)
        z += amplitude * np.exp(1j * (2 * np.pi * hz * n / SAMPLE_RATE + start))
    return quantize(z.real, rounding), quantize(z.imag, rounding)


class Section:
    """One notch section for a batch of runs."""

    def __init__(self, runs, rho_shift, step, start):
        self.rho = rho_shift
        self.step = step
        self.phase = np.array(start, dtype=np.int64)
        self.c, self.s = coefficient(self.phase)
        self.w_i = np.zeros(runs, dtype=np.int64)
        self.w_q = np.zeros(runs, dtype=np.int64)

    def filter(self, x_i, x_q):
        self.x_i, self.x_q = x_i, x_q
        self.k_i = (self.c * self.w_i - self.s * self.w_q + (1 << 17)) >> 18
        self.k_q = (self.c * self.w_q + self.s * self.w_i + (1 << 17)) >> 18
        self.y_i = np.clip(x_i + self.k_i, -SAMPLE_MAX, SAMPLE_MAX)
        self.y_q = np.clip(x_q + self.k_q, -SAMPLE_MAX, SAMPLE_MAX)
        return self.y_i, self.y_q

    def update(self, e_i, e_q, adapt):
        """Adapt on the error sample e, then form the state and the next coefficient."""
        held = self.phase
        g = e_q * self.k_i - e_i * self.k_q
        move = np.where(g > 0, -self.step, np.where(g < 0, self.step, 0)) * adapt
        self.phase = (self.phase + move) & 0xFFFFFF
        scaled_i, scaled_q = 8 * self.y_i, 8 * self.y_q
        self.w_i = scaled_i - (scaled_i >> self.rho) - 8 * self.x_i
        self.w_q = scaled_q - (scaled_q >> self.rho) - 8 * self.x_q
        self.c, self.s = coefficient(held)


def run_batch(raw_i, raw_q, starts, rho_shift, step, scheme, reads, hold=0):
    """Run the cascade; return the phase and coefficient readings of both sections."""
    runs, count = raw_i.shape
    sections = [Section(runs, rho_shift, step, starts[:, k]) for k in range(2)]
    dc_i = np.zeros(runs, dtype=np.int64)
    dc_q = np.zeros(runs, dtype=np.int64)
    phases = np.zeros((len(reads), 2, runs), dtype=np.int64)
    coefs = np.zeros((len(reads), 2, runs, 2), dtype=np.int64)
    read_at = {n: j for j, n in enumerate(reads)}
    on = np.ones(runs, dtype=np.int64)
    for n in range(count):
        # Remove DC with the reset shift of 16
        diff_i = raw_i[:, n].astype(np.int64) * (1 << 24) - dc_i
        diff_q = raw_q[:, n].astype(np.int64) * (1 << 24) - dc_q
        x_i = (diff_i + (1 << 17)) >> 18
        x_q = (diff_q + (1 << 17)) >> 18
        dc_i += diff_i >> 16
        dc_q += diff_q >> 16

        # Filter through both sections
        y0 = sections[0].filter(x_i, x_q)
        y1 = sections[1].filter(*y0)

        # Adapt each section on its own output or on the cascade output
        if scheme == "own":
            sections[0].update(*y0, on)
            sections[1].update(*y1, on)
        elif scheme == "cascade":
            sections[0].update(*y1, on)
            sections[1].update(*y1, on)
        elif scheme == "sequential":
            sections[0].update(*y0, on)
            sections[1].update(*y1, on * (n >= hold))
        else:
            raise ValueError(scheme)

        if n + 1 in read_at:
            j = read_at[n + 1]
            for k in range(2):
                phases[j, k] = sections[k].phase
                coefs[j, k, :, 0] = sections[k].c
                coefs[j, k, :, 1] = sections[k].s
    return phases, coefs


def depth_db(coefs, rho_shift, hz):
    """Attenuation of one section's coefficient at frequency hz, in dB."""
    zero = (coefs[..., 0] + 1j * coefs[..., 1]) / 32768
    rho = 1 - 2.0**-rho_shift
    z = np.exp(-2j * np.pi * hz / SAMPLE_RATE)
    return -20 * np.log10(np.abs((1 - zero * z) / (1 - rho * zero * z)))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scheme", default="cascade", choices=["own", "cascade", "sequential"],
                        help="error each section adapts on: the cascade output (the design), its own "
                        "output, or its own output with section 1 held for --hold samples")
    parser.add_argument("--hold", type=int, default=48000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--seeds", type=int, default=10)
    parser.add_argument("--spacing", type=float, nargs="+", default=[1e6, 2e6, 3e6, 4e6, 5e6, 6e6])
    parser.add_argument("--amplitudes", type=float, nargs=2, action="append",
                        help="tone amplitudes in input steps, repeatable")
    parser.add_argument("--starts", type=float, nargs=2, default=[1e6, -1e6])
    parser.add_argument("--first-read", type=int, default=320000)
    parser.add_argument("--rounding", default="nearest", choices=["nearest", "down"])
    args = parser.parse_args()
    amplitudes = args.amplitudes or [(3.0, 3.0), (3.0, 1.5), (1.5, 3.0)]

    # Case of the specification
    tone0 = 2.3e6
    sigma = 1.5
    rho_shift = 5
    step = 64
    reads = [args.first_read + 1000 * j for j in range(16)]
    freq_limit_hz = 5e3
    median_depth_db = 30.0
    min_depth_db = 20.0

    cases = [(d, amps, seed) for d in args.spacing for amps in amplitudes
             for seed in range(args.seed, args.seed + args.seeds)]
    print(f"notch_two_tone: scheme {args.scheme}, {len(cases)} runs of {reads[-1]} samples, "
          f"starts {args.starts[0] / 1e6:+.2f} and {args.starts[1] / 1e6:+.2f} MHz", flush=True)
    raws = [raw_samples(seed, list(zip(amps, [tone0, tone0 - d])), sigma, reads[-1], args.rounding)
            for d, amps, seed in cases]
    raw_i = np.stack([r[0] for r in raws])
    raw_q = np.stack([r[1] for r in raws])
    del raws
    starts = np.tile([word(args.starts[0]), word(args.starts[1])], (len(cases), 1))
    phases, coefs = run_batch(raw_i, raw_q, starts, rho_shift, step, args.scheme, reads, args.hold)

    # Check every run against the limits, then summarize each tone pair
    failures = 0
    summary = {}
    for r, (d, amps, seed) in enumerate(cases):
        tones = np.array([tone0, tone0 - d])
        tracked = np.median(signed_hz(phases[:, :, r]), axis=0)
        held = [int(np.argmin(np.abs(tones - t))) for t in tracked]
        error = max(abs(tracked[k] - tones[held[k]]) for k in range(2))
        depth = [depth_db(coefs[:, 0, r], rho_shift, t) + depth_db(coefs[:, 1, r], rho_shift, t)
                 for t in tones]
        medians = [float(np.median(x)) for x in depth]
        smallest = min(float(x.min()) for x in depth)
        ok = (held[0] != held[1] and error <= freq_limit_hz and min(medians) >= median_depth_db
              and smallest >= min_depth_db)
        failures += not ok
        print(f"  d {d / 1e6:.2f} MHz, amplitudes {amps[0]} and {amps[1]}, seed {seed}: sections at "
              f"{tracked[0] / 1e6:+.4f} and {tracked[1] / 1e6:+.4f} MHz, depth medians "
              f"{medians[0]:.1f} and {medians[1]:.1f} dB, smallest {smallest:.1f} dB "
              f"{'ok' if ok else 'FAIL'}")
        entry = summary.setdefault((d, tuple(amps)), [0, 0.0, 99.0, 99.0])
        entry[0] += not ok
        entry[1] = max(entry[1], error)
        entry[2] = min(entry[2], min(medians))
        entry[3] = min(entry[3], smallest)
    for (d, amps), (failed, error, median, smallest) in summary.items():
        print(f"  d {d / 1e6:.2f} MHz, amplitudes {amps[0]} and {amps[1]}: {failed} of {args.seeds} "
              f"failing, worst frequency error {error:.0f} Hz, lowest median depth {median:.1f} dB, "
              f"smallest depth {smallest:.1f} dB")
    print(f"notch_two_tone: {failures} of {len(cases)} runs outside the limits")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()

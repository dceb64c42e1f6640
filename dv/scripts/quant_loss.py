#!/usr/bin/env python3
"""Correlator quantization loss of the 7-level sample and the 8-phase carrier table."""

import math

TABLE = [(2, 1), (1, 2), (-1, 2), (-2, 1), (-2, -1), (-1, -2), (1, -2), (2, -1)]
LEVELS = 3


def normal_pdf(x):
    return math.exp(-0.5 * x * x) / math.sqrt(2.0 * math.pi)


def normal_tail(x):
    return 0.5 * math.erfc(x / math.sqrt(2.0))


def sample_efficiency(step):
    """Low-SNR efficiency of a mid-tread quantizer to -3..3 with the step given in sigma."""
    thresholds = [(i - 0.5) * step for i in range(1, LEVELS + 1)]
    gain = 2.0 * sum(normal_pdf(t) for t in thresholds)
    power = 0.0
    for level in range(1, LEVELS + 1):
        upper = thresholds[level] if level < LEVELS else math.inf
        probability = normal_tail(thresholds[level - 1]) - (
            normal_tail(upper) if upper != math.inf else 0.0)
        power += 2.0 * level * level * probability
    return gain * gain / power


def best_sample_step():
    best = (0.0, 0.0)
    step = 0.30
    while step < 1.50:
        efficiency = sample_efficiency(step)
        if efficiency > best[1]:
            best = (step, efficiency)
        step += 0.0005
    return best


def mixer_efficiency(points_per_octant=4096):
    """Signal gain of the table against an ideal unit phasor, over a uniform carrier phase."""
    total = 0.0 + 0.0j
    power = 0.0
    count = 8 * points_per_octant
    for n in range(count):
        theta = 2.0 * math.pi * (n + 0.5) / count
        cosine, sine = TABLE[int(theta / (math.pi / 4.0)) % 8]
        local = complex(cosine, sine)
        total += complex(math.cos(theta), math.sin(theta)) * local.conjugate()
        power += abs(local) ** 2
    total /= count
    power /= count
    return abs(total) ** 2 / power


def decibels(efficiency):
    return -10.0 * math.log10(efficiency)


def main():
    print("quant_loss: sample quantizer -3..3, searching the threshold step")
    step, sample = best_sample_step()
    print(f"quant_loss: best step {step:.3f} sigma, sample loss {decibels(sample):.3f} dB")
    print("quant_loss: 8-phase two-level carrier table against an ideal mixer")
    mixer = mixer_efficiency()
    print(f"quant_loss: mixer loss {decibels(mixer):.3f} dB")
    print(f"quant_loss: correlator total {decibels(sample * mixer):.3f} dB")
    worst = max(abs(i * c + q * s) for c, s in TABLE for i in range(-3, 4) for q in range(-3, 4))
    print(f"quant_loss: largest wiped-off sample magnitude {worst}, "
          f"20 ms at 40 Msps reaches {worst * 800000} against {2 ** 23 - 1}")
    if worst * 800000 > 2 ** 23 - 1:
        raise SystemExit("quant_loss: accumulator width too small")


if __name__ == "__main__":
    main()

"""Acquisition test signals and the NumPy reference of the search grid."""

import numpy as np

FS = 40e6
L1_HZ = 1575.42e6
TWO32 = 1 << 32

# G2 phase-selector taps of the GPS C/A codes, PRN 1 to 32
CA_TAPS = [(2, 6), (3, 7), (4, 8), (5, 9), (1, 9), (2, 10), (1, 8), (2, 9), (3, 10),
           (2, 3), (3, 4), (5, 6), (6, 7), (7, 8), (8, 9), (9, 10), (1, 4), (2, 5),
           (3, 6), (4, 7), (5, 8), (6, 9), (1, 3), (4, 6), (5, 7), (6, 8), (7, 9),
           (8, 10), (1, 6), (2, 7), (3, 8), (4, 9)]

COS_TABLE = np.array([2, 1, -1, -2, -2, -1, 1, 2], dtype=np.int64)
SIN_TABLE = np.array([1, 2, 2, 1, -1, -2, -2, -1], dtype=np.int64)


def ca_code(prn):
    """Return the 1,023 chips (0 or 1) of a C/A code and the G1 sequence."""
    g1 = [1] * 10
    g2 = [1] * 10
    tap_a, tap_b = CA_TAPS[prn - 1]
    chips = []
    g1_out = []
    for _ in range(1023):
        out1 = g1[9]
        out2 = g2[tap_a - 1] ^ g2[tap_b - 1]
        chips.append(out1 ^ out2)
        g1_out.append(out1)
        g1 = [g1[2] ^ g1[9]] + g1[:9]
        g2 = [g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]] + g2[:9]
    return np.array(chips, dtype=np.int64), np.array(g1_out, dtype=np.int64)


def lfsr_step(state, cfg):
    """One step of an N-stage LFSR on the low N bits of state and taps, 0 outside 1 to 14 stages."""
    stages = cfg["stages"]
    if not 1 <= stages <= 14:
        return 0
    mask = (1 << stages) - 1
    feedback = bin(state & cfg["taps"] & mask).count("1") & 1
    return ((state << 1) | feedback) & mask


def lfsr_output(state, cfg):
    stages = cfg["stages"]
    return (state >> (stages - 1)) & 1 if 1 <= stages <= 14 else 0


def lfsr_chips(cfg, length):
    """Chips of a code defined by two LFSRs, as the channels define them."""
    states = [c["init"] for c in cfg]
    chips = []
    for k in range(length):
        if k > 0:
            for i, c in enumerate(cfg):
                if k == c.get("reset_chip", 0) and k != 0:
                    states[i] = c["init"]
                else:
                    states[i] = lfsr_step(states[i], c)
        chips.append(lfsr_output(states[0], cfg[0]) ^ lfsr_output(states[1], cfg[1]))
    return np.array(chips, dtype=np.int64)


def lfsr_state_at(cfg, chip):
    """LFSR states of the given chip, stepping from chip 0."""
    states = [c["init"] for c in cfg]
    for k in range(1, chip + 1):
        for i, c in enumerate(cfg):
            if c.get("reset_chip", 0) and k == c["reset_chip"]:
                states[i] = c["init"]
            else:
                states[i] = lfsr_step(states[i], c)
    return states


def detect(peak_mag, thresh, floor):
    """DETECT of the refined peak 0, which an empty grid never gives."""
    return int(peak_mag > 0 and peak_mag * 16 >= thresh * floor)


def ca_lfsr_config(prn):
    """LFSR settings that reproduce C/A code prn: G1 as is, G2 from its first chips."""
    chips, g1 = ca_code(prn)
    g2 = chips ^ g1
    init2 = 0
    for j in range(10):
        init2 |= int(g2[j]) << (9 - j)
    cfg = [dict(taps=0x204, stages=10, init=0x3FF, reset_chip=0),
           dict(taps=0x3A6, stages=10, init=init2, reset_chip=0)]
    assert np.array_equal(lfsr_chips(cfg, 1023), chips), "C/A LFSR settings disagree"
    return cfg, chips


def glonass_code():
    """The 511-chip ranging code, 9 stages, 1 + x^5 + x^9, all ones."""
    cfg = [dict(taps=(1 << 4) | (1 << 8), stages=9, init=0x1FF, reset_chip=0),
           dict(taps=0, stages=1, init=0, reset_chip=0)]
    return cfg, lfsr_chips(cfg, 511)


def make_signal(path, n_samples, chips, chip_rate, code_phase, doppler, cn0_dbhz, seed,
                sigma=1.7, carrier_hz=L1_HZ, boc=False, extra=()):
    """Write 3-bit I/Q samples (int8 pairs) of one code at a set C/N0.

    extra lists further (doppler, cn0_dbhz) copies of the code that start at the same code phase.
    """
    rng = np.random.default_rng(seed)
    amplitude = np.sqrt(10 ** (cn0_dbhz / 10) * 2 * sigma ** 2 / FS)
    rate = chip_rate * (1 + doppler / carrier_hz) / FS
    phase0 = rng.uniform(0, 2 * np.pi)
    others = [(d, np.sqrt(10 ** (c / 10) * 2 * sigma ** 2 / FS), chip_rate * (1 + d / carrier_hz) / FS,
               rng.uniform(0, 2 * np.pi)) for d, c in extra]
    length = len(chips)
    values = 1 - 2 * chips.astype(np.float64)
    out = np.empty(2 * n_samples, dtype=np.int8)
    block = 1 << 20
    for start in range(0, n_samples, block):
        n = np.arange(start, min(start + block, n_samples), dtype=np.float64)
        phase = code_phase + n * rate
        index = np.floor(phase).astype(np.int64) % length
        carrier = np.exp(1j * (2 * np.pi * doppler * n / FS + phase0))
        x = amplitude * values[index] * carrier
        if boc:
            x = x * (1 - 2 * (np.floor(2 * phase).astype(np.int64) & 1))

        # Add the further copies
        for other_doppler, other_amplitude, other_rate, other_phase in others:
            other_index = np.floor(code_phase + n * other_rate).astype(np.int64) % length
            x = x + other_amplitude * values[other_index] * np.exp(
                1j * (2 * np.pi * other_doppler * n / FS + other_phase))
        x = x + sigma * (rng.standard_normal(len(n)) + 1j * rng.standard_normal(len(n)))
        out[2 * start:2 * start + 2 * len(n):2] = np.clip(np.round(x.real), -3, 3)
        out[2 * start + 1:2 * start + 2 * len(n):2] = np.clip(np.round(x.imag), -3, 3)
    out.tofile(path)
    return rate


def true_phase(code_phase, rate, count, length):
    """Code phase in chips of the test signal at a sample count."""
    return (code_phase + count * rate) % length


class Capture:
    """Model of the pre-wipe, resampler and snapshot, from the specification."""

    def __init__(self, samples_path, prewipe_rate, resample_rate, shift, code_len):
        raw = np.fromfile(samples_path, dtype=np.int8).astype(np.int64)
        self.i = raw[0::2]
        self.q = raw[1::2]
        self.prewipe = prewipe_rate & 0xFFFFFFFF
        self.rate = resample_rate
        self.shift = shift
        self.two_l = 2 * code_len

    def snapshot(self, count, frac, length):
        """Snapshot that starts at sample count with fraction frac."""
        span = int(length * TWO32 / self.rate) + 64
        n = np.arange(count, count + span, dtype=np.int64)
        theta = (n * self.prewipe) & 0xFFFFFFFF
        p = theta >> 29
        c = COS_TABLE[p]
        s = SIN_TABLE[p]
        yi = self.i[n] * c + self.q[n] * s
        yq = self.q[n] * c - self.i[n] * s
        phi = frac + (n - count) * self.rate
        group = phi >> 32
        assert group[0] == 0
        edges = np.flatnonzero(np.diff(group)) + 1
        starts = np.concatenate(([0], edges))[:length]
        assert len(starts) == length, "capture runs past the sample file"
        assert np.all(np.diff(group[starts]) == 1), "an output index was skipped"
        ends = np.concatenate((starts[1:], [edges[length - 1]]))
        cum_i = np.concatenate(([0], np.cumsum(yi)))
        cum_q = np.concatenate(([0], np.cumsum(yq)))
        si = cum_i[ends] - cum_i[starts]
        sq = cum_q[ends] - cum_q[starts]
        return self.requantize(si), self.requantize(sq)

    def check_alignment(self, first, other):
        """Two captures must start on resampled indices a whole code period apart."""
        count0, frac0 = first
        count1, frac1 = other
        assert frac0 < self.rate and frac1 < self.rate, "capture does not start an output"
        total = frac0 + (count1 - count0) * self.rate
        assert total % TWO32 == frac1, "capture fraction disagrees with the model"
        assert (total >> 32) % self.two_l == 0, "captures are not a code period apart"

    def requantize(self, value):
        if self.shift:
            value = value + (1 << (self.shift - 1))
        return np.clip(value >> self.shift, -7, 7)


def replica(chips, boc):
    half = np.repeat(1 - 2 * chips, 2)
    if boc:
        half[1::2] *= -1
    return half


def bin_rate(u, centre, step):
    return (centre + ((u * step) >> 1)) & 0xFFFFFFFF


def wipe(si, sq, rate):
    k = np.arange(len(si), dtype=np.int64)
    p = ((k * rate) & 0xFFFFFFFF) >> 29
    c = COS_TABLE[p]
    s = SIN_TABLE[p]
    return si * c + sq * s, sq * c - si * s


def period_sums(zi, zq, rep, period_len):
    """Coherent sums of one period for every phase, by FFT circular correlation."""
    two_l = len(rep)
    fi = zi[:period_len].reshape(-1, two_l).sum(axis=0)
    fq = zq[:period_len].reshape(-1, two_l).sum(axis=0)
    ref = np.conj(np.fft.fft(rep))
    s_i = np.rint(np.fft.ifft(np.fft.fft(fi) * ref).real).astype(np.int64)
    s_q = np.rint(np.fft.ifft(np.fft.fft(fq) * ref).real).astype(np.int64)
    return s_i, s_q


def magnitude(s_i, s_q):
    a = np.abs(s_i)
    b = np.abs(s_q)
    return np.maximum(a, b) + np.minimum(a, b) // 2


def dwell(snapshots, u, cfg, rep, period_len, ncoh):
    """Non-coherent sums of one frequency over the periods of its snapshots."""
    total = np.zeros(len(rep), dtype=np.int64)
    used = 0
    for si, sq in snapshots:
        zi, zq = wipe(si, sq, bin_rate(u, cfg["bin_centre"], cfg["bin_step"]))
        for m in range(len(si) // period_len):
            if used == ncoh:
                break
            s_i, s_q = period_sums(zi[m * period_len:], zq[m * period_len:], rep, period_len)
            total += magnitude(s_i, s_q)
            used += 1
    assert used == ncoh
    return total


def near(a, b, two_l, excl):
    d = abs(a["phase"] - b["phase"])
    return min(d, two_l - d) <= excl and abs(a["bin"] - b["bin"]) <= 1


def list_update(lst, cand, two_l, excl):
    for e in lst:
        if near(e, cand, two_l, excl) and e["mag"] >= cand["mag"]:
            return lst
    kept = [e for e in lst if not near(e, cand, two_l, excl)]
    pos = 0
    while pos < len(kept) and kept[pos]["mag"] >= cand["mag"]:
        pos += 1
    kept.insert(pos, cand)
    return kept[:4]


def peak_lists(grid, two_l, num_bins, excl, cells=1024):
    """Peak list of the specification, streams then merge."""
    passes = (two_l + cells - 1) // cells
    stream_len = cells // 4
    lists = [[], [], [], []]
    for q in range(passes):
        for b in range(num_bins):
            for c in range(cells):
                p = cells * q + c
                if p >= two_l:
                    continue
                cand = dict(phase=p, bin=b, freq=2 * b - (num_bins - 1), mag=int(grid[b][p]))
                s = c // stream_len
                lists[s] = list_update(lists[s], cand, two_l, excl)
    merged = []
    for s in range(4):
        for e in lists[s]:
            merged = list_update(merged, e, two_l, excl)
    return merged


def noise_floor(grid, two_l, num_bins):
    total = int(sum(int(g[:two_l].sum()) for g in grid))
    recip = (1 << 40) // (two_l * num_bins)
    return min((total * recip) >> 40, (1 << 32) - 1)


def handoff_phase(two_l, code_len, p, frac, cap_count, start_count, code_rate):
    back = (two_l - p) % two_l
    x = back * (1 << 31) + (frac >> 1) + ((start_count - cap_count) % TWO32) * code_rate
    return (x >> 32) % code_len, x & 0xFFFFFFFF


def soft_reset(registers):
    """Registers after the acquisition soft reset: configuration and results kept, BUSY clear."""
    after = dict(registers)
    if 0x570 in after:
        after[0x570] &= ~1
    return after


def repeated_code(chips_per_period, repeats, seed):
    """A random code of repeats equal periods, whose replica repeats every 2 x chips_per_period
    half-chips."""
    rng = np.random.default_rng(seed)
    return np.tile(rng.integers(0, 2, chips_per_period, dtype=np.int64), repeats)


def drain_order(phase, cells):
    """Drain cycle and stream of a cell within its pass."""
    stream_len = cells // 4
    c = phase % cells
    return c % stream_len, c // stream_len

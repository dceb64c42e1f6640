#!/usr/bin/env python3
"""Run the acquisition unit tests, the search-time check and the seeded trials."""

import argparse
import os
import re
import subprocess
import sys

import numpy as np

import acq_model as model

BASE = 0x500
SEARCH_CYCLE_LIMIT = 1_920_000
CA_RATE = 1.023e6
SNAP_STEP_HZ = 500.0

# Code-phase cells of the bench's array, one search pass each
CELLS = 1024


def rate_word(value):
    return int(round(value * model.TWO32)) & 0xFFFFFFFF


class Search:
    """One search: its register settings, signal and expected results."""

    def __init__(self, name, workdir, code_len, lfsr, chips, chip_rate, num_bins, coh_len, ncoh,
                 code_src=0, mem_slot=0, ho_en=True, excl=3, thresh=0x30):
        self.name = name
        self.workdir = workdir
        self.code_len = code_len
        self.two_l = 2 * code_len
        self.lfsr = lfsr
        self.chips = chips
        self.chip_rate = chip_rate
        self.num_bins = num_bins
        self.coh_len = coh_len
        self.ncoh = ncoh
        self.code_src = code_src
        self.mem_slot = mem_slot
        self.ho_en = ho_en
        self.excl = excl
        self.thresh = thresh
        self.resample = rate_word(2 * chip_rate / model.FS)
        snap_rate = self.resample / model.TWO32 * model.FS
        self.bin_step = rate_word(SNAP_STEP_HZ / snap_rate)
        self.bin_centre = 0
        self.shift = 3
        self.ho_carr_step = rate_word(SNAP_STEP_HZ / model.FS)
        self.ho_code_rate = rate_word(chip_rate / model.FS)
        self.ho_code_step = rate_word(chip_rate * SNAP_STEP_HZ / model.L1_HZ / model.FS)

    def writes(self):
        cfg = (self.code_src << 1) | (int(self.ho_en) << 3) | (self.shift << 4) | (self.mem_slot << 8)
        regs = [
            (0x04, cfg),
            (0x08, self.code_len),
            (0x0C, self.lfsr[0]["taps"] | (self.lfsr[0]["stages"] << 16)),
            (0x10, self.lfsr[0]["init"] | (self.lfsr[0]["reset_chip"] << 16)),
            (0x14, self.lfsr[1]["taps"] | (self.lfsr[1]["stages"] << 16)),
            (0x18, self.lfsr[1]["init"] | (self.lfsr[1]["reset_chip"] << 16)),
            (0x1C, 0),
            (0x20, self.resample),
            (0x24, self.bin_centre),
            (0x28, self.bin_step),
            (0x2C, self.num_bins | (self.coh_len << 8) | (self.ncoh << 16)),
            (0x30, self.thresh | (self.excl << 16)),
            (0x38, (1 << 8) | (2 << 16)),
            (0x3C, 0),
            (0x40, self.ho_carr_step),
            (0x44, self.ho_code_rate),
            (0x48, self.ho_code_step),
        ]
        return [f"w {BASE + off:x} {val & 0xFFFFFFFF:x}" for off, val in regs]


RESULT_REGS = [0x570, 0x574, 0x578, 0x57C, 0x580, 0x584] + \
    [0x590 + 0x10 * k + w for k in range(4) for w in (0, 4, 8)]


def run_bench(binary, search, samples, script_lines, max_cycles, codemem=None, frame_cycles=1):
    script = os.path.join(search.workdir, f"{search.name}.script")
    with open(script, "w") as handle:
        handle.write("\n".join(script_lines) + "\n")
    max_cycles *= 1024 // CELLS
    cmd = [binary, "--samples", samples, "--script", script, "--max-cycles", str(max_cycles),
           "--frame-cycles", str(frame_cycles)]
    if codemem:
        cmd += ["--codemem", codemem]
    print(f"[{search.name}] running {' '.join(cmd)}", flush=True)
    proc = subprocess.run(cmd, capture_output=True, text=True)
    log = proc.stdout + proc.stderr
    with open(os.path.join(search.workdir, f"{search.name}.log"), "w") as handle:
        handle.write(log)
    return proc.returncode, log


def parse(log):
    regs = {}
    for match in re.finditer(r"reg 0x([0-9a-f]+) = 0x([0-9a-f]+)", log):
        regs[int(match.group(1), 16)] = int(match.group(2), 16)
    captures = [(int(m.group(1)), int(m.group(2)))
                for m in re.finditer(r"capture count=(\d+) frac=(\d+)", log)]
    handoff = None
    match = re.search(r"handoff chip=(\d+) frac=(\d+) count=(\d+) carr=(\d+) code=(\d+) "
                      r"lfsr1=(\d+) lfsr2=(\d+) at_count=(\d+)", log)
    if match:
        handoff = [int(x) for x in match.groups()]
    done = re.search(r"done cycle=(\d+) after_capture=(\d+) handoff_fail=(\d)", log)
    lead = re.search(r"handoff_lead frames=(-?\d+)", log)
    return regs, captures, handoff, done, lead


def peaks_from(regs):
    peaks = []
    for k in range(4):
        pos = regs[0x590 + 0x10 * k]
        freq = regs[0x594 + 0x10 * k]
        peaks.append(dict(phase=pos & 0x7FFF, bin=(pos >> 16) & 0x7F,
                          freq=freq - (1 << 32) if freq >> 31 else freq,
                          mag=regs[0x598 + 0x10 * k]))
    return peaks


class MissingCapture(Exception):
    pass


class Checker:
    def __init__(self, name):
        self.name = name
        self.failures = 0

    def check(self, condition, text):
        print(f"[{self.name}] {'ok  ' if condition else 'FAIL'} {text}", flush=True)
        if not condition:
            self.failures += 1


def expected_search(search, capture, captures, positions=None, boc=False):
    """Grid, peaks, floor and refined peak 0 of the specification.

    positions gives the sample index of each capture's first frame when it differs from its
    count, as after a restart of the time base."""
    if positions is None:
        positions = captures
    rep = model.replica(search.chips, boc)
    period_len = search.coh_len * search.two_l
    per_capture = 20480 // period_len
    multi = search.ncoh > per_capture
    ncap = -(-search.ncoh // per_capture) if multi else 1
    cap_len = per_capture * period_len
    passes = (search.two_l + CELLS - 1) // CELLS
    cache = {}

    def snap(index):
        if index not in cache:
            if index >= len(captures):
                raise MissingCapture(index)
            count, frac = positions[index]
            capture.check_alignment(positions[0], positions[index])
            cache[index] = capture.snapshot(count, frac, cap_len)
        return cache[index]

    grid = [np.zeros(search.two_l, dtype=np.int64) for _ in range(search.num_bins)]
    used = 0
    for q in range(passes):
        for b in range(search.num_bins):
            u = 2 * b - (search.num_bins - 1)
            if multi:
                snaps = [snap(used + j) for j in range(ncap)]
                used += ncap
            else:
                snaps = [snap(0)]
            total = model.dwell(snaps, u, dict(bin_centre=search.bin_centre,
                                               bin_step=search.bin_step), rep, period_len,
                                search.ncoh)
            lo = CELLS * q
            grid[b][lo:lo + CELLS] = total[lo:lo + CELLS]
    if not multi:
        used = 1
    peaks = model.peak_lists(grid, search.two_l, search.num_bins, search.excl, CELLS)
    floor = model.noise_floor(grid, search.two_l, search.num_bins)

    # Refinement of peak 0
    best = dict(peaks[0])
    cap_index = 0
    q = best["phase"] // CELLS
    offsets = [-2, -1, 0, 1, 2] if multi else [-1, 1]
    first = True
    for off in offsets:
        u = peaks[0]["freq"] + off
        if multi:
            snaps = [snap(used + j) for j in range(ncap)]
            start_index = used
            used += ncap
        else:
            snaps = [snap(0)]
            start_index = 0
        total = model.dwell(snaps, u, dict(bin_centre=search.bin_centre,
                                           bin_step=search.bin_step), rep, period_len,
                            search.ncoh)
        lo = CELLS * q
        hi = min(lo + CELLS, search.two_l)
        seg = total[lo:hi]
        p = lo + int(np.argmax(seg))
        mag = int(seg.max())
        if (multi and first) or mag > best["mag"]:
            best = dict(phase=p, bin=peaks[0]["bin"], freq=u, mag=mag)
            cap_index = start_index
        first = False
    peaks = [best] + peaks[1:]
    return peaks, floor, captures[cap_index], used


def check_search(chk, search, capture, regs, captures, handoff, lead, pool_channel,
                 positions=None, restarted=False):
    # Fail rather than stop when the bench took fewer captures than the model reads
    try:
        peaks, floor, (cap_count, cap_frac), used = expected_search(search, capture, captures,
                                                                    positions)
    except MissingCapture as missing:
        chk.check(False, f"capture {missing.args[0]} needed by the model, {len(captures)} taken")
        return None
    except (AssertionError, IndexError) as error:
        chk.check(False, f"model cannot rebuild the captures ({error!r})")
        return None
    got = peaks_from(regs)
    chk.check(len(captures) == used, f"captures taken {len(captures)}, expected {used}")
    for k in range(4):
        chk.check(got[k] == peaks[k], f"peak {k} {got[k]} expected {peaks[k]}")
    chk.check(regs[0x574] == floor, f"noise floor {regs[0x574]} expected {floor}")
    got_count = regs[0x578] | (regs[0x57C] << 32)
    chk.check(got_count == cap_count and regs[0x580] == cap_frac,
              f"capture count {got_count}/{regs[0x580]} expected {cap_count}/{cap_frac}")
    detect = model.detect(peaks[0]["mag"], search.thresh, floor)
    status = regs[0x570]
    chk.check(((status >> 4) & 1) == detect, f"detect {(status >> 4) & 1} expected {int(detect)}")
    chk.check(((status >> 15) & 1) == int(restarted),
              f"restart status {(status >> 15) & 1} expected {int(restarted)}")
    if not detect:
        chk.check(handoff is None and (status >> 5) & 3 == 0,
                  f"no hand-off without a detection (status 0x{status:x})")
    if search.ho_en and detect and restarted:
        chk.check(handoff is None and (status >> 5) & 3 == 0,
                  f"no hand-off after the restart (status 0x{status:x})")
    elif search.ho_en and detect:
        chk.check(handoff is not None, "hand-off request presented")
        if handoff:
            chip, frac, start, carr, code, lfsr1, lfsr2, at_count = handoff
            u = peaks[0]["freq"]
            code_rate = (search.ho_code_rate + ((u * search.ho_code_step) >> 1)) & 0xFFFFFFFF
            carr_rate = (0 + ((u * search.ho_carr_step) >> 1)) & 0xFFFFFFFF
            exp_chip, exp_frac = model.handoff_phase(search.two_l, search.code_len,
                                                     peaks[0]["phase"], cap_frac, cap_count,
                                                     start, code_rate)
            chk.check((chip, frac) == (exp_chip, exp_frac),
                      f"hand-off start chip {chip}.{frac} expected {exp_chip}.{exp_frac}")
            chk.check(code == code_rate and carr == carr_rate,
                      f"hand-off rates {carr}/{code} expected {carr_rate}/{code_rate}")
            target = (chip - 21) % search.code_len
            states = model.lfsr_state_at(search.lfsr, target)
            chk.check([lfsr1, lfsr2] == states, f"hand-off LFSR states {lfsr1},{lfsr2} "
                      f"expected {states[0]},{states[1]}")
            chk.check(at_count == 1, "hand-off sets START_AT_COUNT")
            lead_frames = int(lead.group(1)) if lead else -1
            chk.check(2048 <= lead_frames <= 4096, f"start sample {lead_frames} frames ahead")
            ok = pool_channel >= 0
            chk.check(((status >> 5) & 1) == 1 and ((status >> 6) & 1) == int(ok),
                      f"hand-off status done={(status >> 5) & 1} ok={(status >> 6) & 1}")
            if ok:
                chk.check(((status >> 8) & 0x7F) == pool_channel,
                          f"hand-off channel {(status >> 8) & 0x7F}")
    return peaks


def truth_check(chk, search, regs, code_phase, rate, doppler):
    got = peaks_from(regs)[0]
    count = regs[0x578] | (regs[0x57C] << 32)
    frac = regs[0x580]
    est = ((frac / model.TWO32 - got["phase"]) / 2.0) % search.code_len
    truth = model.true_phase(code_phase, rate, count, search.code_len)
    err = (est - truth + search.code_len / 2) % search.code_len - search.code_len / 2
    ferr = got["freq"] * SNAP_STEP_HZ / 2 - doppler
    good = abs(err) <= 0.5 and abs(ferr) <= 250
    return good, err, ferr


def ca_search(workdir, name, prn, num_bins, coh_len, ncoh, **kwargs):
    lfsr, chips = model.ca_lfsr_config(prn)
    return Search(name, workdir, 1023, lfsr, chips, CA_RATE, num_bins, coh_len, ncoh, **kwargs)


def samples_needed(search, captures_expected):
    period_len = search.coh_len * search.two_l
    cap_len = (20480 // period_len) * period_len
    per_capture = (cap_len + search.two_l) * model.TWO32 / search.resample
    return int(per_capture * captures_expected + 600_000)


def test_multi(binary, workdir):
    """A 3 ms x 4 dwell: two captures per bin, refinement on fresh captures, hand-off."""
    chk = Checker("dwell_3ms_x4")
    search = ca_search(workdir, "dwell_3ms_x4", 7, 3, 3, 4)
    code_phase, doppler = 311.3, 180.0
    n = samples_needed(search, 2 * 3 * 2 + 5 * 2)
    path = os.path.join(workdir, "dwell.bin")
    print(f"[{search.name}] generating {n} samples", flush=True)
    model.make_signal(path, n, search.chips, CA_RATE, code_phase, doppler, 45.0, 11)
    lines = search.writes() + ["pool 9", "start", "wait_done"] + \
        [f"r {a:x}" for a in RESULT_REGS] + ["quiet 300"]
    rc, log = run_bench(binary, search, path, lines, 40_000_000)
    chk.check(rc == 0, f"bench exit {rc}")
    if rc != 0:
        print(log[-2000:])
        return chk.failures
    check_quiet(chk, log)
    regs, captures, handoff, done, lead = parse(log)
    capture = model.Capture(path, 0, search.resample, search.shift, search.code_len)
    check_search(chk, search, capture, regs, captures, handoff, lead, 9)
    rate = CA_RATE * (1 + doppler / model.L1_HZ) / model.FS
    good, err, ferr = truth_check(chk, search, regs, code_phase, rate, doppler)
    chk.check(good, f"found the signal, phase error {err:.3f} chip, frequency error {ferr:.0f} Hz")
    return chk.failures


def first_frame(search, line, sample):
    """First frame and fraction of output sample number sample of the resampled line that starts
    an output sample at frame line[0] with fraction line[1]."""
    count, frac = line
    frame = count + max(0, -(-(sample * model.TWO32 - frac) // search.resample))
    return frame, (frac + (frame - count) * search.resample) % model.TWO32


def test_restart(binary, workdir):
    """A 3 ms x 4 dwell whose time base stops and starts again between two captures."""
    chk = Checker("dwell_restart")
    search = ca_search(workdir, "dwell_restart", 19, 3, 3, 4)
    code_phase, doppler = 502.6, -420.0
    after, pause, gap = 8, 50_000, 4096
    n = samples_needed(search, 2 * 3 * 2 + 5 * 2)
    path = os.path.join(workdir, "dwell_restart.bin")
    print(f"[{search.name}] generating {n} samples", flush=True)
    model.make_signal(path, n, search.chips, CA_RATE, code_phase, doppler, 45.0, 21)
    lines = search.writes() + ["pool 9", "start", f"restart {after} {pause}", "wait_done"] + \
        [f"r {a:x}" for a in RESULT_REGS]
    rc, log = run_bench(binary, search, path, lines, 40_000_000)
    chk.check(rc == 0, f"bench exit {rc}")
    restart = re.search(r"restart sample=(\d+)", log)
    if rc != 0 or restart is None:
        chk.check(False, "time base restarted")
        print(log[-2000:])
        return chk.failures
    regs, captures, handoff, done, lead = parse(log)

    # Captures after the restart count from zero on the same sample stream
    base = int(restart.group(1))
    before = len(re.findall(r"capture count=", log[:restart.start()]))
    positions = [(c + (base if k >= before else 0), f) for k, (c, f) in enumerate(captures)]
    chk.check(before == after, f"{before} captures before the restart, expected {after}")

    # The next capture follows the gap in frames received, across the stopped time base
    cap_len = (20480 // (search.coh_len * search.two_l)) * search.coh_len * search.two_l
    if len(positions) > after:
        line = positions[0]
        start = ((positions[after - 1][0] - line[0]) * search.resample + line[1]) // model.TWO32
        close = first_frame(search, line, start + cap_len)[0] - 1
        sample = start + cap_len
        while True:
            sample += search.two_l - sample % search.two_l
            frame, frac = first_frame(search, line, sample)
            if frame >= close + gap:
                break
        chk.check(positions[after] == (frame, frac),
                  f"capture {after + 1} at sample {positions[after][0]} (count "
                  f"{captures[after][0]}) expected {frame} ({frame - base})")

    # The search ends within the bound of its captures, its replays and the stop
    start_cycle = int(re.search(r"start cycle=(\d+)", log).group(1))
    frames_per_output = -(-model.TWO32 // search.resample)
    per_capture = gap + (search.two_l + cap_len + 1) * frames_per_output + 64
    bound = pause + regs[0x584] + 4096 + len(captures) * per_capture
    took = int(done.group(1)) - start_cycle if done else -1
    chk.check(0 < took <= bound, f"search took {took} cycles, bound {bound}")

    # Results against the model on the sample stream
    capture = model.Capture(path, 0, search.resample, search.shift, search.code_len)
    check_search(chk, search, capture, regs, captures, handoff, lead, 9, positions,
                 restarted=True)
    chk.check(done is not None and done.group(3) == "0", "no hand-off failure event")

    rate = CA_RATE * (1 + doppler / model.L1_HZ) / model.FS
    regs_abs = dict(regs)
    win = captures.index((regs[0x578] | (regs[0x57C] << 32), regs[0x580])) \
        if (regs[0x578] | (regs[0x57C] << 32), regs[0x580]) in captures else -1
    if win >= 0:
        regs_abs[0x578] = positions[win][0] & 0xFFFFFFFF
        regs_abs[0x57C] = positions[win][0] >> 32
        good, err, ferr = truth_check(chk, search, regs_abs, code_phase, rate, doppler)
        chk.check(good, f"found the signal, phase error {err:.3f} chip, frequency error "
                  f"{ferr:.0f} Hz")
    else:
        chk.check(False, "CAPTURE_COUNT names a capture of the search")
    os.remove(path)
    return chk.failures


def test_start_stopped(binary, workdir):
    """A search started while the time base is stopped, which then starts at count zero."""
    chk = Checker("start_stopped")
    lfsr, chips = model.glonass_code()
    search = Search("start_stopped", workdir, 511, lfsr, chips, 0.511e6, 5, 1, 2)
    code_phase, doppler = 97.7, -1130.0
    n = samples_needed(search, 1) + 1_000_000
    path = os.path.join(workdir, "start_stopped.bin")
    print(f"[{search.name}] generating {n} samples", flush=True)
    model.make_signal(path, n, chips, 0.511e6, code_phase, doppler, 48.0, 23)
    lines = search.writes() + ["pool 3", "restart 0 3000", "start", "wait_done"] + \
        [f"r {a:x}" for a in RESULT_REGS]
    rc, log = run_bench(binary, search, path, lines, 10_000_000)
    chk.check(rc == 0, f"bench exit {rc}")
    restart = re.search(r"restart sample=(\d+) cycle=(\d+)", log)
    start = re.search(r"start cycle=(\d+)", log)
    if rc != 0 or restart is None or start is None:
        chk.check(False, "time base stopped before the start and started after it")
        print(log[-2000:])
        return chk.failures
    chk.check(int(start.group(1)) < int(restart.group(2)),
              f"start at cycle {start.group(1)} while the frames are stopped (until cycle "
              f"{restart.group(2)})")
    regs, captures, handoff, done, lead = parse(log)
    base = int(restart.group(1))
    positions = [(c + base, f) for c, f in captures]
    capture = model.Capture(path, 0, search.resample, search.shift, search.code_len)
    check_search(chk, search, capture, regs, captures, handoff, lead, 3, positions)
    os.remove(path)
    return chk.failures


def test_lfsr_upper(binary, workdir):
    """An LFSR search whose taps and INIT have bits above the stage count, which must not count."""
    chk = Checker("lfsr_upper")
    # Above bit 8: taps 13, 11 and 9, INIT 10 and 9, so INIT & taps holds bit 9 alone (odd)
    lfsr = [dict(taps=0x2B10, stages=9, init=0x07FF, reset_chip=0),
            dict(taps=0, stages=1, init=0, reset_chip=0)]
    chips = model.lfsr_chips(lfsr, 511)
    clean, _ = model.glonass_code()
    chk.check(np.array_equal(chips, model.lfsr_chips(clean, 511)),
              "code equal to that of the same LFSR without the upper bits")

    # Check that upper bits in the first feedback give another code, or the case proves nothing
    state = lfsr[0]["init"]
    wrong = []
    for k in range(511):
        if k:
            feedback = bin(state & lfsr[0]["taps"]).count("1") & 1
            state = ((state << 1) | feedback) & 0x1FF
        wrong.append((state >> 8) & 1)
    chk.check(not np.array_equal(chips, np.array(wrong)),
              "upper bits in the feedback change the code")

    search = Search("lfsr_upper", workdir, 511, lfsr, chips, 0.511e6, 5, 1, 2)
    code_phase, doppler = 388.2, 760.0
    n = samples_needed(search, 1) + 1_000_000
    path = os.path.join(workdir, "lfsr_upper.bin")
    print(f"[{search.name}] generating {n} samples", flush=True)
    model.make_signal(path, n, chips, 0.511e6, code_phase, doppler, 48.0, 24)
    lines = search.writes() + ["pool 8", "start", "wait_done"] + [f"r {a:x}" for a in RESULT_REGS]
    rc, log = run_bench(binary, search, path, lines, 10_000_000)
    chk.check(rc == 0, f"bench exit {rc}")
    if rc != 0:
        print(log[-2000:])
        return chk.failures
    regs, captures, handoff, done, lead = parse(log)
    capture = model.Capture(path, 0, search.resample, search.shift, search.code_len)
    check_search(chk, search, capture, regs, captures, handoff, lead, 8)
    chk.check((regs[0x570] >> 4) & 1 and handoff is not None, "detected and handed off")
    rate = 0.511e6 * (1 + doppler / model.L1_HZ) / model.FS
    good, err, ferr = truth_check(chk, search, regs, code_phase, rate, doppler)
    chk.check(good, f"found the signal, phase error {err:.3f} chip, frequency error {ferr:.0f} Hz")
    os.remove(path)
    return chk.failures


def test_empty_grid(binary, workdir):
    """A signal that requantizes to zero in every output sample: no detection, no hand-off."""
    chk = Checker("empty_grid")
    lfsr, chips = model.glonass_code()
    search = Search("empty_grid", workdir, 511, lfsr, chips, 10.23e6, 3, 1, 2, thresh=0x20)
    # Two frames per output sample, each at most 9 after the mixer, so (s + 64) >> 7 is 0
    search.resample = 1 << 31
    search.shift = 7
    n = samples_needed(search, 1)
    path = os.path.join(workdir, "empty_grid.bin")
    print(f"[{search.name}] generating {n} samples", flush=True)
    model.make_signal(path, n, chips, 10.23e6, 123.4, 500.0, 60.0, 25)
    lines = search.writes() + ["pool 5", "start", "wait_done", "run 200"] + \
        [f"r {a:x}" for a in RESULT_REGS]
    rc, log = run_bench(binary, search, path, lines, 2_000_000)
    chk.check(rc == 0, f"bench exit {rc}")
    if rc != 0:
        print(log[-2000:])
        return chk.failures
    regs, captures, handoff, done, lead = parse(log)
    capture = model.Capture(path, 0, search.resample, search.shift, search.code_len)
    peaks = check_search(chk, search, capture, regs, captures, handoff, lead, 5)
    if peaks is not None:
        floor = model.noise_floor([np.zeros(search.two_l, dtype=np.int64)], search.two_l, 1)
        chk.check(peaks[0]["mag"] == 0 and regs[0x574] == floor == 0,
                  f"model grid empty (peak 0 N {peaks[0]['mag']}, NOISE_FLOOR {regs[0x574]})")
    status = regs.get(0x570, 0)
    chk.check(status & 0x7F == 0x02, f"status 0x{status:x}: DONE without DETECT, HO_DONE or HO_OK")
    chk.check(handoff is None and done is not None and done.group(3) == "0",
              "no hand-off presented and no hand-off failure event")
    os.remove(path)
    return chk.failures


CONFIG_REGS = list(range(0x504, 0x568, 4))


def test_busy_writes(binary, workdir):
    """Every configuration write while BUSY is refused and changes nothing the search uses."""
    chk = Checker("busy_writes")
    lfsr, chips = model.glonass_code()
    search = Search("busy_writes", workdir, 511, lfsr, chips, 0.511e6, 5, 1, 2)
    code_phase, doppler = 301.2, 870.0
    n = samples_needed(search, 1) + 1_000_000
    path = os.path.join(workdir, "busy_writes.bin")
    print(f"[{search.name}] generating {n} samples", flush=True)
    model.make_signal(path, n, chips, 0.511e6, code_phase, doppler, 48.0, 22)

    # Values that a search would notice, each allowed by its register's own rules
    other = {0x520: 0x20000000, 0x51C: 0x01000000, 0x508: 1023, 0x52C: 0x10203,
             0x538: (2 << 8) | (4 << 16)}
    writes = [f"werr {a:x} {other.get(a, 0x5A5A5A5A):x}" for a in CONFIG_REGS]
    reads = [f"r {a:x}" for a in CONFIG_REGS]
    lines = search.writes() + ["pool 6"] + reads + ["start"] + writes + ["w 500 0"] + reads + \
        ["wait_handoff", f"werr {BASE + 0x20:x} 20000000", f"werr {BASE + 0x44:x} 1",
         "wait_done"] + [f"r {a:x}" for a in RESULT_REGS] + \
        [f"w {BASE + 0x20:x} 20000000", f"r {BASE + 0x20:x}"]
    rc, log = run_bench(binary, search, path, lines, 10_000_000)
    chk.check(rc == 0, f"bench exit {rc} (every write while BUSY refused, the write after DONE "
              "taken)")
    if "handoff presented" not in log or "done cycle" not in log:
        print(log[-2000:])
        chk.check(False, "search ran to its hand-off and done")
        return chk.failures
    values = [(int(m.group(1), 16), int(m.group(2), 16))
              for m in re.finditer(r"reg 0x([0-9a-f]+) = 0x([0-9a-f]+)", log)]
    first = values[:len(CONFIG_REGS)]
    second = values[len(CONFIG_REGS):2 * len(CONFIG_REGS)]
    chk.check(first == second, "configuration unchanged by the refused writes")
    chk.check(values[-1] == (0x520, 0x20000000), f"write after DONE taken ({values[-1]})")
    tail = log[log.index("done cycle"):]
    regs, captures, handoff, done, lead = parse(tail)
    _, captures, handoff, _, lead = parse(log)
    capture = model.Capture(path, 0, search.resample, search.shift, search.code_len)
    check_search(chk, search, capture, regs, captures, handoff, lead, 6)
    os.remove(path)
    return chk.failures


def write_code_memory(path, chips, slot):
    with open(path, "w") as handle:
        for w in range((len(chips) + 31) // 32):
            word = 0
            for b in range(32):
                k = 32 * w + b
                if k < len(chips):
                    word |= int(chips[k]) << b
            handle.write(f"{320 * slot + w:x} {word:x}\n")


def test_511(binary, workdir):
    """A 511-chip memory-code search, a command while busy and a full hand-off pool."""
    chk = Checker("code_511")
    lfsr, chips = model.glonass_code()
    search = Search("code_511", workdir, 511, lfsr, chips, 0.511e6, 5, 1, 2, code_src=1,
                    mem_slot=3)
    codemem = os.path.join(workdir, "code_511.mem")
    write_code_memory(codemem, chips, 3)
    code_phase, doppler = 123.6, -620.0
    n = samples_needed(search, 1) + 1_000_000
    path = os.path.join(workdir, "code_511.bin")
    print(f"[{search.name}] generating {n} samples", flush=True)
    model.make_signal(path, n, chips, 0.511e6, code_phase, doppler, 48.0, 12)
    lines = search.writes() + ["pool -1", "start", "run 2000", "start", "r 570",
                               f"werr {BASE + 0x2C:x} 10105", "wait_done"] + \
        [f"r {a:x}" for a in RESULT_REGS]
    rc, log = run_bench(binary, search, path, lines, 20_000_000, codemem)
    chk.check(rc == 0, f"bench exit {rc}")
    if rc != 0:
        print(log[-2000:])
        return chk.failures
    regs, captures, handoff, done, lead = parse(log)
    busy_status = [int(m.group(1), 16) for m in re.finditer(r"reg 0x570 = 0x([0-9a-f]+)", log)]
    chk.check((busy_status[0] & 0x5) == 0x5, f"start while busy: status 0x{busy_status[0]:x} "
              "shows BUSY and ERROR")
    capture = model.Capture(path, 0, search.resample, search.shift, search.code_len)
    check_search(chk, search, capture, regs, captures, handoff, lead, -1)
    chk.check(done is not None and done.group(3) == "1", "hand-off failure event raised")
    status = regs[0x570]
    chk.check((status & 0x2) and not (status & 0x1), f"search done, status 0x{status:x}")
    rate = 0.511e6 * (1 + doppler / model.L1_HZ) / model.FS
    good, err, ferr = truth_check(chk, search, regs, code_phase, rate, doppler)
    chk.check(good, f"found the signal, phase error {err:.3f} chip, frequency error {ferr:.0f} Hz")
    return chk.failures


def boc_second_capture(search, first):
    """First capture of run 1 by the step frame rule, from run 0's single capture."""
    count0, frac0 = first
    period_len = search.coh_len * search.two_l
    cap_len = (20480 // period_len) * period_len
    last = first_frame(search, first, cap_len)[0] - 1
    replays = -(-search.two_l // CELLS) * search.num_bins + 2
    step = last + replays * 4096

    # Find the first index-0 output after the step frame, whose advance adds half an output sample
    def opens(m, offset):
        return count0 + max(0, -(-(m * model.TWO32 - offset - frac0) // search.resample))

    m = max(0, search.two_l * ((step - count0) * search.resample // (search.two_l * model.TWO32) - 1))
    while True:
        frame = opens(m, 1 << 31)
        if frame <= step:
            frame = step + 1 if opens(m, 0) > step else frame
        if frame > step:
            break
        m += search.two_l
    frac = (frac0 + (frame - count0) * search.resample + (1 << 31)) % model.TWO32
    return step, (frame, frac)


def check_boc_runs(chk, search, path, captures, regs):
    """Both runs against the model on the captures of the specification, and the kept run."""
    step, second = boc_second_capture(search, captures[0])
    print(f"[{search.name}] step frame {step}, run 1 capture expected at {second[0]}/{second[1]}",
          flush=True)
    if len(captures) > 1:
        chk.check(captures[1] == second, f"run 1 capture {captures[1][0]}/{captures[1][1]} expected "
                  f"{second[0]}/{second[1]}")
    capture = model.Capture(path, 0, search.resample, search.shift, search.code_len)
    runs = []
    for run, position in enumerate((captures[0], second)):
        try:
            peaks, floor, _, _ = expected_search(search, capture, [position], boc=True)
        except (AssertionError, IndexError) as error:
            chk.check(False, f"model cannot rebuild the capture of run {run} ({error!r})")
            return
        runs.append((peaks, floor, position))
        print(f"[{search.name}] run {run}: peak 0 {peaks[0]}, floor {floor}", flush=True)
    kept = 1 if runs[1][0][0]["mag"] > runs[0][0][0]["mag"] else 0
    peaks, floor, (count, frac) = runs[kept]
    got = peaks_from(regs)
    for k in range(4):
        chk.check(got[k] == peaks[k], f"peak {k} {got[k]} expected {peaks[k]}")
    chk.check(regs[0x574] == floor, f"noise floor {regs[0x574]} expected {floor}")
    got_count = regs[0x578] | (regs[0x57C] << 32)
    chk.check(got_count == count and regs[0x580] == frac,
              f"capture count {got_count}/{regs[0x580]} expected {count}/{frac}")
    detect = model.detect(peaks[0]["mag"], search.thresh, floor)
    chk.check(((regs[0x570] >> 4) & 1) == detect, f"detect {(regs[0x570] >> 4) & 1} expected {int(detect)}")
    chk.check(((regs[0x570] >> 7) & 1) == kept, f"kept run {(regs[0x570] >> 7) & 1} expected {kept}")


def test_boc(binary, workdir):
    """A BOC(1,1) search runs twice, a quarter chip apart, and keeps the stronger run."""
    chk = Checker("boc")
    lfsr, chips = model.glonass_code()
    search = Search("boc", workdir, 511, lfsr, chips, 0.511e6, 5, 1, 2, ho_en=False)
    path = os.path.join(workdir, "boc.bin")
    code_phase, doppler = 200.25, 410.0
    n = 2 * samples_needed(search, 1) + 1_000_000
    model.make_signal(path, n, chips, 0.511e6, code_phase, doppler, 48.0, 14, boc=True)
    lines = search.writes() + [f"w {BASE + 0x04:x} {(1 << 2) | (3 << 4):x}", "start",
                               "wait_done"] + [f"r {a:x}" for a in RESULT_REGS]
    rc, log = run_bench(binary, search, path, lines, 10_000_000)
    chk.check(rc == 0, f"bench exit {rc}")
    regs, captures, _, _, _ = parse(log)
    chk.check(len(captures) == 2, f"two captures, one per run ({len(captures)})")
    if captures and 0x570 in regs:
        check_boc_runs(chk, search, path, captures, regs)
    rate = 0.511e6 * (1 + doppler / model.L1_HZ) / model.FS
    if 0x578 in regs:
        good, err, ferr = truth_check(chk, search, regs, code_phase, rate, doppler)
        chk.check(good, f"found the signal in run {(regs[0x570] >> 7) & 1}, phase error "
                  f"{err:+.3f} chip, frequency error {ferr:+.0f} Hz")
    os.remove(path)
    return chk.failures


def test_far_bins(binary, workdir):
    """Two copies of one code 64 bins apart at the same phase keep both peaks."""
    chk = Checker("far_bins")
    lfsr, chips = model.glonass_code()
    search = Search("far_bins", workdir, 511, lfsr, chips, 0.511e6, 81, 1, 2, ho_en=False)
    code_phase, near_freq, far_freq = 77.4, -64, 64
    path = os.path.join(workdir, "far_bins.bin")
    n = samples_needed(search, 1)
    print(f"[{search.name}] generating {n} samples", flush=True)
    model.make_signal(path, n, chips, 0.511e6, code_phase, near_freq * SNAP_STEP_HZ / 2, 48.0, 15,
                      extra=[(far_freq * SNAP_STEP_HZ / 2, 45.0)])
    lines = search.writes() + ["start", "wait_done"] + [f"r {a:x}" for a in RESULT_REGS]
    rc, log = run_bench(binary, search, path, lines, 5_000_000)
    chk.check(rc == 0, f"bench exit {rc}")
    if rc != 0:
        print(log[-2000:])
        return chk.failures
    regs, captures, handoff, done, lead = parse(log)
    capture = model.Capture(path, 0, search.resample, search.shift, search.code_len)
    peaks = check_search(chk, search, capture, regs, captures, handoff, lead, -1)

    # Check that the model list holds both copies, or the case proves nothing
    if peaks is not None:
        bins = {(f + search.num_bins - 1) // 2 for f in (near_freq, far_freq)}
        listed = {p["bin"] for p in peaks}
        chk.check(bins <= listed, f"model peak list holds bins {sorted(bins)} ({sorted(listed)})")
    os.remove(path)
    return chk.failures


def test_refused(binary, workdir):
    """A 2 ms coherent length on a 10.23 Mcps code is refused."""
    chk = Checker("refused")
    lfsr = [dict(taps=0x3, stages=13, init=0x1FFF, reset_chip=8190),
            dict(taps=0x1B, stages=13, init=0x1FFF, reset_chip=0)]
    search = Search("refused", workdir, 10230, lfsr, np.zeros(10230, dtype=np.int64), 10.23e6,
                    41, 2, 1)
    path = os.path.join(workdir, "refused.bin")
    np.zeros(2 * 200_000, dtype=np.int8).tofile(path)
    lines = search.writes() + ["start", "run 400", "r 570", "r 584"]
    rc, log = run_bench(binary, search, path, lines, 1_000_000)
    chk.check(rc == 0, f"bench exit {rc}")
    regs, _, _, _, _ = parse(log)
    status = regs.get(0x570, 0)
    chk.check(status & 0x8 and not status & 0x1 and not status & 0x2,
              f"status 0x{status:x} shows REFUSED, not BUSY or DONE")
    chk.check("capture" not in log, "no capture taken")
    return chk.failures


def test_srst(binary, workdir):
    """Soft resets with a code SRAM read and then a hand-off in flight, then a full search."""
    chk = Checker("soft_reset")
    lfsr, chips = model.glonass_code()
    search = Search("soft_reset", workdir, 511, lfsr, chips, 0.511e6, 5, 1, 2, code_src=1,
                    mem_slot=5)
    codemem = os.path.join(workdir, "soft_reset.mem")
    write_code_memory(codemem, chips, 5)
    code_phase, doppler = 40.0, 300.0
    path = os.path.join(workdir, "soft_reset.bin")
    n = 3 * samples_needed(search, 1)
    print(f"[{search.name}] generating {n} samples", flush=True)
    model.make_signal(path, n, chips, 0.511e6, code_phase, doppler, 48.0, 13)
    lines = search.writes() + ["pool 9", "start", "srst_code", "r 570", "start", "srst_handoff",
                               "r 570", "start", "wait_done"] + [f"r {a:x}" for a in RESULT_REGS]
    rc, log = run_bench(binary, search, path, lines, 5_000_000, codemem)
    chk.check(rc == 0, f"bench exit {rc}")
    requests = re.findall(r"srst request cycle=\d+ code_reads=(\d+) code_req=(\d) handoff=(\d)", log)
    releases = re.findall(r"srst done busy=(\d) cycle=\d+ code_reads=(\d+) code_req=(\d) "
                          r"handoff=(\d) handoffs_answered=(\d+)", log)
    status = [int(m.group(1), 16) for m in re.finditer(r"reg 0x570 = 0x([0-9a-f]+)", log)]
    if len(requests) != 2 or len(releases) != 2 or len(status) < 3:
        chk.check(False, f"two soft resets and three status reads ({len(requests)}, "
                  f"{len(releases)}, {len(status)})")
        print(log[-2000:])
        return chk.failures

    # Reset with a code read in flight: held until the read is answered
    chk.check(int(requests[0][0]) > 0, f"code reads in flight at the first soft reset "
              f"({requests[0][0]})")
    busy, reads, presented, _, _ = releases[0]
    chk.check(busy == "0" and reads == "0" and presented == "0",
              f"first soft reset ends with no code read left (reads {reads}, request {presented})")
    chk.check(not status[0] & 1, f"first soft reset clears BUSY (status 0x{status[0]:x})")

    # Reset with a hand-off presented: held until the channels answer it
    chk.check(requests[1][2] == "1", "hand-off presented at the second soft reset")
    busy, _, _, presented, answered = releases[1]
    chk.check(busy == "0" and presented == "0" and answered == "1",
              f"second soft reset ends after the hand-off is answered (answered {answered}, "
              f"request {presented})")
    chk.check(not status[1] & 1, f"second soft reset clears BUSY (status 0x{status[1]:x})")

    # Search after both resets, against the model
    tail = log[log.rindex("start cycle="):]
    regs, captures, handoff, done, lead = parse(tail)
    chk.check(status[-1] & 2 and not status[-1] & 1, f"search after the soft resets completes "
              f"(status 0x{status[-1]:x})")
    capture = model.Capture(path, 0, search.resample, search.shift, search.code_len)
    check_search(chk, search, capture, regs, captures, handoff, lead, 9)
    os.remove(path)
    return chk.failures


def test_frame_12(binary, workdir):
    """A C/A search with one frame every 12 cycles, as at the top level."""
    chk = Checker("frame_12")
    search = ca_search(workdir, "frame_12", 11, 5, 1, 2)
    code_phase, doppler = 611.7, 320.0
    n = samples_needed(search, 1)
    path = os.path.join(workdir, "frame_12.bin")
    print(f"[{search.name}] generating {n} samples", flush=True)
    model.make_signal(path, n, search.chips, CA_RATE, code_phase, doppler, 45.0, 16)
    # Start after one whole output sample at the written rate, because the resampler runs before the
    # rates are set and the model assumes one rate from the capture's first frame on
    lines = search.writes() + ["pool 4", f"run {12 * 256}", "start", "wait_done"] + \
        [f"r {a:x}" for a in RESULT_REGS]
    rc, log = run_bench(binary, search, path, lines, 12 * n, frame_cycles=12)
    chk.check(rc == 0, f"bench exit {rc}")
    if rc != 0:
        print(log[-2000:])
        return chk.failures
    regs, captures, handoff, done, lead = parse(log)
    capture = model.Capture(path, 0, search.resample, search.shift, search.code_len)
    check_search(chk, search, capture, regs, captures, handoff, lead, 4)
    rate = CA_RATE * (1 + doppler / model.L1_HZ) / model.FS
    good, err, ferr = truth_check(chk, search, regs, code_phase, rate, doppler)
    chk.check(good, f"found the signal, phase error {err:.3f} chip, frequency error {ferr:.0f} Hz")
    os.remove(path)
    return chk.failures


# Exact ties, made by a memory code that repeats every period half-chips, so that every cell's sum
# equals that of the cell one period on. One sample per frame keeps the capture short, and the
# signal is strong because each search integrates a single code period.
TIE_SIGNAL_WORD = 3 << 23
TIE_RATE = 0xFFFFFFFF


def tie_geometry(name):
    """Code length, tie period and wanted phase of the lowest tied cell, scaled to the cells.

    tie_streams ties a cell of stream 0 with one of stream 2 that drains earlier, tie_within ties
    two cells of every stream, and the code of srst_drain does not repeat."""
    if name == "tie_streams":
        return 768, 3 * CELLS // 8, 3 * CELLS // 16
    if name == "tie_within":
        return 1024, CELLS // 8, CELLS // 16
    return 768, 768, 3 * CELLS // 16


def tie_search(name, workdir):
    two_l, period, target = tie_geometry(name)
    chips = model.repeated_code(period // 2, two_l // period, 31 + period)
    lfsr, _ = model.glonass_code()
    # Set the rates after construction, because one half-chip per frame has no 32-bit rate word
    search = Search(name, workdir, two_l // 2, lfsr, chips, CA_RATE, 1, 1, 1, code_src=1,
                    mem_slot=7, ho_en=False)
    search.chip_rate = model.FS / 2
    search.resample = TIE_RATE
    search.shift = 1
    search.bin_step = (1 << 32) // two_l
    search.bin_centre = TIE_SIGNAL_WORD
    codemem = os.path.join(workdir, f"{name}.mem")
    write_code_memory(codemem, chips, 7)
    return search, codemem, period, target


def tie_code_phase(search, binary, codemem, target):
    """Code phase in chips that puts the signal at phase target of the search's first capture.

    The capture times do not depend on the samples, so a run on an empty file finds the first
    capture, and the half-chip index wraps every 2L frames at one frame per output sample."""
    path = os.path.join(search.workdir, f"{search.name}_empty.bin")
    np.zeros(2, dtype=np.int8).tofile(path)
    rc, log = run_bench(binary, search, path, search.writes() + ["start", "wait_done"], 400_000,
                        codemem)
    _, captures, _, _, _ = parse(log)
    if rc != 0 or not captures:
        return None
    count = captures[0][0]
    return ((-(target + count)) % search.two_l) / 2


def make_tie_signal(search, code_phase, samples):
    path = os.path.join(search.workdir, f"{search.name}.bin")
    doppler = TIE_SIGNAL_WORD / model.TWO32 * model.FS
    print(f"[{search.name}] generating {samples} samples, code phase {code_phase} chips", flush=True)
    model.make_signal(path, samples, search.chips, model.FS / 2, code_phase, doppler, 70.0, 41,
                      carrier_hz=float("inf"))
    return path


def tied_cells(search, capture, count, frac, u):
    """Cells of the pass of the largest sum that share the largest sum, at frequency index u."""
    period_len = search.coh_len * search.two_l
    snap = capture.snapshot(count, frac, (20480 // period_len) * period_len)
    total = model.dwell([snap], u, dict(bin_centre=search.bin_centre, bin_step=search.bin_step),
                        model.replica(search.chips, False), period_len, search.ncoh)
    lo = (int(np.argmax(total)) // CELLS) * CELLS
    segment = total[lo:min(lo + CELLS, search.two_l)]
    return [lo + int(c) for c in np.flatnonzero(segment == segment.max())]


def describe(phases):
    return ", ".join("{} (stream {}, cycle {})".format(p, *model.drain_order(p, CELLS)[::-1])
                     for p in phases)


def check_tie_shape(chk, name, ties, what):
    """The case proves its rule only when the model's maximum is tied as planned."""
    streams = [model.drain_order(p, CELLS)[1] for p in ties]
    first = min(ties, key=lambda p: model.drain_order(p, CELLS))
    chk.check(len(ties) >= 2, f"{what} tied at {describe(ties)}")
    if name == "tie_streams":
        chk.check(len(set(streams)) >= 2 and first != min(ties),
                  f"{what}: lowest phase {min(ties)} drains after phase {first} of another stream")
    else:
        chk.check(len(streams) > len(set(streams)),
                  f"{what}: two tied cells in one stream")


def test_tie(binary, workdir, name):
    """Tied maxima in the peak list (signal in the grid bin) and in the refinement (signal half a
    bin above it)."""
    chk = Checker(name)
    search, codemem, period, target = tie_search(name, workdir)
    code_phase = tie_code_phase(search, binary, codemem, target)
    if code_phase is None:
        chk.check(False, "calibration run took a capture")
        return chk.failures
    path = make_tie_signal(search, code_phase, 120_000)
    centres = [TIE_SIGNAL_WORD, TIE_SIGNAL_WORD - search.bin_step // 2]
    lines = search.writes() + ["start", "wait_done"] + [f"r {a:x}" for a in RESULT_REGS] + \
        [f"w {BASE + 0x24:x} {centres[1]:x}", "start", "wait_done"] + \
        [f"r {a:x}" for a in RESULT_REGS]
    rc, log = run_bench(binary, search, path, lines, 400_000, codemem)
    chk.check(rc == 0, f"bench exit {rc}")
    segments = log.split("start cycle=")[1:]
    if rc != 0 or len(segments) != 2:
        print(log[-2000:])
        chk.check(False, f"two searches ran ({len(segments)})")
        return chk.failures
    capture = model.Capture(path, 0, search.resample, search.shift, search.code_len)
    for run, (centre, segment) in enumerate(zip(centres, segments)):
        search.bin_centre = centre
        what = "grid" if run == 0 else "refinement"
        regs, captures, handoff, _, lead = parse(segment)
        if len(captures) != 1:
            chk.check(False, f"{what} search took one capture ({len(captures)})")
            continue
        count, frac = captures[0]
        ties = tied_cells(search, capture, count, frac, run)
        check_tie_shape(chk, name, ties, f"{what} search maximum")
        peaks = check_search(chk, search, capture, regs, captures, handoff, lead, -1)
        if peaks is None:
            continue
        if run == 0:
            chk.check(peaks[0]["phase"] == min(ties) and peaks[0]["freq"] == 0,
                      f"model peak 0 is the lowest tied phase {min(ties)} of the grid")
        else:
            chk.check(peaks[0]["phase"] == min(ties) and peaks[0]["freq"] == 1,
                      f"model peak 0 is refined to the lowest tied phase {min(ties)} at u = +1")
    os.remove(path)
    return chk.failures


def test_tie_streams(binary, workdir):
    return test_tie(binary, workdir, "tie_streams")


def test_tie_within(binary, workdir):
    return test_tie(binary, workdir, "tie_within")


def srst_points(peak):
    """Soft reset points: drain kind, drain number and the drain index taken with the reset,
    around the drain cycle of the signal's cell."""
    last = CELLS // 4 - 1
    cycle, _ = model.drain_order(peak, CELLS)
    return [("grid", 0, 0), ("grid", 0, cycle), ("grid", 0, last), ("refine", 0, cycle),
            ("refine", 1, 0), ("refine", 1, cycle - 1), ("refine", 1, cycle),
            ("refine", 1, cycle + 1), ("refine", 1, last)]


def test_srst_drain(binary, workdir):
    """Soft resets inside the grid and refinement drains keep the result registers."""
    chk = Checker("srst_drain")
    search, codemem, period, target = tie_search("srst_drain", workdir)
    search.bin_centre = TIE_SIGNAL_WORD - search.bin_step // 2
    code_phase = tie_code_phase(search, binary, codemem, target)
    if code_phase is None:
        chk.check(False, "calibration run took a capture")
        return chk.failures
    path = make_tie_signal(search, code_phase, 400_000)
    points = srst_points(target)
    reads = [f"r {a:x}" for a in RESULT_REGS]
    lines = search.writes() + ["start", "wait_done"] + reads
    for kind, number, offset in points:
        lines += ["start", f"srst_drain {kind} {number} {offset}"] + reads + ["run 2000"] + reads
    lines += ["start", "wait_done"] + reads
    rc, log = run_bench(binary, search, path, lines, 1_000_000, codemem)
    chk.check(rc == 0, f"bench exit {rc}")
    segments = log.split("start cycle=")[1:]
    if rc != 0 or len(segments) != len(points) + 2:
        print(log[-2000:])
        chk.check(False, f"{len(points) + 2} searches ran ({len(segments)})")
        return chk.failures
    capture = model.Capture(path, 0, search.resample, search.shift, search.code_len)

    # Search before the resets, whose refinement must move peak 0 for the resets to show anything
    regs, captures, handoff, _, lead = parse(segments[0])
    peaks = check_search(chk, search, capture, regs, captures, handoff, lead, -1)
    if peaks is not None:
        chk.check(peaks[0]["phase"] == target and peaks[0]["freq"] == 1,
                  f"model peak 0 at phase {target} refined to u = +1")

    # Each reset: the drain in flight, then the registers against the model of the reset
    for (kind, number, offset), segment in zip(points, segments[1:-1]):
        label = f"{kind} drain {number} index {offset}"
        taken = re.search(r"srst drain kind=\w+ number=\d+ offset=\d+ cycle=\d+ valid=(\d) "
                          r"index=(\d+)", segment)
        before = {int(m.group(1), 16): int(m.group(2), 16)
                  for m in re.finditer(r"before 0x([0-9a-f]+) = 0x([0-9a-f]+)", segment)}
        flags = re.search(r"before detect=(\d) run=(\d)", segment)
        values = [(int(m.group(1), 16), int(m.group(2), 16))
                  for m in re.finditer(r"reg 0x([0-9a-f]+) = 0x([0-9a-f]+)", segment)]
        done = re.search(r"srst done busy=(\d)", segment)
        if not taken or not flags or not done or len(values) != 2 * len(RESULT_REGS):
            chk.check(False, f"{label}: reset taken and registers read twice")
            continue
        chk.check(taken.group(1) == "1" and int(taken.group(2)) == offset,
                  f"{label}: reset taken with drain index {taken.group(2)} in flight")
        after = dict(values[:len(RESULT_REGS)])
        later = dict(values[len(RESULT_REGS):])
        expected = model.soft_reset(before)
        chk.check(done.group(1) == "0" and not after[0x570] & 1,
                  f"{label}: BUSY clear after the reset (status 0x{after[0x570]:x})")
        changed = [f"0x{a:x} 0x{expected[a]:x} -> 0x{after[a]:x}" for a in sorted(expected)
                   if after[a] != expected[a]]
        chk.check(not changed, f"{label}: results as before the reset"
                  + (f" ({', '.join(changed)})" if changed else ""))
        status_flags = ((after[0x570] >> 4) & 1, (after[0x570] >> 7) & 1)
        chk.check(status_flags == (int(flags.group(1)), int(flags.group(2))),
                  f"{label}: DETECT and RUN {status_flags} as before the reset")
        moved = [f"0x{a:x}" for a in RESULT_REGS if later[a] != after[a]]
        chk.check(not moved, f"{label}: registers unchanged 2,000 cycles later"
                  + (f" ({', '.join(moved)})" if moved else ""))

    # Search after the resets
    regs, captures, handoff, _, lead = parse(segments[-1])
    check_search(chk, search, capture, regs, captures, handoff, lead, -1)
    os.remove(path)
    return chk.failures


def check_quiet(chk, log):
    # The peak and snapshot clocks stop between searches
    quiet = re.search(r"quiet cycles=(\d+) peak_edges=(\d+) snapshot_edges=(\d+) "
                      r"total_peak=(\d+) total_snapshot=(\d+)", log)
    chk.check(quiet is not None, "idle clock edges reported")
    if quiet is None:
        return
    cycles, peak, snap, total_peak, total_snap = (int(v) for v in quiet.groups())
    print(f"idle clocks: {peak} peak and {snap} snapshot edges in {cycles} idle cycles "
          f"({total_peak} and {total_snap} edges in the run)")
    chk.check(peak == 0 and snap == 0, "peak and snapshot clocks stopped between searches")
    chk.check(total_peak > 0 and total_snap > 0, "peak and snapshot clocks ran in the search")


def trial(binary, workdir, seed, keep=False):
    rng = np.random.default_rng(1000 + seed)
    prn = int(rng.integers(1, 33))
    code_phase = float(rng.uniform(0, 1023))
    doppler = float(rng.uniform(-10000, 10000))
    search = ca_search(workdir, f"trial_{seed}", prn, 41, 1, 10, ho_en=False)
    path = os.path.join(workdir, f"trial_{seed}.bin")
    n = samples_needed(search, 1)
    model.make_signal(path, n, search.chips, CA_RATE, code_phase, doppler, 40.0, seed)
    lines = search.writes() + ["start", "wait_done"] + [f"r {a:x}" for a in RESULT_REGS] + \
        ["quiet 300"]
    rc, log = run_bench(binary, search, path, lines, 4_000_000)
    if not keep:
        os.remove(path)
    return search, rc, log, code_phase, doppler, path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["test", "peak", "speed", "trials"])
    parser.add_argument("--bench", required=True)
    parser.add_argument("--workdir", required=True)
    parser.add_argument("--trials", type=int, default=20)
    parser.add_argument("--first", type=int, default=0)
    parser.add_argument("--only", default="")
    parser.add_argument("--cells", type=int, default=1024)
    parser.add_argument("--stop-on-error", action="store_true", help="end the test run at the first failing case")
    args = parser.parse_args()
    global CELLS
    CELLS = args.cells
    os.makedirs(args.workdir, exist_ok=True)
    if not os.access(args.bench, os.X_OK):
        print(f"FAIL: bench {args.bench} is missing")
        return 1

    if args.mode in ("test", "peak"):
        tests = dict(refused=test_refused, code_511=test_511, soft_reset=test_srst,
                     boc=test_boc, dwell_3ms_x4=test_multi, far_bins=test_far_bins,
                     frame_12=test_frame_12, dwell_restart=test_restart,
                     start_stopped=test_start_stopped, busy_writes=test_busy_writes,
                     lfsr_upper=test_lfsr_upper, empty_grid=test_empty_grid)
        title = "acq_test"
        if args.mode == "peak":
            title = "acq_peak_test"
            tests = dict(tie_streams=test_tie_streams, tie_within=test_tie_within,
                         srst_drain=test_srst_drain)
        unknown = set(args.only.split()) - set(tests)
        if unknown:
            print(f"FAIL: no {title} case {' '.join(sorted(unknown))}")
            return 1
        failures = 0
        for name, func in tests.items():
            if args.only and name not in args.only.split():
                continue
            print(f"== {name}", flush=True)
            failures += func(args.bench, args.workdir)
            if failures and args.stop_on_error:
                print(f"{title}: stopped after {name}", flush=True)
                break
        print(f"{title}: {failures} failure(s)")
        return 1 if failures else 0

    if args.mode == "speed":
        chk = Checker("speed")
        search, rc, log, code_phase, doppler, path = trial(args.bench, args.workdir, 0, keep=True)
        chk.check(rc == 0, f"bench exit {rc}")
        if rc != 0:
            print(log[-2000:])
            return 1
        regs, captures, handoff, done, lead = parse(log)
        cycles = regs[0x584]
        bench_cycles = int(done.group(2))
        print(f"search cycles: SEARCH_CYCLES={cycles}, capture end to done={bench_cycles}, "
              f"limit {SEARCH_CYCLE_LIMIT}")
        chk.check(bench_cycles <= SEARCH_CYCLE_LIMIT, "full C/A search within 4 ms of core time")
        chk.check(0 <= bench_cycles - cycles <= 4096,
                  "SEARCH_CYCLES agrees with the bench count less the first replica load")
        gate = re.search(r"array clock cycles=(\d+) running=(\d)", log)
        gate_cycles = int(gate.group(1)) if gate else -1
        print(f"array clock: {gate_cycles} cycles from start to done")
        chk.check(gate is not None and gate.group(2) == "0",
                  "array clock stopped after the search")
        chk.check(0 < gate_cycles <= bench_cycles,
                  "array clock stopped while the capture was taken")
        check_quiet(chk, log)
        capture = model.Capture(path, 0, search.resample, search.shift, search.code_len)
        check_search(chk, search, capture, regs, captures, handoff, lead, -1)
        rate = CA_RATE * (1 + doppler / model.L1_HZ) / model.FS
        good, err, ferr = truth_check(chk, search, regs, code_phase, rate, doppler)
        chk.check(good, f"found the signal, phase error {err:+.3f} chip, frequency error "
                  f"{ferr:+.0f} Hz")
        os.remove(path)
        return 1 if chk.failures else 0

    found = 0
    seeds = range(args.first, args.first + args.trials)
    for seed in seeds:
        search, rc, log, code_phase, doppler, _ = trial(args.bench, args.workdir, seed)
        chk = Checker(search.name)
        if rc != 0:
            chk.check(False, f"bench exit {rc}")
            continue
        regs, _, _, _, _ = parse(log)
        rate = CA_RATE * (1 + doppler / model.L1_HZ) / model.FS
        good, err, ferr = truth_check(chk, search, regs, code_phase, rate, doppler)
        found += int(good)
        chk.check(good, f"phase error {err:+.3f} chip, frequency error {ferr:+.0f} Hz "
                  f"(Doppler {doppler:+.0f} Hz)")
        print(f"trials: {found} of {seed - args.first + 1} found so far", flush=True)
    print(f"acq_trials: seeds {args.first} to {args.first + args.trials - 1}: {found} of "
          f"{args.trials} found the phase within half a chip and the bin within 250 Hz "
          "(at least 19 of 20 required)")
    if args.trials != 20:
        print("acq_trials: a partial run of the 20 seeds decides nothing")
        return 1
    return 0 if found >= 19 else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Acquisition result registers against a NumPy FFT search of the same captures."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "unit", "acq"))
import acq_model as model  # noqa: E402


def parse(path):
    params = dict(captures=[], peaks=[])
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            key, values = fields[0], fields[1:]
            if key == "samples" and len(values) == 1:
                params["samples"] = values[0]
            elif key == "search" and len(values) == 12:
                names = ["code_len", "boc", "coh_len", "ncoh", "num_bins", "bin_centre", "bin_step",
                         "excl", "shift", "resample", "prewipe", "thresh"]
                params.update({name: int(value) for name, value in zip(names, values)})
            elif key == "chips" and len(values) == 1:
                params["chips"] = np.array([int(c) for c in values[0]], dtype=np.int64)
            elif key == "capture" and len(values) == 2:
                params["captures"].append((int(values[0]), int(values[1])))
            elif key == "result" and len(values) == 4:
                params["detect"], params["floor"], params["count"], params["frac"] = (int(v) for v in values)
            elif key == "peak" and len(values) == 4:
                p, b, u, mag = (int(v) for v in values)
                params["peaks"].append(dict(phase=p, bin=b, freq=u, mag=mag))
            else:
                sys.exit(f"acq_grid: line {number} cannot be parsed: {line.strip()}")
    for name in ("samples", "code_len", "chips", "detect"):
        if name not in params:
            sys.exit(f"acq_grid: {name} missing from {path}")
    if len(params["peaks"]) != 4 or not params["captures"]:
        sys.exit("acq_grid: four peaks and at least one capture are needed")
    return params


def search(params, capture):
    """Grid, floor and refined peak 0 of one run, with the captures in the order the run takes them."""
    two_l = 2 * params["code_len"]
    rep = model.replica(params["chips"], bool(params["boc"]))
    period_len = params["coh_len"] * two_l
    per_capture = 20480 // period_len
    multi = params["ncoh"] > per_capture
    per_dwell = -(-params["ncoh"] // per_capture) if multi else 1
    cap_len = per_capture * period_len
    passes = (two_l + 1023) // 1024
    bins = dict(bin_centre=params["bin_centre"] & 0xFFFFFFFF, bin_step=params["bin_step"])
    captures = params["captures"]
    cache = {}

    def snapshot(index):
        if index >= len(captures):
            sys.exit(f"acq_grid: capture {index} needed, {len(captures)} given")
        if index not in cache:
            capture.check_alignment(captures[0], captures[index])
            cache[index] = capture.snapshot(captures[index][0], captures[index][1], cap_len)
        return cache[index]

    # Grid, each (pass, bin) on its own captures in a multi-capture dwell
    print(f"acq_grid: {passes} pass(es), {params['num_bins']} bins, {len(captures)} capture(s), "
          f"BOC {params['boc']}", flush=True)
    grid = [np.zeros(two_l, dtype=np.int64) for _ in range(params["num_bins"])]
    used = 0
    for q in range(passes):
        for b in range(params["num_bins"]):
            u = 2 * b - (params["num_bins"] - 1)
            snaps = [snapshot(used + j) for j in range(per_dwell)] if multi else [snapshot(0)]
            used += per_dwell if multi else 0
            total = model.dwell(snaps, u, bins, rep, period_len, params["ncoh"])
            lo = 1024 * q
            grid[b][lo:lo + 1024] = total[lo:lo + 1024]
    peaks = model.peak_lists(grid, two_l, params["num_bins"], params["excl"])
    floor = model.noise_floor(grid, two_l, params["num_bins"])

    # Refinement of peak 0
    best = dict(peaks[0])
    best_capture = captures[0]
    q = best["phase"] >> 10
    first = True
    for step in ([-2, -1, 0, 1, 2] if multi else [-1, 1]):
        u = peaks[0]["freq"] + step
        start = used if multi else 0
        snaps = [snapshot(used + j) for j in range(per_dwell)] if multi else [snapshot(0)]
        used += per_dwell if multi else 0
        total = model.dwell(snaps, u, bins, rep, period_len, params["ncoh"])
        segment = total[1024 * q:min(1024 * q + 1024, two_l)]
        mag = int(segment.max())
        if (multi and first) or mag > best["mag"]:
            best = dict(phase=1024 * q + int(np.argmax(segment)), bin=peaks[0]["bin"], freq=u, mag=mag)
            best_capture = captures[start]
        first = False
    if multi and used != len(captures):
        sys.exit(f"acq_grid: the run takes {used} captures, {len(captures)} given")
    peaks = [best] + peaks[1:]
    while len(peaks) < 4:
        peaks.append(dict(phase=0, bin=0, freq=0, mag=0))
    detect = int(peaks[0]["mag"] * 16 >= params["thresh"] * floor)
    return peaks, floor, detect, best_capture


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: acq_grid.py PARAMS")
    params = parse(sys.argv[1])
    capture = model.Capture(params["samples"], params["prewipe"], params["resample"], params["shift"],
                            params["code_len"])
    peaks, floor, detect, (count, frac) = search(params, capture)

    failures = 0
    for k in range(4):
        ok = params["peaks"][k] == peaks[k]
        failures += not ok
        print(f"acq_grid: {'ok  ' if ok else 'FAIL'} peak {k} {params['peaks'][k]}, NumPy {peaks[k]}")
    checks = [("NOISE_FLOOR", params["floor"], floor), ("DETECT", params["detect"], detect),
              ("CAPTURE_COUNT", params["count"], count), ("CAPTURE_FRAC", params["frac"], frac)]
    for name, got, want in checks:
        ok = got == want
        failures += not ok
        print(f"acq_grid: {'ok  ' if ok else 'FAIL'} {name} {got}, NumPy {want}")
    print(f"acq_grid: {failures} failure(s)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Acquisition result registers against a NumPy FFT search of the same captures."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "unit", "acq"))
import acq_model as model  # noqa: E402


def parse(path):
    params = dict(runs={}, models={}, peaks=[])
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
            elif key == "capture" and len(values) == 3:
                run, count, frac = (int(v) for v in values)
                params["runs"].setdefault(run, []).append((count, frac))
            elif key == "model" and len(values) == 5:
                run, detect, floor, count, frac = (int(v) for v in values)
                params["models"].setdefault(run, dict(peaks=[])).update(detect=detect, floor=floor, count=count,
                                                                        frac=frac)
            elif key == "model_peak" and len(values) == 5:
                run, p, b, u, mag = (int(v) for v in values)
                params["models"].setdefault(run, dict(peaks=[]))["peaks"].append(dict(phase=p, bin=b, freq=u, mag=mag))
            elif key == "result" and len(values) == 5:
                params["detect"], params["floor"], params["count"], params["frac"], params["run"] = \
                    (int(v) for v in values)
            elif key == "peak" and len(values) == 4:
                p, b, u, mag = (int(v) for v in values)
                params["peaks"].append(dict(phase=p, bin=b, freq=u, mag=mag))
            else:
                sys.exit(f"acq_grid: line {number} cannot be parsed: {line.strip()}")
    for name in ("samples", "code_len", "chips", "detect"):
        if name not in params:
            sys.exit(f"acq_grid: {name} missing from {path}")
    if len(params["peaks"]) != 4:
        sys.exit("acq_grid: four peaks are needed")
    runs = 2 if params["boc"] else 1
    if sorted(params["runs"]) != list(range(runs)) or sorted(params["models"]) != list(range(runs)):
        sys.exit(f"acq_grid: captures and a model result are needed for each of {runs} run(s)")
    for run, model_run in params["models"].items():
        if len(model_run["peaks"]) != 4 or "floor" not in model_run:
            sys.exit(f"acq_grid: model result of run {run} is incomplete")
    return params


def search(params, capture, captures, run):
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
    cache = {}

    def snapshot(index):
        if index >= len(captures):
            sys.exit(f"acq_grid: capture {index} needed, {len(captures)} given")
        if index not in cache:
            # Run 1's first capture can open right after the step frame with a fraction of RESAMPLE_RATE or more,
            # so it is not checked against itself
            if index or run == 0:
                capture.check_alignment(captures[0], captures[index])
            cache[index] = capture.snapshot(captures[index][0], captures[index][1], cap_len)
        return cache[index]

    # Grid, each (pass, bin) on its own captures in a multi-capture dwell
    print(f"acq_grid: run {run}, {passes} pass(es), {params['num_bins']} bins, {len(captures)} capture(s), "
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
    detect = model.detect(peaks[0]["mag"], params["thresh"], floor)
    return peaks, floor, detect, best_capture


def compare(name, got, want):
    ok = got == want
    print(f"acq_grid: {'ok  ' if ok else 'FAIL'} {name} {got}, NumPy {want}")
    return 0 if ok else 1


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: acq_grid.py PARAMS")
    params = parse(sys.argv[1])
    capture = model.Capture(params["samples"], params["prewipe"], params["resample"], params["shift"],
                            params["code_len"])
    failures = 0

    # Check that run 1 starts a whole code period after run 0 on the line stepped by 2^31
    if params["boc"]:
        (count0, frac0), (count1, frac1) = params["runs"][0][0], params["runs"][1][0]
        total = frac0 + (count1 - count0) * params["resample"] + (1 << 31)
        ok = total % model.TWO32 == frac1 and (total >> 32) % (2 * params["code_len"]) == 0
        failures += not ok
        print(f"acq_grid: {'ok  ' if ok else 'FAIL'} run 1 capture {count1}/{frac1} on run 0's line after the "
              f"quarter-chip step", flush=True)

    # Search every run and compare it with the model's run
    results = []
    for run in sorted(params["runs"]):
        peaks, floor, detect, (count, frac) = search(params, capture, params["runs"][run], run)
        results.append(dict(peaks=peaks, floor=floor, detect=detect, count=count, frac=frac))
        want = params["models"][run]
        for k in range(4):
            failures += compare(f"run {run} model peak {k}", want["peaks"][k], peaks[k])
        for name in ("floor", "detect", "count", "frac"):
            failures += compare(f"run {run} model {name}", want[name], results[-1][name])

    # Keep the run with the larger refined peak 0, the first on a tie
    kept = 1 if len(results) == 2 and results[1]["peaks"][0]["mag"] > results[0]["peaks"][0]["mag"] else 0
    result = results[kept]
    for k in range(4):
        failures += compare(f"peak {k}", params["peaks"][k], result["peaks"][k])
    checks = [("NOISE_FLOOR", params["floor"], result["floor"]), ("DETECT", params["detect"], result["detect"]),
              ("CAPTURE_COUNT", params["count"], result["count"]), ("CAPTURE_FRAC", params["frac"], result["frac"]),
              ("STATUS.RUN", params["run"], kept)]
    for name, got, want in checks:
        failures += compare(name, got, want)
    print(f"acq_grid: {failures} failure(s)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

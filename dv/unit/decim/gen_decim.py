#!/usr/bin/env python3
"""Vectors for the decimator testbench: python3 gen_decim.py OUTDIR [--seed N]."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import ykp_fixed as fixed  # noqa: E402

RATIO = {False: 24, True: 16}


def run_samples(rng, kind, length):
    n = np.arange(length)
    if kind == "noise":
        scale = float(rng.choice([3.0, 300.0, 4000.0]))
        return (np.clip(np.round(rng.standard_normal(length) * scale), -32768, 32767).astype(np.int64),
                np.clip(np.round(rng.standard_normal(length) * scale), -32768, 32767).astype(np.int64))
    if kind == "tone":
        # a tone inside the passband or in the stopband
        frequency = float(rng.choice([0.002, 0.017, 0.05, 0.2, 0.37]))
        angle = 2 * np.pi * frequency * n + rng.random() * 2 * np.pi
        return np.round(30000 * np.cos(angle)).astype(np.int64), np.round(30000 * np.sin(angle)).astype(np.int64)
    # full-scale binary noise drives the halfband sums past 18 bits, so saturation is exercised
    return (np.where(rng.random(length) < 0.5, 32767, -32768).astype(np.int64),
            np.where(rng.random(length) < 0.5, 32767, -32768).astype(np.int64))


def make_runs(rng, count):
    runs = []
    for _ in range(count):
        short = bool(rng.random() < 0.4)
        full = 4288 + 1 if short else 25080 + 1
        # some runs are cut short by a restart of the context
        length = full if rng.random() < 0.6 else int(rng.integers(30, 3000))
        kind = str(rng.choice(["noise", "tone", "binary"]))
        real, imag = run_samples(rng, kind, length)
        runs.append({"short": short, "real": real, "imag": imag, "kind": kind})
    return runs


def schedule(rng, runs_by_context):
    """Cycle lines (reset, valid, ctx, first, short, i, q) and the index of each run's inputs."""
    lines = []
    position = {0: [0, 0], 1: [0, 0]}
    input_line = {0: [[] for _ in runs_by_context[0]], 1: [[] for _ in runs_by_context[1]]}

    def next_input(ctx):
        run_index, sample = position[ctx]
        runs = runs_by_context[ctx]
        if run_index >= len(runs):
            return False
        run = runs[run_index]
        lines.append((0, 1, ctx, int(sample == 0), int(run["short"]), int(run["real"][sample]), int(run["imag"][sample])))
        input_line[ctx][run_index].append(len(lines) - 1)
        sample += 1
        if sample == run["real"].size:
            run_index, sample = run_index + 1, 0
        position[ctx] = [run_index, sample]
        return True

    def done(ctx):
        return position[ctx][0] >= len(runs_by_context[ctx])

    pattern = "lane"
    accumulator = 0
    turn = 0
    while not (done(0) and done(1)):
        if rng.random() < 0.0005:
            pattern = str(rng.choice(["lane", "burst", "random", "single0", "single1"]))
        if pattern == "lane":
            accumulator += 96
            valid = accumulator >= 125
            if valid:
                accumulator -= 125
            ctx = turn
        elif pattern == "burst":
            valid = True
            ctx = turn
        elif pattern == "random":
            valid = rng.random() < 0.8
            ctx = int(rng.integers(0, 2))
        else:
            valid = True
            ctx = 0 if pattern == "single0" else 1
        if valid and done(ctx):
            ctx ^= 1
        if valid and next_input(ctx):
            turn ^= 1
        else:
            lines.append((0, 0, 0, 0, 0, 0, 0))
    return lines, input_line


def expected_outputs(runs, lines_of_runs, ctx):
    out = []
    for run, lines in zip(runs, lines_of_runs):
        ratio = RATIO[run["short"]]
        real, imag = fixed.decimate(run["real"], run["imag"], ratio)
        for m in range(real.size):
            out.append((ctx, int(m == 0), int(real[m]), int(imag[m]), lines[ratio * m], int(run["short"])))
    return out


def reset_segment(rng, lines, expected):
    """A run cut by a reset: outputs due more than 40 cycles earlier come out, the last one is dropped."""
    real, imag = run_samples(rng, "noise", 24 * 6 + 1)
    start = len(lines)
    for sample in range(real.size):
        lines.append((0, 1, 0, int(sample == 0), 0, int(real[sample]), int(imag[sample])))
        lines.append((0, 0, 0, 0, 0, 0, 0))
    out_real, out_imag = fixed.decimate(real, imag, 24)
    for m in range(out_real.size - 1):
        expected.append((0, int(m == 0), int(out_real[m]), int(out_imag[m]), start + 2 * 24 * m, 0))
    for _ in range(4):
        lines.append((0, 0, 0, 0, 0, 0, 0))
    for _ in range(3):
        lines.append((1, 0, 0, 0, 0, 0, 0))
    # a short run in the first cycle after reset
    real, imag = run_samples(rng, "tone", 4289)
    start = len(lines)
    for sample in range(real.size):
        lines.append((0, 1, 1, int(sample == 0), 1, int(real[sample]), int(imag[sample])))
    out_real, out_imag = fixed.decimate(real, imag, 16)
    for m in range(out_real.size):
        expected.append((1, int(m == 0), int(out_real[m]), int(out_imag[m]), start + 16 * m, 1))


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.outdir, exist_ok=True)

    runs_by_context = {0: make_runs(rng, 5), 1: make_runs(rng, 5)}
    lines, input_line = schedule(rng, runs_by_context)
    expected = expected_outputs(runs_by_context[0], input_line[0], 0) + \
        expected_outputs(runs_by_context[1], input_line[1], 1)
    expected.sort(key=lambda entry: entry[4])
    lines.extend([(0, 0, 0, 0, 0, 0, 0)] * 60)
    reset_segment(rng, lines, expected)
    lines.extend([(0, 0, 0, 0, 0, 0, 0)] * 60)

    with open(os.path.join(args.outdir, "items.txt"), "w") as handle:
        handle.write(f"{len(lines)}\n")
        for reset, valid, ctx, first, short, real, imag in lines:
            handle.write(f"{reset} {valid} {ctx} {first} {short} {((imag & 0xFFFF) << 16) | (real & 0xFFFF):08x}\n")
    with open(os.path.join(args.outdir, "bins.hex"), "w") as handle:
        handle.write(f"{len(expected)}\n")
        for ctx, first, real, imag, due, short in expected:
            handle.write(f"{ctx} {first} {((imag & 0xFFFF) << 16) | (real & 0xFFFF):08x} {due} {short}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())

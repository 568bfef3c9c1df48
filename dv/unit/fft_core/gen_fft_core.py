#!/usr/bin/env python3
"""Vectors for the forward FFT core testbench: python3 gen_fft_core.py OUTDIR [--seed N]."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import ykp_fixed as fixed  # noqa: E402

# limits checked by the testbench against numpy: error energy and Parseval, relative to the frame energy.
# Halving with ties away from zero at every stage adds a small magnitude bias, so the stored energy
# exceeds the exact one by up to about 2 % on noise and 6 % on a full-scale impulse.
ERROR_LIMIT_DB = -25.0
PARSEVAL_LIMIT = {"impulse": 0.08}
PARSEVAL_LIMIT_DEFAULT = 0.025


def saturate(values):
    return np.clip(np.round(values), -32768, 32767).astype(np.int64)


def frame_kinds(rng, m):
    kinds = []
    for amplitude in (1.0, 3.0, 40.0, 700.0, 5000.0, 9000.0, 30000.0):
        scale = amplitude / 3.5
        kinds.append(("noise", saturate(rng.standard_normal(m) * scale), saturate(rng.standard_normal(m) * scale)))
    n = np.arange(m)
    for _ in range(2):
        tone = int(rng.integers(0, m))
        amplitude = float(rng.choice([1000.0, 16000.0, 32767.0]))
        angle = 2 * np.pi * tone * n / m + rng.random() * 2 * np.pi
        kinds.append(("tone", saturate(amplitude * np.cos(angle)), saturate(amplitude * np.sin(angle))))
    impulse_re = np.zeros(m, dtype=np.int64)
    impulse_im = np.zeros(m, dtype=np.int64)
    position = int(rng.integers(0, m))
    impulse_re[position] = -32768
    impulse_im[position] = 32767
    kinds.append(("impulse", impulse_re, impulse_im))
    kinds.append(("corner", np.full(m, -32768, dtype=np.int64), np.full(m, -32768, dtype=np.int64)))
    kinds.append(("corner", np.full(m, 32767, dtype=np.int64), np.full(m, -32768, dtype=np.int64)))
    alternating = np.where(n % 2 == 0, 32767, -32768).astype(np.int64)
    kinds.append(("nyquist", alternating, -alternating - 1))
    kinds.append(("zero", np.zeros(m, dtype=np.int64), np.zeros(m, dtype=np.int64)))
    kinds.append(("uniform", rng.integers(-32768, 32768, m), rng.integers(-32768, 32768, m)))
    return kinds


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.outdir, exist_ok=True)

    frames = []
    for log2m in (10, 8):
        for kind, real, imag in frame_kinds(rng, 1 << log2m):
            frames.append((kind, log2m, real, imag))
    order = rng.permutation(len(frames))
    frames = [frames[index] for index in order]

    frame_lines = [str(len(frames))]
    expected_lines = []
    for kind, log2m, real, imag in frames:
        m = 1 << log2m
        peak = fixed.block_peak(real, imag)
        shift = fixed.normalize_shift(peak)
        out_re, out_im = fixed.fft_core(real, imag, log2m, shift)
        exponent = log2m - shift
        reference = np.fft.fft(real + 1j * imag) * 2.0 ** (-exponent)
        energy = float(np.sum(np.abs(reference) ** 2))
        error = float(np.sum(np.abs(out_re + 1j * out_im - reference) ** 2))
        stored = float(np.sum(out_re.astype(float) ** 2 + out_im.astype(float) ** 2))
        if energy > 0:
            limit = PARSEVAL_LIMIT.get(kind, PARSEVAL_LIMIT_DEFAULT)
            if 10 * np.log10(max(error, 1e-30) / energy) > ERROR_LIMIT_DB or abs(stored - energy) > limit * energy:
                print(f"model misses the numpy limits on a {kind} frame", file=sys.stderr)
                return 1
        assert np.all(np.abs(out_re) < 32768) and np.all(np.abs(out_im) < 32768)
        gap = 0 if rng.random() < 0.5 else int(rng.integers(1, 300))
        limit = PARSEVAL_LIMIT.get(kind, PARSEVAL_LIMIT_DEFAULT)
        frame_lines.append(f"{1 if log2m == 8 else 0} {shift} {exponent} {gap} {energy:.6f} {limit} {ERROR_LIMIT_DB}")
        for value_re, value_im in zip(real, imag):
            frame_lines.append(f"{((int(value_im) & 0xFFFF) << 16) | (int(value_re) & 0xFFFF):08x}")
        positions = np.arange(m)
        bins = fixed.bit_reverse(positions, log2m)
        for b in bins:
            word = ((int(out_im[b]) & 0xFFFF) << 16) | (int(out_re[b]) & 0xFFFF)
            expected_lines.append(f"{b} {word:08x} {reference[b].real:.6f} {reference[b].imag:.6f}")

    with open(os.path.join(args.outdir, "items.txt"), "w") as handle:
        handle.write("\n".join(frame_lines) + "\n")
    with open(os.path.join(args.outdir, "bins.hex"), "w") as handle:
        handle.write("\n".join(expected_lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())

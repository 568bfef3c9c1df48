#!/usr/bin/env python3
"""Vectors for the two-path IFFT testbench: python3 gen_ifft2.py OUTDIR [--seed N]."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import ykp_fixed as fixed  # noqa: E402

# error energy against numpy.fft.ifft scaled by M / 2^K: a part relative to the frame energy and
# a floor of 2 lsb rms per point for the rounding of the scaled stages
ERROR_LIMIT_DB = -45.0
ERROR_FLOOR_LSB = 2.0
LARGEST_PRODUCT = 46341


def correlation_products(rng, log2m):
    m = 1 << log2m
    nzc = 839 if log2m == 10 else 139
    real = np.clip(np.round(rng.standard_normal(m) * 3000), -32768, 32767).astype(np.int64)
    imag = np.clip(np.round(rng.standard_normal(m) * 3000), -32768, 32767).astype(np.int64)
    s_re, s_im, _ = fixed.fft_forward(real, imag, fixed.block_peak(real, imag), log2m)
    g_re, g_im = fixed.root_bins(int(rng.integers(1, nzc)), nzc, m)
    shift = int(rng.integers(0, 3))
    return fixed.conj_multiply(fixed.align(s_re, shift), fixed.align(s_im, shift), g_re, g_im)


def frame_kinds(rng, log2m):
    m = 1 << log2m
    kinds = []
    for amplitude in (1.0, 30.0, 2000.0, 12000.0):
        values = (rng.standard_normal(m) + 1j * rng.standard_normal(m)) * amplitude
        values = np.where(np.abs(values) > 46000, values * 46000 / np.abs(values), values)
        kinds.append(("noise", np.round(values.real).astype(np.int64), np.round(values.imag).astype(np.int64)))
    for _ in range(2):
        kinds.append(("products",) + correlation_products(rng, log2m))
    angle = rng.random(m) * 2 * np.pi
    kinds.append(("largest", np.trunc(46340.0 * np.cos(angle)).astype(np.int64),
                  np.trunc(46340.0 * np.sin(angle)).astype(np.int64)))
    kinds.append(("peak", np.full(m, 32767, dtype=np.int64), np.full(m, 32767, dtype=np.int64)))
    kinds.append(("peak", np.full(m, -32768, dtype=np.int64), np.full(m, 32767, dtype=np.int64)))
    impulse_re = np.zeros(m, dtype=np.int64)
    impulse_im = np.zeros(m, dtype=np.int64)
    impulse_re[int(rng.integers(0, m))] = -32768
    impulse_im[int(rng.integers(0, m))] = 32767
    kinds.append(("impulse", impulse_re, impulse_im))
    kinds.append(("zero", np.zeros(m, dtype=np.int64), np.zeros(m, dtype=np.int64)))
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
        for kind, real, imag in frame_kinds(rng, log2m):
            frames.append((kind, log2m, real, imag))
    frames = [frames[index] for index in rng.permutation(len(frames))]

    frame_lines = [str(len(frames))]
    expected_lines = []
    for kind, log2m, real, imag in frames:
        m = 1 << log2m
        half = m // 2
        assert np.all(np.abs(real + 1j * imag) <= LARGEST_PRODUCT)
        assert np.all(np.abs(real) < 1 << 17) and np.all(np.abs(imag) < 1 << 17)
        z_re, z_im, paths = fixed.ifft2(real, imag, log2m)
        even_re, even_im, odd_re, odd_im = paths
        assert np.all(np.abs(z_re) < 1 << 19) and np.all(np.abs(z_im) < 1 << 19)
        reference = np.fft.ifft(real + 1j * imag) * m / 2.0 ** fixed.ifft_scale(log2m)
        energy = float(np.sum(np.abs(reference) ** 2))
        limit = 10.0 ** (ERROR_LIMIT_DB / 10.0) * energy + m * ERROR_FLOOR_LSB ** 2
        error = float(np.sum(np.abs(z_re + 1j * z_im - reference) ** 2))
        if error > limit:
            print(f"model misses the numpy limit on a {kind} frame", file=sys.stderr)
            return 1
        gap = 0 if rng.random() < 0.6 else int(rng.integers(1, 200))
        frame_lines.append(f"{1 if log2m == 8 else 0} {gap} {limit:.6f}")
        for t in range(half):
            frame_lines.append(f"{real[t]} {imag[t]} {real[t + half]} {imag[t + half]}")
        rev = fixed.bit_reverse(np.arange(half), log2m - 1)
        for p in range(half):
            n = 2 * int(rev[p])
            expected_lines.append(f"{even_re[p]} {even_im[p]} {odd_re[p]} {odd_im[p]} "
                                  f"{reference[n].real:.6f} {reference[n].imag:.6f} "
                                  f"{reference[n + 1].real:.6f} {reference[n + 1].imag:.6f}")
            assert even_re[p] == z_re[n] and odd_im[p] == z_im[n + 1]

    with open(os.path.join(args.outdir, "items.txt"), "w") as handle:
        handle.write("\n".join(frame_lines) + "\n")
    with open(os.path.join(args.outdir, "bins.hex"), "w") as handle:
        handle.write("\n".join(expected_lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Vectors for the root generator testbench: python3 gen_rootgen.py OUTDIR [--seed N] [--items N]."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import ykp_common as common  # noqa: E402

PREP_CYCLES = 400


def pack(real, imag):
    return ((int(imag) & 0xFFFF) << 16) | (int(real) & 0xFFFF)


def ifft_order(values_i, values_q, nzc, m):
    """Bins per IFFT input index, zero where no subcarrier sits."""
    grid_i = np.zeros(m, dtype=np.int64)
    grid_q = np.zeros(m, dtype=np.int64)
    bins = common.subcarrier_bins(nzc, m)
    grid_i[bins] = values_i
    grid_q[bins] = values_q
    return grid_i, grid_q


def numpy_bins(u, nzc):
    """32767 times the NumPy DFT of the time-domain root over its value at k = 0, rounded."""
    spectrum = np.fft.fft(common.zc_root(u, nzc))
    spectrum = spectrum / spectrum[0]
    return (common.round_half_away(32767.0 * spectrum.real).astype(np.int64),
            common.round_half_away(32767.0 * spectrum.imag).astype(np.int64))


def choose_roots(rng, count):
    fixed = [(839, 1), (839, 2), (839, 129), (839, 500), (839, 838), (839, 419), (839, 420),
             (139, 1), (139, 2), (139, 69), (139, 70), (139, 138), (139, 29)]
    roots = list(fixed)
    while len(roots) < count:
        nzc = 839 if rng.random() < 0.6 else 139
        roots.append((nzc, int(rng.integers(1, nzc))))
    order = list(rng.permutation(len(roots)))
    return [roots[index] for index in order]


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--items", type=int, default=40)
    parser.add_argument("--all", action="store_true", help="every root of both lengths once, in random order")
    args = parser.parse_args(argv)
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.outdir, exist_ok=True)

    if args.all:
        roots = [(839, u) for u in range(1, 839)] + [(139, u) for u in range(1, 139)]
        roots = [roots[index] for index in rng.permutation(len(roots))]
    else:
        roots = choose_roots(rng, args.items)
    items = []
    expected = []
    worst = 0.0
    for nzc, u in roots:
        m = 1024 if nzc == 839 else 256
        formula_i, formula_q = common.root_spectrum_fixed(u, nzc)
        dft_i, dft_q = numpy_bins(u, nzc)
        worst = max(worst, float(np.max(np.abs(formula_i - dft_i))), float(np.max(np.abs(formula_q - dft_q))))
        grid_i, grid_q = ifft_order(formula_i, formula_q, nzc, m)
        ref_i, ref_q = ifft_order(dft_i, dft_q, nzc, m)
        repeats = 1 if args.all else int(rng.integers(1, 4))
        # a gap of zero starts the stream right after the previous one
        gap = 0 if rng.random() < 0.6 else int(rng.integers(1, 40))
        # a short root streamed at least twice may have the next root prepared one stream early,
        # so its last stream starts while the preparation runs and must still use this root
        early = int(nzc == 139 and repeats >= 2 and rng.random() < 0.5)
        items.append(f"{u} {1 if nzc == 139 else 0} {repeats} {gap} {early}")
        for t in range(m // 2):
            formula = (pack(grid_i[t + m // 2], grid_q[t + m // 2]) << 32) | pack(grid_i[t], grid_q[t])
            reference = (pack(ref_i[t + m // 2], ref_q[t + m // 2]) << 32) | pack(ref_i[t], ref_q[t])
            expected.append(f"{formula:016x} {reference:016x}")

    # the formula and the numpy transform may differ by the rounding of one lsb
    if worst > 1:
        print(f"formula differs from the numpy transform by {worst} lsb", file=sys.stderr)
        return 1
    with open(os.path.join(args.outdir, "items.txt"), "w") as handle:
        handle.write(f"{len(items)}\n" + "\n".join(items) + "\n")
    with open(os.path.join(args.outdir, "bins.hex"), "w") as handle:
        handle.write("\n".join(expected) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())

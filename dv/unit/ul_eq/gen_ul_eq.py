#!/usr/bin/env python3
"""Vectors for the equalizer testbench: python3 gen_ul_eq.py OUTDIR [--seed N] [--items N].

The expected outputs follow the equalizer arithmetic of the datapath specification.
"""

import argparse
import math
import os
import sys

import numpy as np

SPACINGS = (1, 2, 3, 4, 6)


def rnd(value, shift):
    if shift <= 0:
        return value << -shift
    return (value + (1 << (shift - 1))) >> shift


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def sine_table():
    return [int(math.floor(32767 * math.sin(math.pi * i / 2048) + 0.5)) for i in range(1025)]


TABLE = sine_table()


def trig(phase):
    index = ((phase + 2048) >> 12) % 4096
    quadrant, r = index >> 10, index & 1023
    low, high = TABLE[r], TABLE[1024 - r]
    return [(high, low), (-low, high), (-high, -low), (low, -high)][quadrant]


def chunk_lengths(num_rb):
    lengths = []
    left = num_rb
    while left > 0:
        lengths.append(48 if left >= 4 else 12 * left)
        left -= 4
    return lengths


def data_symbols(ext_cp, shortened, slot):
    count = 5 if ext_cp else 6
    return count - 1 if shortened and slot else count


def symbol_base(ext_cp, slot):
    return 0 if not slot else (5 if ext_cp else 6)


def equalize(weights, exponent, sample, layer, phase):
    acc_i = acc_q = 0
    for a in range(4):
        wi, wq = weights[layer][a]
        yi, yq = sample[a]
        acc_i += wi * yi - wq * yq
        acc_q += wi * yq + wq * yi
    shift = max(-exponent - 14, -18)
    vi, vq = sat(rnd(acc_i, shift), 18), sat(rnd(acc_q, shift), 18)
    cosine, sine = trig(phase)
    return sat(rnd(vi * cosine - vq * sine, 17), 16), sat(rnd(vi * sine + vq * cosine, 17), 16)


def pack_pair(pair):
    return ((pair[1] & 0xFFFF) << 16) | (pair[0] & 0xFFFF)


def make_item(rng, index):
    num_rb = int(rng.choice([1, 2, 3, 4, 5, 7, 8, 13, 25, int(rng.integers(1, 101))]))
    if index == 0:
        num_rb = 9
    layers = int(rng.integers(1, 5))
    spacing = int(rng.choice([g for g in SPACINGS if g >= layers]))
    item = dict(cell=int(rng.integers(0, 2)), slot=int(rng.integers(0, 2)), ext_cp=int(rng.random() < 0.3),
                shortened=int(rng.random() < 0.3), num_rb=num_rb, layers=layers, spacing=spacing,
                addr=[int(rng.integers(0, 1 << 34)) * 4 for _ in range(4)])
    item["start"] = [int(rng.integers(0, 1 << 24)) for _ in range(4)]
    item["step"] = [int(rng.integers(-(1 << 16), 1 << 16)) & 0xFFFFFF for _ in range(4)]
    if index == 1:
        item["start"] = [0] * 4
        item["step"] = [0] * 4
    groups = 12 * num_rb // spacing
    level = int(rng.integers(4, 16))
    item["weights"] = []
    for _ in range(groups):
        w = [[(0, 0)] * 4 for _ in range(4)]
        for l in range(layers):
            w[l] = [(int(rng.integers(-(1 << 15), 1 << 15)), int(rng.integers(-(1 << 15), 1 << 15)))
                    for _ in range(4)]
        item["weights"].append((w, int(rng.integers(-32, -20)) if rng.random() < 0.9 else int(rng.integers(-32, 32))))
    nsym = data_symbols(item["ext_cp"], item["shortened"], item["slot"])
    item["data"] = []
    for length in chunk_lengths(num_rb):
        for _ in range(nsym):
            for _ in range(length):
                item["data"].append([(int(rng.integers(-(1 << level), 1 << level)),
                                      int(rng.integers(-(1 << level), 1 << level))) for _ in range(4)])
    return item


def expected(item):
    beats = []
    m = 12 * item["num_rb"]
    nsym = data_symbols(item["ext_cp"], item["shortened"], item["slot"])
    lengths = chunk_lengths(item["num_rb"])
    cursor = 0
    for c, length in enumerate(lengths):
        k0 = 48 * c
        for j in range(nsym):
            symbols = [[None] * length for _ in range(item["layers"])]
            for kk in range(length):
                k = k0 + kk
                w, e = item["weights"][k // item["spacing"]]
                sample = item["data"][cursor]
                cursor += 1
                for l in range(item["layers"]):
                    phase = (item["start"][l] + k * item["step"][l]) % (1 << 24)
                    symbols[l][kk] = equalize(w, e, sample, l, phase)
            for l in range(item["layers"]):
                addr = item["addr"][l] + 4 * ((symbol_base(item["ext_cp"], item["slot"]) + j) * m + k0)
                addr &= (1 << 40) - 1
                for b in range(length // 4):
                    data = 0
                    for i in range(4):
                        data |= pack_pair(symbols[l][4 * b + i]) << (32 * i)
                    last = b == length // 4 - 1
                    item_last = last and c == len(lengths) - 1 and j == nsym - 1 and l == item["layers"] - 1
                    beats.append((int(item_last), int(last), int(b == 0), item["cell"], addr, data))
    return beats


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--items", type=int, default=12)
    args = parser.parse_args(argv)
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.outdir, exist_ok=True)
    items = [make_item(rng, i) for i in range(args.items)]
    with open(os.path.join(args.outdir, "items.txt"), "w") as handle:
        handle.write(f"{len(items)}\n")
        for it in items:
            fields = [it["cell"], it["slot"], it["ext_cp"], it["shortened"], it["num_rb"], it["layers"], it["spacing"],
                      len(it["weights"]), len(it["data"])]
            handle.write(" ".join(str(v) for v in fields) + " " + " ".join(f"{a:x}" for a in it["addr"]) + " " +
                         " ".join(f"{v:x}" for v in it["start"] + it["step"]) + "\n")
    with open(os.path.join(args.outdir, "weights.hex"), "w") as handle:
        for it in items:
            for w, e in it["weights"]:
                word = e & 0x3F
                for l in reversed(range(4)):
                    for a in reversed(range(4)):
                        word = (word << 32) | pack_pair(w[l][a])
                handle.write(f"{word:x}\n")
    with open(os.path.join(args.outdir, "data.hex"), "w") as handle:
        for it in items:
            for sample in it["data"]:
                word = 0
                for a in reversed(range(4)):
                    word = (word << 32) | pack_pair(sample[a])
                handle.write(f"{word:032x}\n")
    count = 0
    with open(os.path.join(args.outdir, "bins.hex"), "w") as handle:
        for it in items:
            for item_last, last, first, cell, addr, data in expected(it):
                handle.write(f"{item_last} {last} {first} {cell} {addr:010x} {data:032x}\n")
                count += 1
    print(f"{len(items)} items, {count} output beats")
    return 0


if __name__ == "__main__":
    sys.exit(main())

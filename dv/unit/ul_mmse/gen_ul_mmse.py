#!/usr/bin/env python3
"""Vectors for the weight unit testbench: python3 gen_ul_mmse.py OUTDIR [--seed N] [--items N].

Expected weights, exponents, gains and mean gains come from mmse_fixed.py, written from the
weight unit specification. Each group is also checked against the floating-point MMSE solution
of the same chan, sigma and scale, within the specification's error budget.
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import mmse_fixed as fixed  # noqa: E402

KINDS = ("random", "correlated", "unequal", "weak", "strong", "zero_layer", "rank_one")


def channel(rng, layers, kind, amplitude):
    h = (rng.standard_normal((4, 4)) + 1j * rng.standard_normal((4, 4))) / np.sqrt(2)
    if kind == "correlated" and layers > 1:
        rho = float(rng.choice([0.9, 0.99, 0.999]))
        h[:, 1:layers] = rho * h[:, :1] + np.sqrt(1 - rho ** 2) * h[:, 1:layers]
    if kind == "unequal":
        h[:, :layers] *= 10 ** (-rng.uniform(0, 30, layers) / 20)
    if kind == "weak":
        amplitude = 20.0
    if kind == "strong":
        amplitude = 22000.0
    if kind == "rank_one":
        h[:, :layers] = h[:, :1]
    h *= amplitude
    if kind == "zero_layer":
        h[:, int(rng.integers(0, layers))] = 0
    hi = np.clip(np.round(h.real), -32768, 32767).astype(int)
    hq = np.clip(np.round(h.imag), -32768, 32767).astype(int)
    return hi, hq


def float_check(chan, sigma, scale, layers, weight, exponent, gain):
    h = np.array([[chan[a][l][0] + 1j * chan[a][l][1] for l in range(layers)] for a in range(4)]) * 2.0 ** scale
    s = sigma * 4.0 ** scale
    a = h.conj().T @ h + s * np.eye(layers)
    w = np.array([[weight[l][k][0] + 1j * weight[l][k][1] for k in range(4)] for l in range(layers)]) * 2.0 ** exponent
    cond = np.linalg.cond(a)
    hh = h.conj().T
    if np.linalg.norm(hh) == 0 or not np.isfinite(cond) or cond > 1e15:
        return np.inf, -300.0, 0.0
    residual = np.linalg.norm(a @ w - hh) / np.linalg.norm(hh)
    g_float = 1 - s * np.real(np.diag(np.linalg.inv(a)))
    gain_error = float(np.max(np.abs(np.array(gain[:layers]) / 2 ** 22 - g_float)))
    return cond, 20 * np.log10(max(residual, 1e-15)), gain_error


def pack16(pair, bits=16):
    mask = (1 << bits) - 1
    return ((pair[1] & mask) << bits) | (pair[0] & mask)


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--items", type=int, default=40)
    args = parser.parse_args(argv)
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.outdir, exist_ok=True)

    items = []
    over_budget = []
    clamped = 0
    worst = {}
    for index in range(args.items):
        layers = 1 + index % 4
        # the first item of each layer count is long enough to measure the group rate
        groups = 100 if index < 4 else int(rng.choice([2, 3, 8, 24, 50]))
        scale = int(rng.integers(-6, 7))
        snr = float(rng.choice([-5.0, 0.0, 10.0, 20.0, 30.0, 40.0]))
        kind = KINDS[int(rng.integers(0, len(KINDS)))]
        amplitude = float(rng.choice([300.0, 3000.0, 12000.0]))
        # the true channel stays within the input range, as the estimator's scale keeps it
        top = 22000.0 if kind == "strong" else (20.0 if kind == "weak" else amplitude)
        scale = min(scale, int(np.floor(np.log2(32768.0 / top))))
        scale = max(scale, -int(np.floor(np.log2(top))))
        entry = dict(cell=int(rng.integers(0, 2)), layers=layers, scale=scale, groups=[])
        sigma = None
        for _ in range(groups):
            hi, hq = channel(rng, layers, kind, amplitude)
            if sigma is None:
                power = np.mean(hi[:, :layers] ** 2 + hq[:, :layers] ** 2) + 1.0
                sigma = int(min((1 << 24) - 1, max(0, round(power * 10 ** (-snr / 10)))))
                if rng.random() < 0.1:
                    sigma = int(rng.choice([0, 1, (1 << 24) - 1]))
            chan = [[(int(hi[a, l]), int(hq[a, l])) for l in range(4)] for a in range(4)]
            weight, exponent, gain, _ = fixed.weights(chan, sigma, scale, layers)
            cond, residual, gain_error = float_check(chan, sigma, scale, layers, weight, exponent, gain)
            band = "to 1e2" if cond <= 1e2 else ("to 1e4" if cond <= 1e4 else "over 1e4")
            limit = {"to 1e2": (-65.0, 5e-4), "to 1e4": (-45.0, 2e-2)}.get(band)
            key = (layers, band)
            old = worst.get(key, (0, -300.0, 0.0))
            worst[key] = (old[0] + 1, max(old[1], residual), max(old[2], gain_error))
            # a clamped exponent is outside the budget (a channel far above the input range)
            if exponent in (-32, 31):
                clamped += 1
            elif limit and (residual > limit[0] or gain_error > limit[1]) and sigma > 0:
                over_budget.append((index, layers, kind, cond, residual, gain_error))
            entry["groups"].append((chan, weight, exponent, gain))
        entry["sigma"] = sigma
        total = [sum(g[3][l] for g in entry["groups"]) for l in range(layers)]
        entry["mean"] = [fixed.mean_gain(total[l], len(entry["groups"])) for l in range(layers)] + [0] * (4 - layers)
        items.append(entry)

    with open(os.path.join(args.outdir, "items.txt"), "w") as handle:
        handle.write(f"{len(items)}\n")
        for it in items:
            handle.write(f"{it['cell']} {it['layers']} {len(it['groups'])} {it['sigma']} {it['scale']}\n")
    with open(os.path.join(args.outdir, "chan.hex"), "w") as handle:
        for it in items:
            for chan, _, _, _ in it["groups"]:
                word = 0
                for a in reversed(range(4)):
                    for l in reversed(range(4)):
                        word = (word << 32) | pack16(chan[a][l])
                handle.write(f"{word:0128x}\n")
    with open(os.path.join(args.outdir, "bins.hex"), "w") as handle:
        for it in items:
            for _, weight, exponent, _ in it["groups"]:
                word = exponent & 0x3F
                for l in reversed(range(4)):
                    for a in reversed(range(4)):
                        word = (word << 32) | pack16(weight[l][a])
                handle.write(f"{word:x}\n")
    with open(os.path.join(args.outdir, "gains.hex"), "w") as handle:
        for it in items:
            word = 0
            for l in reversed(range(4)):
                word = (word << 16) | it["mean"][l]
            handle.write(f"{word:016x}\n")

    print("layers  condition   groups  worst residual (dB)  worst gain error")
    for (layers, band), (count, residual, gain_error) in sorted(worst.items()):
        print(f"{layers:6d}  {band:9s}  {count:7d}  {residual:19.1f}  {gain_error:16.2e}")
    for index, layers, kind, cond, residual, gain_error in over_budget:
        print(f"over budget: item {index}, {layers} layers, {kind}, condition {cond:.3g}, "
              f"residual {residual:.1f} dB, gain error {gain_error:.2e}")
    groups = sum(len(it["groups"]) for it in items)
    print(f"{len(items)} items, {groups} groups, {len(over_budget)} over the error budget, "
          f"{clamped} with a clamped exponent and not held to it")
    return 1 if over_budget else 0


if __name__ == "__main__":
    sys.exit(main())

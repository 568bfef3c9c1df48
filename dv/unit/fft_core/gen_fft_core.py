#!/usr/bin/env python3
"""Vectors for the forward FFT core testbench: python3 gen_fft_core.py OUTDIR [--seed N]."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import ykp_common as common  # noqa: E402
import ykp_fixed as fixed  # noqa: E402

# Limits against numpy, relative to the exact energy M·E·4^-e of the frame. An unsaturated frame must
# reach a signal-to-rounding ratio of 50 dB, and its stored energy times 4^e must lie within 0.1 % of M·E.
# A saturated frame has lost energy to clipping, so its stored energy may lie up to 10 dB below M·E but
# never more than 0.1 % above it, and it has no rounding limit.
ERROR_LIMIT_DB = -50.0
PARSEVAL_TOLERANCE = 0.001
SATURATED_LOSS_DB = 10.0
WEAK_DB = -30.0


def saturate(values):
    return np.clip(np.round(values), -32768, 32767).astype(np.int64)


def tone(rng, m, amplitude, frequency=None):
    n = np.arange(m)
    if frequency is None:
        frequency = int(rng.integers(0, m))
    angle = 2 * np.pi * frequency * n / m + rng.random() * 2 * np.pi
    return amplitude * np.cos(angle), amplitude * np.sin(angle)


def chirp(rng, m, amplitude):
    """Constant-envelope chirp of random rate and delay, with a flat spectrum like a preamble."""
    rate = int(rng.integers(1, m // 2)) | 1
    n = (np.arange(m) + int(rng.integers(0, m))) % m
    angle = -np.pi * rate * n * (n + 1) / m
    return amplitude * np.cos(angle), amplitude * np.sin(angle)


def preamble(rng, m, root, delay, snr_db):
    """Decimated capture of one preamble with in-band noise, as the front end stores it."""
    nzc = 839 if m == 1024 else 139
    bins = common.subcarrier_bins(nzc, m)
    grid = np.zeros(m, dtype=np.complex128)
    grid[bins] = np.fft.fft(common.zc_root(root, nzc)) * np.exp(-2j * np.pi * bins * delay / m)
    signal = np.fft.ifft(grid)
    power = np.mean(np.abs(signal) ** 2) * 10 ** (-snr_db / 10) * m / nzc
    noise = (rng.standard_normal(m) + 1j * rng.standard_normal(m)) * np.sqrt(power / 2)
    return signal + noise


def level_extremes(values, log2m):
    """The block at the input levels that give the smallest and largest output for its halving count."""
    found = []
    for rms in np.geomspace(300.0, 9000.0, 120):
        scaled = values * rms / np.sqrt(np.mean(np.abs(values) ** 2))
        real, imag = saturate(scaled.real), saturate(scaled.imag)
        block = fixed.fft_block(real, imag, log2m)
        output = fixed.block_energy(real, imag) * 4.0 ** (-2 * block["exponent"])
        found.append((output, real, imag))
    found.sort(key=lambda entry: entry[0])
    return [found[0][1:], found[-1][1:]]


def frame_kinds(rng, m):
    kinds = []

    # noise-like blocks over the input range
    for amplitude in (1.0, 3.0, 40.0, 700.0, 5000.0, 9000.0, 30000.0):
        scale = amplitude / 3.5
        kinds.append(("noise", saturate(rng.standard_normal(m) * scale), saturate(rng.standard_normal(m) * scale)))

    # a strong component with one 30 dB weaker: two chirps as two preambles would be, and two tones
    for strong in (2000.0, 20000.0):
        strong_re, strong_im = chirp(rng, m, strong)
        weak_re, weak_im = chirp(rng, m, strong * 10 ** (WEAK_DB / 20))
        kinds.append(("strong_weak", saturate(strong_re + weak_re), saturate(strong_im + weak_im),
                      float(np.sum(weak_re ** 2 + weak_im ** 2))))
    strong_re, strong_im = tone(rng, m, 20000.0)
    weak_re, weak_im = tone(rng, m, 20000.0 * 10 ** (WEAK_DB / 20), int(rng.integers(0, m)) + 0.37)
    kinds.append(("two_tones", saturate(strong_re + weak_re), saturate(strong_im + weak_im)))
    noise_scale = 6000.0 / np.sqrt(2.0)
    weak_re, weak_im = tone(rng, m, 6000.0 * 10 ** (WEAK_DB / 20) * np.sqrt(m / 8.0))
    kinds.append(("noise_tone", saturate(rng.standard_normal(m) * noise_scale + weak_re),
                  saturate(rng.standard_normal(m) * noise_scale + weak_im)))

    # clean preambles at high SNR, where the chirp adds almost coherently in the early stages
    log2m = m.bit_length() - 1
    for root, snr_db in ((256, 20.0), (583, 30.0)) if m == 1024 else ((29, 20.0), (100, 30.0)):
        for real, imag in level_extremes(preamble(rng, m, root, 100 if m == 1024 else 25, snr_db), log2m):
            kinds.append((f"root{root}", real, imag))

    # full-scale impulse and tone
    impulse_re = np.zeros(m, dtype=np.int64)
    impulse_im = np.zeros(m, dtype=np.int64)
    position = int(rng.integers(0, m))
    impulse_re[position] = -32768
    impulse_im[position] = 32767
    kinds.append(("impulse", impulse_re, impulse_im))
    full_re, full_im = tone(rng, m, 32767.0)
    kinds.append(("tone", saturate(full_re), saturate(full_im)))
    small_re, small_im = tone(rng, m, 1000.0)
    kinds.append(("tone", saturate(small_re), saturate(small_im)))

    # corners
    n = np.arange(m)
    kinds.append(("corner", np.full(m, -32768, dtype=np.int64), np.full(m, -32768, dtype=np.int64)))
    kinds.append(("corner", np.full(m, 32767, dtype=np.int64), np.full(m, -32768, dtype=np.int64)))
    alternating = np.where(n % 2 == 0, 32767, -32768).astype(np.int64)
    kinds.append(("nyquist", alternating, -alternating - 1))
    kinds.append(("zero", np.zeros(m, dtype=np.int64), np.zeros(m, dtype=np.int64)))
    kinds.append(("uniform", rng.integers(-32768, 32768, m), rng.integers(-32768, 32768, m)))
    return kinds


def parseval_limits(saturated):
    """Bounds on stored energy times 4^e over M·E."""
    if saturated:
        return 10 ** (-SATURATED_LOSS_DB / 10), 1.0 + PARSEVAL_TOLERANCE
    return 1.0 - PARSEVAL_TOLERANCE, 1.0 + PARSEVAL_TOLERANCE


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.outdir, exist_ok=True)

    frames = []
    for log2m in (10, 8):
        for kind, real, imag, *weak in frame_kinds(rng, 1 << log2m):
            frames.append((kind, log2m, real, imag, weak[0] if weak else None))
    order = rng.permutation(len(frames))
    frames = [frames[index] for index in order]

    frame_lines = [str(len(frames))]
    expected_lines = []
    for index, (kind, log2m, real, imag, weak) in enumerate(frames):
        m = 1 << log2m
        block = fixed.fft_block(real, imag, log2m)
        out_re, out_im, exponent = block["re"], block["im"], block["exponent"]
        reference = np.fft.fft(real + 1j * imag) * 2.0 ** (-exponent)
        input_energy = float(np.sum(real.astype(float) ** 2 + imag.astype(float) ** 2))
        exact = float(np.sum(np.abs(reference) ** 2))
        low, high = parseval_limits(block["saturated"])
        if exact > 0:
            error = float(np.sum(np.abs(out_re + 1j * out_im - reference) ** 2))
            stored = float(np.sum(out_re.astype(float) ** 2 + out_im.astype(float) ** 2))
            ratio = stored / exact
            if not block["saturated"] and 10 * np.log10(max(error, 1e-30) / exact) > ERROR_LIMIT_DB:
                print(f"model misses the error limit on a {kind} frame", file=sys.stderr)
                return 1
            if not low <= ratio <= high:
                print(f"model misses the Parseval limits on a {kind} frame ({ratio:.4f})", file=sys.stderr)
                return 1
            if weak is not None:
                weak_energy = m * weak * 2.0 ** (-2 * exponent)
                print(f"frame {index} {kind} M={m}: weak component {-WEAK_DB:.0f} dB down, its signal-to-rounding "
                      f"{10 * np.log10(weak_energy / max(error, 1e-30)):.1f} dB")
        assert np.all((out_re >= -32768) & (out_re < 32768) & (out_im >= -32768) & (out_im < 32768))
        gap = 0 if rng.random() < 0.5 else int(rng.integers(1, 300))
        error_limit = 0.0 if block["saturated"] else ERROR_LIMIT_DB
        controls = " ".join(str(block["controls"][name]) for name in fixed.FFT_CORE_CONTROLS)
        frame_lines.append(f"{kind} {1 if log2m == 8 else 0} {controls} {exponent} {int(block['saturated'])} {gap} "
                           f"{input_energy:.1f} {low:.6f} {high:.6f} {error_limit}")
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

#!/usr/bin/env python3
"""Fixed-point model against the floating-point model over generated occasions.

python3 dv/model/ykp_accuracy.py [--occasions N] [--noise-only N] [--seed S] [--budget]

Prints every occasion whose detected set differs, then the match rate, the largest power and
timing-advance differences and the false-alarm rate per window of the noise-only occasions. With
--budget it also prints the peak-power error against the floating-point model after each stage."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ykp_common as common  # noqa: E402
import ykp_fixed as fixed  # noqa: E402
import ykp_float as floating  # noqa: E402
import ykp_gen as gen  # noqa: E402
import ykp_model as model  # noqa: E402

NCS_LONG = [0, 13, 15, 18, 22, 26, 32, 38, 46, 59, 76, 93, 119, 167, 279, 419]
NCS_SHORT = [0, 2, 4, 6, 8, 10, 12, 15]
REGS = {"THRESH_A": 0x0A00, "THRESH_B": 0, "SIDELOBE": 0x0A00, "PRE_THRESH": 0x0200, "BUDGET": 80000, "WEIGHT": 1}
MATCH_TARGET = 0.99
POWER_TARGET_DB = 0.2
TA_TARGET = 1.0
FALSE_ALARM_TARGET = 0.001


def random_occasion(rng, noise_only):
    short = rng.random() < 0.2
    ratio = 16 if short else 24
    seq = common.SEQ[ratio]
    nzc = seq["nzc"]
    ncs = int(rng.choice(NCS_SHORT if short else NCS_LONG))
    shifts = common.shifts_per_root(nzc, ncs)
    root_count = int(rng.integers(1, 3))
    roots = [int(value) for value in rng.choice(np.arange(1, nzc), root_count, replace=False)]
    spacing = seq["spacing"]
    band = float(rng.integers(-600, 600)) * spacing
    repetitions = 2 if not short and rng.random() < 0.2 else 1
    cp_length = 448 if short else (6240 if repetitions == 2 else 3168)
    desc = {"start_subframe": 1, "sample_offset": int(rng.integers(0, 200)), "cp_length": cp_length,
            "band_offset_hz": band, "ratio": ratio, "fft_log2": seq["fft_log2"], "repetitions": repetitions,
            "ncs": ncs, "roots": roots, "tag": int(rng.integers(0, 256))}
    ues = []
    if not noise_only:
        count = int(rng.integers(1, 4))
        decimated = seq["n"] / seq["m"]
        window = (ncs if ncs else nzc) * seq["m"] / nzc
        used = set()
        for _ in range(count):
            root_pos = int(rng.integers(0, root_count))
            v = int(rng.integers(0, min(shifts, 64 - root_pos * shifts) if root_pos * shifts < 64 else 1))
            if (root_pos, v) in used or root_pos * shifts >= 64:
                continue
            used.add((root_pos, v))
            # delays stay two points inside the reportable range, which the window guard shortens
            delay = float(rng.random() * max(window - 2.0 - fixed.WINDOW_GUARD, 0.5) * decimated)
            taps = [[0.0, 0.0]] if rng.random() < 0.7 else [[0.0, 0.0], [float(rng.integers(5, 60)), -6.0]]
            snr = float(rng.uniform(-8.0, 10.0))
            ues.append({"desc": 0, "root_pos": root_pos, "v": v, "delay": delay,
                        "freq_offset_hz": float(rng.uniform(-200, 200)), "taps": taps,
                        "fading": "static", "snr_db": [snr] * 4})
    case = {"seed": int(rng.integers(0, 2**31)), "subframes": 3 + repetitions - 1,
            "input_rms": float(rng.uniform(500, 6000)),
            "noise": True, "cells": [{"cell": 0, "regs": dict(REGS), "descriptors": [desc], "ues": ues}]}
    return case


def load(case):
    return common.normalize_case(case)


def compare(case, streams=None):
    if streams is None:
        streams, _ = gen.build_streams(case)
    cell = case["cells"][0]
    desc = cell["descriptors"][0]
    trace = []
    model.process_occasion(streams, 0, desc, cell["regs"], trace)
    fixed_hits = {}
    windows = 0
    for position, entry in enumerate(trace):
        nzc = 839 if desc["fft_log2"] == 10 else 139
        _, table = fixed.windows(nzc, 1 << desc["fft_log2"], desc["ncs"], position)
        windows += len(table)
        scale = 2.0 ** (2 * entry["e_max"] + 2 * fixed.ifft_scale(desc["fft_log2"]))
        for hit in entry["found"]:
            fixed_hits[hit["preamble"]] = (hit["peak"] * scale, hit["ta"] / 16.0)
    float_hits = {}
    for hit in floating.run_occasion(streams, 0, dict(desc, regs=cell["regs"])) or []:
        float_hits[hit["preamble"]] = (hit["power"], hit["ta"])
    return fixed_hits, float_hits, windows


# error budget: the fixed-point chain up to a stage, the floating-point method after it

BUDGET_STAGES = ["front end", "forward FFT", "root and IFFT", "alignment and combining", "detector"]


def stored_blocks(streams, cell, desc):
    """Captured 16-bit samples and block peak per repetition and antenna, or None if not captured."""
    blocks = [[None] * common.NUM_ANTENNAS for _ in range(desc["repetitions"])]
    for antenna in range(common.NUM_ANTENNAS):
        start = common.capture_start(streams, cell, antenna, dict(desc, sample_offset=0, cp_length=0))
        if start is None:
            return None
        real, imag, _, _ = streams[(cell, antenna)]
        captured = fixed.front_end_capture(real, imag, start, desc)
        if captured is None:
            return None
        for rep, block in enumerate(captured):
            blocks[rep][antenna] = block
    return blocks


def float_hits(pdp, nzc, ncs, position, shifts, regs, scale=1.0):
    _, found = floating.detect_root(pdp * scale, nzc, ncs, position, regs)
    return {position * shifts + v: power for v, _, power, _ in found}


def budget_occasion(streams, cell, desc, regs):
    """Detections {preamble: power} of the floating-point model and after each stage of the budget."""
    blocks = stored_blocks(streams, cell, desc)
    reference = floating.occasion_spectra(streams, cell, desc)
    if blocks is None or reference is None:
        return None
    log2m = desc["fft_log2"]
    m = 1 << log2m
    nzc = 839 if log2m == 10 else 139
    ncs = desc["ncs"]
    shifts = common.shifts_per_root(nzc, ncs)
    bins = common.subcarrier_bins(nzc, m)
    reps = desc["repetitions"]
    k_scale = fixed.ifft_scale(log2m)

    captured = np.zeros((reps, common.NUM_ANTENNAS, nzc), dtype=np.complex128)
    transformed = np.zeros_like(captured)
    spectra = [[None] * common.NUM_ANTENNAS for _ in range(reps)]
    exponents = [[0] * common.NUM_ANTENNAS for _ in range(reps)]
    for rep in range(reps):
        for antenna in range(common.NUM_ANTENNAS):
            real, imag, peak = blocks[rep][antenna]
            captured[rep, antenna] = np.fft.fft(real + 1j * imag)[bins]
            s_re, s_im, exponent = fixed.fft_forward(real, imag, peak, log2m)
            spectra[rep][antenna] = (s_re, s_im)
            exponents[rep][antenna] = exponent
            transformed[rep, antenna] = (s_re[bins] + 1j * s_im[bins]) * 2.0 ** exponent

    hits = {"model": {}}
    for stage in BUDGET_STAGES:
        hits[stage] = {}
    roots = desc["roots"][:desc.get("root_count", len(desc["roots"]))]
    for position, root in enumerate(roots):
        hits["model"].update(float_hits(floating.root_pdp(reference, root, nzc, m), nzc, ncs, position, shifts, regs))
        hits["front end"].update(float_hits(floating.root_pdp(captured, root, nzc, m), nzc, ncs, position, shifts,
                                            regs))
        hits["forward FFT"].update(float_hits(floating.root_pdp(transformed, root, nzc, m), nzc, ncs, position,
                                              shifts, regs))

        # each item at its own exponent, summed in floating point
        g_re, g_im = fixed.root_bins(root, nzc, m)
        pdp = np.zeros(m)
        for rep in range(reps):
            for antenna in range(common.NUM_ANTENNAS):
                s_re, s_im = spectra[rep][antenna]
                p_re, p_im = fixed.conj_multiply(s_re, s_im, g_re, g_im)
                z_re, z_im, _ = fixed.ifft2(p_re, p_im, log2m)
                power = z_re.astype(np.float64) ** 2 + z_im.astype(np.float64) ** 2
                pdp += power * 4.0 ** (exponents[rep][antenna] + k_scale)
        hits["root and IFFT"].update(float_hits(pdp, nzc, ncs, position, shifts, regs))

        combined, total, e_max = fixed.correlate_root(spectra, exponents, root, log2m)
        scale = 4.0 ** (e_max + k_scale)
        hits["alignment and combining"].update(float_hits(combined.astype(np.float64), nzc, ncs, position, shifts,
                                                          regs, scale))
        _, found = fixed.detect_root(combined, total, e_max, position, nzc, ncs, regs)
        hits["detector"].update({hit["preamble"]: hit["peak"] * scale for hit in found})
    return hits


def budget_differences(hits):
    """Per stage: power differences in dB of the detections common with the model, and whether the sets match."""
    out = {}
    for stage in BUDGET_STAGES:
        common_set = set(hits[stage]) & set(hits["model"])
        diffs = [10.0 * np.log10(hits[stage][p] / hits["model"][p]) for p in sorted(common_set)
                 if hits[stage][p] > 0 and hits["model"][p] > 0]
        out[stage] = {"diffs": diffs, "match": set(hits[stage]) == set(hits["model"])}
    return out


def budget_table(per_occasion):
    """Lines of the error budget over a list of budget_differences results."""
    lines = [f"error budget over {len(per_occasion)} occasions: peak power against the floating-point model, "
             "fixed-point chain up to the stage and floating point after it",
             f"  {'stage':<26}{'detections':>11}{'mean dB':>9}{'rms dB':>8}{'p99 abs':>9}{'max abs':>9}"
             f"{'> 0.2 dB':>9}{'set equal':>11}"]
    for stage in BUDGET_STAGES:
        diffs = np.array([d for entry in per_occasion for d in entry[stage]["diffs"]])
        equal = sum(entry[stage]["match"] for entry in per_occasion)
        if diffs.size:
            lines.append(f"  {stage:<26}{diffs.size:>11}{diffs.mean():>+9.3f}{np.sqrt(np.mean(diffs ** 2)):>8.3f}"
                         f"{np.percentile(np.abs(diffs), 99):>9.3f}{np.abs(diffs).max():>9.3f}"
                         f"{int(np.sum(np.abs(diffs) > POWER_TARGET_DB)):>9}{equal:>11}")
        else:
            lines.append(f"  {stage:<26}{0:>11}{'-':>9}{'-':>8}{'-':>9}{'-':>9}{'-':>9}{equal:>11}")
    return lines


def delay_sweep(rng, steps):
    """One UE on shift 0 at 20 dB, delays from 0 to 10 samples: both models' timing advance and power."""
    worst_ta = 0.0
    worst_power = 0.0
    worst_model_ta = 0.0
    powers = []
    for step in range(steps + 1):
        delay = 10.0 * step / steps
        desc = {"start_subframe": 1, "sample_offset": 0, "cp_length": 3168, "band_offset_hz": 0.0, "ratio": 24,
                "fft_log2": 10, "repetitions": 1, "ncs": 32, "roots": [129], "tag": 0}
        ue = {"desc": 0, "root_pos": 0, "v": 0, "delay": delay * 24.0, "freq_offset_hz": 0.0, "taps": [[0.0, 0.0]],
              "fading": "static", "snr_db": [20.0] * 4}
        case = load({"seed": int(rng.integers(0, 2**31)), "subframes": 3, "input_rms": 2000.0, "noise": True,
                     "cells": [{"cell": 0, "regs": dict(REGS), "descriptors": [desc], "ues": [ue]}]})
        fixed_hits, float_hits, _ = compare(case)
        if 0 not in fixed_hits or 0 not in float_hits:
            print(f"delay {delay:.1f}: preamble 0 missing (fixed {sorted(fixed_hits)}, float {sorted(float_hits)})")
            worst_ta = worst_model_ta = float("inf")
            continue
        fixed_power, fixed_ta = fixed_hits[0]
        float_power, float_ta = float_hits[0]
        power = 10 * np.log10(fixed_power / float_power)
        powers.append(10 * np.log10(fixed_power))
        worst_power = max(worst_power, abs(power))
        worst_ta = max(worst_ta, abs(fixed_ta - delay))
        worst_model_ta = max(worst_model_ta, abs(fixed_ta - float_ta))
        print(f"delay {delay:5.2f}: timing advance fixed {fixed_ta:6.3f} float {float_ta:6.3f}, "
              f"power fixed minus float {power:+.3f} dB, fixed {powers[-1]:.2f} dB")
    loss = max(powers) - min(powers) if powers else float("inf")
    print(f"delay sweep: peak power spread {loss:.2f} dB, largest timing-advance error against the true delay "
          f"{worst_ta:.3f} samples, between the models {worst_model_ta:.3f} samples, power between the models "
          f"{worst_power:.3f} dB")
    return worst_model_ta <= TA_TARGET and worst_power <= POWER_TARGET_DB


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--occasions", type=int, default=200)
    parser.add_argument("--noise-only", type=int, default=60)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--budget", action="store_true", help="also print the error budget per stage")
    parser.add_argument("--delay-sweep", type=int, default=0, metavar="STEPS",
                        help="only sweep a fractional delay from 0 to 10 samples in STEPS steps")
    args = parser.parse_args(argv)
    rng = np.random.default_rng(args.seed)
    if args.delay_sweep:
        return 0 if delay_sweep(rng, args.delay_sweep) else 1

    matched = 0
    worst_power = 0.0
    worst_ta = 0.0
    power_diffs = []
    budget = []
    for index in range(args.occasions):
        case = load(random_occasion(rng, False))
        streams, _ = gen.build_streams(case)
        fixed_hits, float_hits, _ = compare(case, streams)
        if args.budget:
            cell = case["cells"][0]
            hits = budget_occasion(streams, 0, cell["descriptors"][0], cell["regs"])
            if hits is not None:
                budget.append(budget_differences(hits))
        if set(fixed_hits) == set(float_hits):
            matched += 1
        else:
            print(f"occasion {index}: fixed {sorted(fixed_hits)} float {sorted(float_hits)} "
                  f"ncs {case['cells'][0]['descriptors'][0]['ncs']} seed {case['seed']}")
        for preamble in set(fixed_hits) & set(float_hits):
            signed = 10 * np.log10(fixed_hits[preamble][0] / float_hits[preamble][0])
            power_diffs.append(signed)
            power = abs(signed)
            ta = abs(fixed_hits[preamble][1] - float_hits[preamble][1])
            worst_power = max(worst_power, power)
            worst_ta = max(worst_ta, ta)
            if power > POWER_TARGET_DB or ta > TA_TARGET:
                print(f"occasion {index} preamble {preamble}: power off by {power:.3f} dB, timing advance by {ta:.3f}")

    false_alarms = 0
    windows = 0
    for _ in range(args.noise_only):
        case = load(random_occasion(rng, True))
        fixed_hits, _, count = compare(case)
        false_alarms += len(fixed_hits)
        windows += count

    rate = matched / args.occasions if args.occasions else 1.0
    alarm_rate = false_alarms / windows if windows else 0.0
    print(f"detected set equal on {matched} of {args.occasions} occasions ({100 * rate:.2f} %, target 99 %)")
    print(f"largest power difference {worst_power:.3f} dB (target 0.2), timing advance {worst_ta:.3f} samples (target 1)")
    if power_diffs:
        diffs = np.array(power_diffs)
        print(f"power difference fixed minus float over {diffs.size} detections: mean {diffs.mean():.3f} dB, "
              f"1st to 99th percentile {np.percentile(diffs, 1):.3f} to {np.percentile(diffs, 99):.3f} dB, "
              f"{np.sum(np.abs(diffs) > POWER_TARGET_DB)} beyond 0.2 dB")
    print(f"false alarms {false_alarms} in {windows} noise-only windows ({100 * alarm_rate:.4f} %, target 0.1 %)")
    if args.budget:
        print("\n".join(budget_table(budget)))
    ok = rate >= MATCH_TARGET and worst_power <= POWER_TARGET_DB and worst_ta <= TA_TARGET
    ok = ok and alarm_rate <= FALSE_ALARM_TARGET
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())

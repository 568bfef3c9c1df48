#!/usr/bin/env python3
"""Models against each other and against the method's targets: python3 dv/ul/model/ykp_ul_selfcheck.py."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ykp_ul_common as common  # noqa: E402
import ykp_ul_fixed as fixed  # noqa: E402
import ykp_ul_float as model  # noqa: E402
import ykp_ul_gen as gen  # noqa: E402
import ykp_ul_records as records  # noqa: E402

CASES = os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "tests", "cases")

# targets of the method, in dB
SEPARATION_FOUR_LAYERS = -30.0
SEPARATION_WEAK_UE = -25.0
EVM_TARGET = -17.0
SINR_MARGIN = 0.2
NOISE_MARGIN = 0.2
GAIN_MARGIN = 0.005


def noiseless(case):
    return all(desc["snr_db"] is None for cell in case["cells"] for desc in cell["descriptors"])


def items_of(case):
    """(item, grid, noise floor) of every item of a valid allocation of a case."""
    case = gen.place(case)
    built = gen.build_grids(case)
    for cell in case["cells"]:
        regs = gen.cell_regs(cell)
        for number, desc in enumerate(cell["descriptors"]):
            grid = built[(cell["cell"], number)]
            if not records.descriptor_valid(desc):
                continue
            for alloc_index, slot in common.items_of_desc(desc):
                if records.allocation_valid(desc["allocations"][alloc_index]):
                    yield common.item_params(desc, alloc_index, slot), grid, regs["NOISE_FLOOR"]


def db(value):
    return 10 * np.log10(np.maximum(value, 1e-30))


def compare_item(item, grid, noise_floor, reverse_slope=False):
    """Per-stage differences of the fixed-point model from the floating-point model on one item."""
    dmrs_fixed, data_fixed = gen.item_samples(grid, item, complex_values=False)
    dmrs, data = gen.item_samples(grid, item)
    truth = grid["truth"][(item["alloc"], item["slot"])]
    exact = model.run_item(item, dmrs, data, noise_floor / 256.0, reverse_slope)
    result = fixed.run_item(item, dmrs_fixed, data_fixed, noise_floor, reverse_slope)
    est = result["est"]
    layers = item["layers"]

    chan = (est["chan"][0] + 1j * est["chan"][1])[:, :, :layers] * 2.0 ** est["scale"]
    reference = np.transpose(exact["est"]["smoothed"], (2, 1, 0))
    chan_error = db(np.sum(np.abs(chan - reference) ** 2, axis=(0, 1)) / np.sum(np.abs(reference) ** 2, axis=(0, 1)))
    out = (result["out"][0] + 1j * result["out"][1]) / 4096.0
    out_error = db(np.sum(np.abs(out - exact["out"]) ** 2, axis=(1, 2))
                   / np.sum(np.abs(exact["out"]) ** 2, axis=(1, 2)))
    offset_exact = exact["est"]["offset_turns"] * 2**16
    offset_fixed = np.array([value - 65536 if value >= 32768 else value for value in result["offset"]])
    return {
        "noise_db": db(result["noise"] / 256.0) - db(exact["est"]["noise"]),
        "power_db": db(np.array(result["power"]) / 256.0) - db(exact["est"]["power"]),
        "offset": offset_fixed - offset_exact,
        "chan_db": chan_error,
        "gain": np.array(result["gain"]) / 32768.0 - exact["gain"],
        "out_db": out_error,
        "sinr_fixed": model.sinr_db(out, truth["sent"]),
        "sinr_float": model.sinr_db(exact["out"], truth["sent"]),
        "sigma_limited": est["sigma"] == (1 << 24) - 1,
    }


def span(values, digits=2):
    values = np.atleast_1d(values)
    return f"{np.min(values):.{digits}f}..{np.max(values):.{digits}f}"


def budget(names, limit, random_seeds=(), reverse_slope=False):
    print("fixed-point model against the floating-point method, per item")
    print(f"{'case':24} {'item':>6} {'noise dB':>9} {'power dB':>18} {'offset':>14} {'chan dB':>14} {'gain':>16} "
          f"{'out dB':>14} {'SINR diff dB':>16}")
    worst = {"noise": 0.0, "gain": 0.0, "sinr": 0.0}
    limited = {"items": 0, "gain": 0.0, "sinr": 0.0}
    sources = [(name, common.load_case(os.path.join(CASES, name + ".json"))) for name in names]
    sources += [(f"random {seed}", common.normalize_case(gen.random_case(seed))) for seed in random_seeds]
    for name, case in sources:
        for count, (item, grid, floor) in enumerate(items_of(case)):
            if count >= limit:
                break
            figures = compare_item(item, grid, floor, reverse_slope)
            sinr = figures["sinr_fixed"] - figures["sinr_float"]
            # without noise the floating-point SINR is limited only by the input rounding, so it sets no target
            if figures["sigma_limited"]:
                limited["items"] += 1
                limited["gain"] = max(limited["gain"], float(np.max(np.abs(figures["gain"]))))
                limited["sinr"] = max(limited["sinr"], float(np.nanmax(np.abs(sinr), initial=0.0)))
            if not noiseless(case):
                worst["noise"] = max(worst["noise"], abs(figures["noise_db"]))
                worst["gain"] = max(worst["gain"], float(np.max(np.abs(figures["gain"]))))
                worst["sinr"] = max(worst["sinr"], float(np.nanmax(np.abs(sinr), initial=0.0)))

            print(f"{name:24} {item['alloc']:>3}/{item['slot']} {figures['noise_db']:9.3f} "
                  f"{span(figures['power_db'], 3):>18} {span(figures['offset'], 1):>14} "
                  f"{span(figures['chan_db'], 1):>14} {span(figures['gain'], 4):>16} "
                  f"{span(figures['out_db'], 1):>14} {span(sinr, 3):>16}")
    print(f"largest differences of the cases with noise: noise {worst['noise']:.3f} dB (target {NOISE_MARGIN}), "
          f"gain {worst['gain']:.4f} (target {GAIN_MARGIN}), SINR {worst['sinr']:.3f} dB (target {SINR_MARGIN})")
    print(f"items with sigma at 2^24 - 1: {limited['items']}, largest gain difference {limited['gain']:.4f}, "
          f"largest SINR difference {limited['sinr']:.3f} dB")
    return worst


def fixed_estimate_error_db(item, grid, floor, true_channel):
    """Error of the fixed-point model's chan, with its own slope put back per subcarrier, against the channel."""
    dmrs, data = gen.item_samples(grid, item, complex_values=False)
    est = fixed.estimate(item, dmrs, floor)
    layers, spacing = item["layers"], item["spacing"]
    k = np.arange(common.RB_SUBCARRIERS * item["num_rb"])
    chan = (est["chan"][0] + 1j * est["chan"][1])[:, :, :layers] * 2.0 ** est["scale"]
    estimated = np.transpose(chan, (2, 1, 0))[:, :, k // spacing]
    phase = (np.array(est["start"])[:, None] + np.outer(est["step"], k)) / 2.0**24
    estimated = estimated * np.exp(-2j * np.pi * phase)[:, None, :]
    error = np.mean(np.abs(estimated - true_channel) ** 2, axis=(1, 2))
    return db(error / np.mean(np.abs(true_channel) ** 2, axis=(1, 2)))


def separation():
    """Channel-estimate error of the floating-point method against the true channel."""
    results = []
    for name, layer, target in (("ul_separation_4layers", None, SEPARATION_FOUR_LAYERS),
                                ("ul_separation_mu", 1, SEPARATION_WEAK_UE)):
        case = common.load_case(os.path.join(CASES, name + ".json"))
        for item, grid, floor in items_of(case):
            dmrs, data = gen.item_samples(grid, item)
            exact = model.run_item(item, dmrs, data, 0.0)
            truth = grid["truth"][(item["alloc"], item["slot"])]
            error = model.estimate_error_db(item, exact["est"], truth["channel"])
            measured = float(np.max(error)) if layer is None else float(error[layer])
            results.append((name, item["slot"], measured, target))
            print(f"separation {name} slot {item['slot']} G {item['spacing']} S {item['smooth']}: floating-point "
                  f"estimate error per layer {np.round(error, 1)} dB, measured {measured:.1f} dB, target at most "
                  f"{target} dB: {'met' if measured <= target else 'MISSED'}")
            fixed_error = fixed_estimate_error_db(item, grid, floor, truth["channel"])
            print(f"separation {name} slot {item['slot']}: fixed-point estimate error per layer "
                  f"{np.round(fixed_error, 1)} dB")
    return results


def evm(trials, reverse_slope):
    """Output EVM of the method and of the fixed-point model: one layer, 16 resource blocks, EPA, 0.5 us, 20 dB
    SNR per antenna, averaged in power over the trials' items."""
    exact_values = []
    fixed_values = []
    for seed in range(trials):
        case = {"seed": 500 + seed, "cells": [{"cell": 0, "descriptors": [{"tag": seed, "snr_db": 20.0, "allocations": [
            {"num_rb": 16, "layers": 1, "spacing": 2, "smooth": 5,
             "slots": [{"first_rb": 30, "group": seed % 30, "shift": [0]}],
             "ues": [{"layers": 1, "channel": "epa", "delay_us": 0.5, "modulation": "16qam"}]}]}]}]}
        for item, grid, floor in items_of(common.normalize_case(case)):
            truth = grid["truth"][(item["alloc"], item["slot"])]
            dmrs, data = gen.item_samples(grid, item)
            exact = model.run_item(item, dmrs, data, floor / 256.0, reverse_slope)
            exact_values.append(float(model.evm_db(exact["out"], truth["qam"], exact["gain"])[0]))
            dmrs, data = gen.item_samples(grid, item, complex_values=False)
            result = fixed.run_item(item, dmrs, data, floor, reverse_slope)
            out = (result["out"][0] + 1j * result["out"][1]) / 4096.0
            gain = np.array(result["gain"]) / 32768.0
            fixed_values.append(float(model.evm_db(out, truth["qam"], gain)[0]))
    return tuple(db(np.mean(10 ** (np.array(values) / 10))) for values in (exact_values, fixed_values))


def main(argv=None):
    parser = argparse.ArgumentParser(description="Error budget of the fixed-point model and the method's targets.")
    parser.add_argument("cases", nargs="*", default=["ul_layers1", "ul_layers2", "ul_layers3", "ul_layers4",
                                                     "ul_spacing6", "ul_mu_mimo", "ul_delay_every_g"])
    parser.add_argument("--items", type=int, default=10, help="items per case")
    parser.add_argument("--evm-trials", type=int, default=10)
    parser.add_argument("--random", type=int, default=0, metavar="COUNT", help="also compare COUNT random cases")
    parser.add_argument("--reverse-slope", action="store_true",
                        help="put the slope back with the opposite sign in both models")
    args = parser.parse_args(argv)

    worst = budget(args.cases, args.items, range(1, args.random + 1), args.reverse_slope)
    results = separation()
    exact, result = evm(args.evm_trials, False)
    opposite, _ = evm(args.evm_trials, True)
    print(f"EVM, 1 layer, 16 RB, EPA, 0.5 us, 20 dB: floating-point {exact:.1f} dB, fixed-point {result:.1f} dB, "
          f"floating-point with the slope put back the other way {opposite:.1f} dB; target at most {EVM_TARGET} dB")
    missed = [entry for entry in results if entry[2] > entry[3]]
    failed = missed or exact > EVM_TARGET or result > EVM_TARGET
    failed = failed or worst["noise"] > NOISE_MARGIN or worst["gain"] > GAIN_MARGIN or worst["sinr"] > SINR_MARGIN
    print("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

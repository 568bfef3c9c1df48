#!/usr/bin/env python3
"""Accuracy, EVM and separation of the uplink equalizer in the simulator against the floating-point model.

python3 dv/ul/accuracy_ul.py --sim-cmd CMD [--allocations 1000] [--jobs 8] [--seed 1]

Allocations are drawn as the model's random cases draw them (1 to 4 layers, EPA or EVA, timing offsets
up to 0.5 us, SNR -5 to 30 dB per descriptor) and packed into batches of several descriptors on both
cells. Every batch is generated, run through the testbench with CMD ({seed} in it is replaced by the
batch seed) with the channel estimate probe on, and its outputs and records are compared with the
fixed-point model by the checker. Each item is then measured against the floating-point model of the
same method: post-equalization SINR against the sent values, the reported noise variance and the mean
gain. The EVM cases and the two separation cases run as batches of their own.
"""

import argparse
import json
import multiprocessing
import os
import shlex
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(HERE, "model"))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "dv"))

import accuracy  # noqa: E402
import run_ul  # noqa: E402
import ykp_ul_check as check  # noqa: E402
import ykp_ul_common as common  # noqa: E402
import ykp_ul_fixed as fixed  # noqa: E402
import ykp_ul_float as model  # noqa: E402
import ykp_ul_gen as gen  # noqa: E402
import ykp_ul_records as records  # noqa: E402

SINR_TARGET_DB = 0.2
NOISE_TARGET_DB = 0.2
GAIN_TARGET = 0.005
EVM_TARGET_DB = -17.0
SEPARATION_FOUR_LAYERS_DB = -30.0
SEPARATION_WEAK_UE_DB = -25.0
LEVELS = (256.0, 1024.0, 2048.0)
SIGMA_FULL = (1 << 24) - 1


def db(value):
    return 10.0 * np.log10(np.maximum(value, 1e-30))


# drawing

def draw_descriptor(rng, tag, allocations):
    """One subframe of consecutive random allocations at one SNR and CP."""
    allocs = []
    first = 0
    for _ in range(allocations):
        alloc = gen.random_allocation(rng, first)
        if first + alloc["num_rb"] > common.MAX_RB:
            break
        allocs.append(alloc)
        first += alloc["num_rb"]
    return {"tag": tag, "cp": "extended" if rng.random() < 0.2 else "normal",
            "snr_db": float(rng.uniform(-5, 30)), "allocations": allocs}


def draw_batches(rng, total, per_descriptor, descriptors_per_cell):
    """Cases of two cells until `total` allocations are drawn."""
    batches = []
    drawn = 0
    while drawn < total:
        cells = []
        for cell in range(common.NUM_CELLS):
            descs = []
            while len(descs) < descriptors_per_cell and drawn < total:
                desc = draw_descriptor(rng, len(descs), min(per_descriptor, total - drawn))
                drawn += len(desc["allocations"])
                descs.append(desc)
            if descs:
                cells.append({"cell": cell, "descriptors": descs})
        batches.append({"seed": int(rng.integers(0, 2**31)), "level": float(rng.choice(LEVELS)), "cells": cells})
    return batches


def evm_case(trials):
    """One layer, 16 resource blocks, EPA, 0.5 us, 20 dB per antenna, one descriptor per trial."""
    descs = []
    for trial in range(trials):
        descs.append({"tag": trial, "snr_db": 20.0, "allocations": [
            {"num_rb": 16, "layers": 1, "spacing": 2, "smooth": 5,
             "slots": [{"first_rb": 30, "group": trial % 30, "shift": [0]}],
             "ues": [{"layers": 1, "channel": "epa", "delay_us": 0.5, "modulation": "16qam"}]}]})
    return {"seed": 500, "cells": [{"cell": 0, "descriptors": descs}]}


def separation_case():
    """Both separation cases of the directed tests, one descriptor each."""
    descs = []
    for name in ("ul_separation_4layers", "ul_separation_mu"):
        with open(os.path.join(run_ul.CASES, name + ".json")) as handle:
            source = json.load(handle)
        desc = dict(source["cells"][0]["descriptors"][0], tag=len(descs))
        descs.append(desc)
    return {"seed": 118, "cells": [{"cell": 0, "descriptors": descs}]}


# block results

def read_items(outdir):
    """Item records answered OKAY: (cell, tag, alloc, slot) -> status, noise and per-layer gain."""
    items = {}
    written, _ = check.read_observed_records(os.path.join(outdir, "records.txt"))
    for cell, entries in written.items():
        for entry in entries:
            word0 = entry["words"][0]
            if (word0 >> 16) & 0xFF != records.REC_ITEM:
                continue
            key = (cell, (word0 >> 32) & 0xFFFF, (word0 >> 48) & 0xF, (word0 >> 52) & 1)
            gains = []
            for layer in range(common.MAX_LAYERS):
                entry_bits = (entry["words"][1 + layer // 2] >> (64 * (layer % 2))) & ((1 << 64) - 1)
                gains.append((entry_bits >> 48) & 0xFFFF)
            items[key] = {"status": (word0 >> 56) & 0xFF, "noise": (word0 >> 64) & 0xFFFFFFFF, "gain": gains}
    return items


def read_probe(path):
    """Chan beats per cell, grouped into items from first to last."""
    items = {}
    current = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) != 21:
                raise ValueError(f"{path}: cannot parse '{line.strip()}'")
            cell, first, last = int(words[0]), int(words[1]), int(words[2])
            chan = np.zeros((common.NUM_ANTENNAS, common.MAX_LAYERS), dtype=np.complex128)
            for index, text in enumerate(words[5:]):
                value = int(text, 16)
                chan[index // 4, index % 4] = complex(check.signed(value & 0xFFFF, 16), check.signed(value >> 16, 16))
            if first:
                current[cell] = {"sigma": int(words[3], 16), "scale": int(words[4]), "chan": []}
            current[cell]["chan"].append(chan)
            if last:
                items.setdefault(cell, []).append(current.pop(cell))
    return items


def block_outputs(dump, regions, item, cell, number):
    """Outputs [layer, symbol, k] of one item from the dump, in the floating-point model's units."""
    layers = item["layers"]
    m = common.RB_SUBCARRIERS * item["num_rb"]
    first_row = common.output_symbol_base(item["ext_cp"], item["slot"])
    count = common.data_symbol_count(item["ext_cp"], item["shortened"], item["slot"])
    out = np.zeros((layers, count, m), dtype=np.complex128)
    for layer in range(layers):
        region = regions[(cell, number, item["alloc"], layer)]
        for row in range(count):
            base = region["base"] + 4 * m * (first_row + row)
            for word_index in range(m // 4):
                word = dump.get(base + 16 * word_index)
                if word is None:
                    raise ValueError(f"output word {base + 16 * word_index:010x} missing from the dump")
                for lane in range(4):
                    real, imag = check.sample(word, lane)
                    out[layer, row, 4 * word_index + lane] = complex(real, imag)
    return out / 4096.0


def probe_error_db(item, probe_item, est, true_channel):
    """Per layer: error of the probed chan, with the slope put back, against the true channel at the group
    centres, relative to the layer's mean power there."""
    layers, spacing = item["layers"], item["spacing"]
    c0 = (spacing - 1) >> 1
    chan = np.array(probe_item["chan"])[:, :, :layers] * 2.0 ** probe_item["scale"]
    groups = chan.shape[0]
    centres = c0 + spacing * np.arange(groups)
    phase = (np.array(est["start"])[:, None] + np.outer(est["step"], centres)) / 2.0**24
    estimated = np.transpose(chan, (2, 1, 0)) * np.exp(-2j * np.pi * phase)[:, None, :]
    truth = true_channel[:, :, centres]
    error = np.mean(np.abs(estimated - truth) ** 2, axis=(1, 2))
    return db(error / np.mean(np.abs(truth) ** 2, axis=(1, 2)))


def chan_fixed_parts(est, layers):
    return (est["chan"][0][:, :, :layers], est["chan"][1][:, :, :layers])


def without_sigma_limit(item, est, grid, exact, truth, floor):
    """Gain and SINR differences of the fixed-point model from the floating-point model when sigma is
    given to the weight unit without its 24-bit limit, to tell the limit's share of a miss."""
    layers = item["layers"]
    exponent = 8 + 2 * est["scale"]
    noise = max(est["noise40"], int(floor))
    sigma = int(fixed.rnd(noise, exponent)) if exponent >= 1 else noise << -exponent
    weights = fixed.mmse(chan_fixed_parts(est, layers), sigma, est["scale"], layers)
    _, data = gen.item_samples(grid, item, complex_values=False)
    out = fixed.equalize(item, weights, est["start"], est["step"], data)
    out = (out[0] + 1j * out[1]) / 4096.0
    return {"sigma_ratio_db": float(db(sigma / SIGMA_FULL)),
            "gain": (np.array(weights["gain"][:layers]) / 32768.0 - exact["gain"]).tolist(),
            "sinr": (model.sinr_db(out, truth["sent"]) - model.sinr_db(exact["out"], truth["sent"])).tolist()}


def measure(case_path, outdir):
    """Per-item figures of the block and both models for every valid item of a batch."""
    case = gen.place(common.load_case(case_path))
    built = gen.build_grids(case)
    items = read_items(outdir)
    dump = check.read_memory(os.path.join(outdir, "dump.hex"))
    with open(os.path.join(outdir, "layout.json")) as handle:
        regions = {(region["cell"], region["desc"], region["alloc"], region["layer"]): region
                   for region in json.load(handle)["outputs"]}
    probe = read_probe(os.path.join(outdir, "chan_probe.txt"))
    results = []
    problems = []
    for cell in case["cells"]:
        floor = gen.cell_regs(cell)["NOISE_FLOOR"]
        probed = list(probe.get(cell["cell"], []))
        for number, desc in enumerate(cell["descriptors"]):
            grid = built[(cell["cell"], number)]
            for alloc_index, slot in common.items_of_desc(desc):
                alloc = desc["allocations"][alloc_index]
                if not records.allocation_valid(alloc):
                    continue
                item = common.item_params(desc, alloc_index, slot)
                label = (f"cell {cell['cell']} descriptor {number} allocation {alloc_index} slot {slot} "
                         f"({item['num_rb']} RB, L {item['layers']}, G {item['spacing']}, S {item['smooth']}, "
                         f"SNR {'none' if desc['snr_db'] is None else format(desc['snr_db'], '.1f')} dB)")
                key = (cell["cell"], desc["tag"], alloc_index, slot)
                record = items.get(key)
                probe_item = probed.pop(0) if probed else None
                if record is None or record["status"] != 0 or probe_item is None:
                    problems.append(f"{label}: no OKAY record or no probed channel")
                    continue
                truth = grid["truth"][(alloc_index, slot)]
                dmrs, data = gen.item_samples(grid, item)
                exact = model.run_item(item, dmrs, data, floor / 256.0)
                dmrs_int, _ = gen.item_samples(grid, item, complex_values=False)
                est = fixed.estimate(item, dmrs_int, floor)

                # probe against the fixed-point model's chan, sigma and scale
                layers = item["layers"]
                chan_fixed = (est["chan"][0] + 1j * est["chan"][1])[:, :, :layers]
                chan_block = np.array(probe_item["chan"])[:, :, :layers]
                probe_equal = (chan_block.shape == chan_fixed.shape and np.array_equal(chan_block, chan_fixed)
                               and probe_item["sigma"] == est["sigma"] and probe_item["scale"] == est["scale"])
                if not probe_equal:
                    problems.append(f"{label}: probed chan, sigma or scale differ from the fixed-point model")

                weights = fixed.mmse(chan_fixed_parts(est, layers), est["sigma"], est["scale"], layers)
                out = block_outputs(dump, regions, item, cell["cell"], number)
                gain = np.array(record["gain"][:layers]) / 32768.0
                unsaturated = None
                if est["sigma"] == SIGMA_FULL:
                    # a failed diagnosis is reported with the miss, never taken as a figure
                    try:
                        unsaturated = without_sigma_limit(item, est, grid, exact, truth, floor)
                    except (ArithmeticError, ValueError) as error:
                        unsaturated = {"error": str(error)}
                results.append({
                    "label": label, "layers": layers, "snr": desc["snr_db"], "level": case["level"],
                    "sinr_block": model.sinr_db(out, truth["sent"]).tolist(),
                    "sinr_float": model.sinr_db(exact["out"], truth["sent"]).tolist(),
                    "noise_db": float(db(record["noise"] / 256.0) - db(exact["est"]["noise"])),
                    "noise_raw_db": float(db(exact["est"]["noise_raw"])),
                    "gain": (gain - exact["gain"]).tolist(),
                    "gain_float": exact["gain"].tolist(),
                    "sigma_full": probe_item["sigma"] == SIGMA_FULL,
                    "evm_block": model.evm_db(out, truth["qam"], gain).tolist(),
                    "evm_float": model.evm_db(exact["out"], truth["qam"], exact["gain"]).tolist(),
                    "est_block": probe_error_db(item, probe_item, est, truth["channel"]).tolist(),
                    "est_float": model.estimate_error_db(item, exact["est"], truth["channel"]).tolist(),
                    "probe_equal": bool(probe_equal), "unsaturated": unsaturated,
                    "exponent": [int(np.min(weights["exponent"])), int(np.max(weights["exponent"]))]})
        if probed:
            problems.append(f"cell {cell['cell']}: {len(probed)} probed items more than valid items")
    return results, problems


def run_batch(job):
    """Generate, simulate, check bit-exact and measure one batch; returns plain data."""
    name, index, case, sim_cmd, build = job
    started = time.time()
    outdir = os.path.join(ROOT, build, name)
    os.makedirs(outdir, exist_ok=True)
    for stale in ("dump.hex", "records.txt", "chan_probe.txt", "sim.log", "check.log"):
        if os.path.exists(os.path.join(outdir, stale)):
            os.remove(os.path.join(outdir, stale))
    result = {"name": name, "bench_ok": False, "exact": False, "items": [], "problems": [], "lines": []}
    case_path = os.path.join(outdir, "case.json")
    with open(case_path, "w") as handle:
        json.dump(case, handle, indent=1)
    if not run_ul.generate(case_path, outdir):
        result["problems"].append("generation failed")
        return result

    seed = 2000 + index
    plusargs = [f"+seed={seed}", "+test=case", f"+case_dir={os.path.relpath(outdir, ROOT)}",
                f"+chan_probe={os.path.relpath(os.path.join(outdir, 'chan_probe.txt'), ROOT)}"]
    command = sim_cmd.replace("{seed}", str(seed)) + " " + " ".join(shlex.quote(word) for word in plusargs)
    code, text = run_ul.run(command, log=os.path.join(outdir, "sim.log"))
    closing = run_ul.closing_line(text)
    reported = sum(1 for line in text.splitlines() if line.startswith(("%Error", "ERROR")))
    result["bench_ok"] = code == 0 and closing is not None and closing[1] == 0 and closing[0] > 0 and reported == 0
    result["lines"].append(f"testbench exit code {code}, closing line {closing}, {reported} errors reported")
    result["exact"] = run_ul.model_check(name, outdir, [])
    try:
        result["items"], result["problems"] = measure(case_path, outdir)
    except (OSError, ValueError, KeyError) as error:
        result["problems"].append(f"measurement failed: {error}")
    result["seconds"] = time.time() - started
    return result


# summary

def spread(values, unit, digits=3):
    values = np.asarray(values, dtype=np.float64)
    values = values[np.isfinite(values)]
    if values.size == 0:
        return "no values"
    return (f"worst {np.max(np.abs(values)):.{digits}f}{unit}, mean {np.mean(values):+.{digits}f}{unit}, "
            f"1st/50th/99th percentile {np.percentile(values, 1):+.{digits}f}/{np.percentile(values, 50):+.{digits}f}"
            f"/{np.percentile(values, 99):+.{digits}f}{unit} over {values.size}")


def accuracy_figures(checks, items, drawn):
    sinr, noise, gain = [], [], []
    misses = {"sinr": 0, "noise": 0, "gain": 0}
    for entry in items:
        for layer in range(entry["layers"]):
            difference = entry["sinr_block"][layer] - entry["sinr_float"][layer]
            gain_difference = entry["gain"][layer]
            sinr.append(difference)
            gain.append(gain_difference)
            if not np.isfinite(difference) or abs(difference) > SINR_TARGET_DB:
                misses["sinr"] += 1
                print(f"SINR miss: {entry['label']} layer {layer}: block {entry['sinr_block'][layer]:.2f} dB, float "
                      f"{entry['sinr_float'][layer]:.2f} dB, difference {difference:+.3f} dB (sigma saturated "
                      f"{entry['sigma_full']}, level {entry['level']:.0f})")
            if abs(gain_difference) > GAIN_TARGET:
                misses["gain"] += 1
                print(f"gain miss: {entry['label']} layer {layer}: float gain {entry['gain_float'][layer]:.4f}, "
                      f"block minus float {gain_difference:+.4f} (sigma saturated {entry['sigma_full']}, level "
                      f"{entry['level']:.0f})")
        noise.append(entry["noise_db"])
        if abs(entry["noise_db"]) > NOISE_TARGET_DB:
            misses["noise"] += 1
            print(f"noise miss: {entry['label']}: block minus float {entry['noise_db']:+.3f} dB (float noise "
                  f"{entry['noise_raw_db']:.1f} dB LSB^2, sigma saturated {entry['sigma_full']}, level "
                  f"{entry['level']:.0f})")
    for entry in items:
        if entry["unsaturated"] is None or not any(abs(value) > GAIN_TARGET for value in entry["gain"]) and \
                not any(abs(a - b) > SINR_TARGET_DB for a, b in zip(entry["sinr_block"], entry["sinr_float"])):
            continue
        diagnosis = entry["unsaturated"]
        if "error" in diagnosis:
            print(f"sigma limit: {entry['label']}: the fixed-point model without the limit failed: {diagnosis['error']}")
            continue
        print(f"sigma limit: {entry['label']}: sigma needed {diagnosis['sigma_ratio_db']:+.1f} dB above 2^24 - 1; "
              f"without the limit the fixed-point model's gain differs by "
              f"{' '.join(f'{value:+.4f}' for value in diagnosis['gain'])} and its SINR by "
              f"{' '.join(f'{value:+.3f}' for value in diagnosis['sinr'])} dB from the floating-point model")
    saturated = sum(entry["sigma_full"] for entry in items)
    print(f"items run: {len(items)} of the {drawn} allocations drawn (two slots each), "
          f"{saturated} with sigma at 2^24 - 1")
    if items:
        lowest = min(entry["exponent"][0] for entry in items)
        highest = max(entry["exponent"][1] for entry in items)
        clamped = sum(entry["exponent"][0] <= -32 or entry["exponent"][1] >= 31 for entry in items)
        print(f"group weight exponent of the fixed-point model: {lowest} to {highest}, {clamped} items with a group "
              f"at the limit of -32 or 31")
    print(f"SINR block minus float: {spread(sinr, ' dB')}, {misses['sinr']} beyond 0.2 dB")
    print(f"noise block minus float: {spread(noise, ' dB')}, {misses['noise']} beyond 0.2 dB")
    print(f"mean gain block minus float: {spread(gain, '', 4)}, {misses['gain']} beyond 0.005")
    for name, values, misses_key, target in (("SINR", sinr, "sinr", "0.2 dB"), ("noise variance", noise, "noise",
                                                                                 "0.2 dB"),
                                             ("mean gain", gain, "gain", "0.005")):
        count = len(values)
        accuracy.figure(checks, f"{name} within {target} of the floating-point model",
                        f"{count - misses[misses_key]} of {count} ({misses[misses_key]} misses)",
                        count > 0 and misses[misses_key] == 0,
                        f"{'every item' if misses_key == 'noise' else 'every item and layer'}, {target}")

    # where the misses come from
    for label, chosen in (("sigma saturated", [entry for entry in items if entry["sigma_full"]]),
                          ("sigma not saturated", [entry for entry in items if not entry["sigma_full"]])):
        values = [entry["sinr_block"][layer] - entry["sinr_float"][layer] for entry in chosen
                  for layer in range(entry["layers"])]
        gains = [entry["gain"][layer] for entry in chosen for layer in range(entry["layers"])]
        noises = [entry["noise_db"] for entry in chosen]
        print(f"{label}: {len(chosen)} items; SINR {spread(values, ' dB')}; gain {spread(gains, '', 4)}; "
              f"noise {spread(noises, ' dB')}")
    for low, high in ((-5, 0), (0, 6), (6, 15), (15, 30.01)):
        chosen = [entry for entry in items if entry["snr"] is not None and low <= entry["snr"] < high]
        values = [entry["sinr_block"][layer] - entry["sinr_float"][layer] for entry in chosen
                  for layer in range(entry["layers"])]
        gains = [entry["gain"][layer] for entry in chosen for layer in range(entry["layers"])]
        print(f"SNR {low} to {high:.0f} dB: {len(chosen)} items; SINR {spread(values, ' dB')}; "
              f"gain {spread(gains, '', 4)}")


def evm_figures(checks, items):
    block = [entry["evm_block"][0] for entry in items]
    floating = [entry["evm_float"][0] for entry in items]
    for entry in items:
        print(f"EVM {entry['label']}: floating-point {entry['evm_float'][0]:.2f} dB, block {entry['evm_block'][0]:.2f} dB")
    for name, values in (("floating-point model", floating), ("block", block)):
        worst = max(values) if values else float("inf")
        mean = float(db(np.mean(10 ** (np.array(values) / 10)))) if values else float("inf")
        accuracy.figure(checks, f"output EVM of the {name}, 1 layer, 16 RB, EPA, 0.5 us, 20 dB",
                        f"worst {worst:.2f} dB, power mean {mean:.2f} dB over {len(values)} items",
                        bool(values) and worst <= EVM_TARGET_DB, "at most -17 dB")


def separation_figures(checks, items):
    for entry in items:
        print(f"separation {entry['label']}: estimate error per layer at the group centres, block "
              f"{np.round(entry['est_block'], 1).tolist()} dB, floating-point model over every subcarrier "
              f"{np.round(entry['est_float'], 1).tolist()} dB")
    four = [entry for entry in items if entry["layers"] == 4]
    weak = [entry for entry in items if entry["layers"] == 2]
    worst_four = max((max(entry["est_block"]) for entry in four), default=float("inf"))
    worst_weak = max((entry["est_block"][1] for entry in weak), default=float("inf"))
    accuracy.figure(checks, "separation, 4 layers at 0.5 us, shifts 0, 6, 3, 9: worst layer's estimate error",
                    f"{worst_four:.1f} dB over {len(four)} items", bool(four) and worst_four <= SEPARATION_FOUR_LAYERS_DB,
                    "at most -30 dB")
    accuracy.figure(checks, "separation, weaker of two UEs 20 dB apart, G = 4: estimate error",
                    f"{worst_weak:.1f} dB over {len(weak)} items", bool(weak) and worst_weak <= SEPARATION_WEAK_UE_DB,
                    "at most -25 dB")


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sim-cmd", required=True, help="simulator command; {seed} is replaced per batch")
    parser.add_argument("--allocations", type=int, default=1000)
    parser.add_argument("--per-descriptor", type=int, default=4, help="allocations per descriptor")
    parser.add_argument("--descriptors", type=int, default=4, help="descriptors per cell and batch")
    parser.add_argument("--evm-trials", type=int, default=10)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", default=os.path.join("build", "accuracy_ul"))
    args = parser.parse_args(argv)

    started = time.time()
    rng = np.random.default_rng(args.seed)
    batches = draw_batches(rng, args.allocations, args.per_descriptor, args.descriptors)
    jobs = [("separation", 0, separation_case(), args.sim_cmd, args.build),
            ("evm", 1, evm_case(args.evm_trials), args.sim_cmd, args.build)]
    jobs += [(f"batch{index:03d}", 10 + index, batch, args.sim_cmd, args.build) for index, batch in enumerate(batches)]
    print(f"{args.allocations} allocations in {len(batches)} batches, EVM and separation batches, "
          f"{args.jobs} at a time", flush=True)
    results = {}
    with multiprocessing.Pool(args.jobs) as pool:
        for result in pool.imap_unordered(run_batch, jobs):
            state = "bench pass" if result["bench_ok"] else "bench FAIL"
            exact = "equal to the fixed-point model" if result["exact"] else "NOT equal to the fixed-point model"
            print(f"{result['name']}: {len(result['items'])} items, {state}, outputs and records {exact}, "
                  f"{result.get('seconds', 0.0):.0f} s", flush=True)
            results[result["name"]] = result

    checks = [0, 0]
    for name in sorted(results):
        result = results[name]
        if not result["bench_ok"]:
            print(f"{name}: {' '.join(result['lines'])}")
        for line in result["problems"]:
            print(f"{name}: {line}")
    exact = sum(result["exact"] and result["bench_ok"] for result in results.values())
    accuracy.figure(checks, "batches passing the testbench with outputs and records equal to the fixed-point model",
                    f"{exact} of {len(jobs)}", exact == len(jobs), "all")
    probed = [entry for result in results.values() for entry in result["items"]]
    equal = sum(entry["probe_equal"] for entry in probed)
    accuracy.figure(checks, "items whose probed chan, sigma and scale equal the fixed-point model",
                    f"{equal} of {len(probed)}", equal == len(probed) and len(probed) > 0, "all")

    drawn_items = [entry for name, result in results.items() if name.startswith("batch") for entry in result["items"]]
    expected_items = 2 * sum(len(desc["allocations"]) for batch in batches for cell in batch["cells"]
                             for desc in cell["descriptors"])
    accuracy.figure(checks, "items drawn, run and measured", f"{len(drawn_items)} of {expected_items}",
                    len(drawn_items) == expected_items, "all")
    accuracy_figures(checks, drawn_items, args.allocations)
    evm_figures(checks, results.get("evm", {"items": []})["items"])
    separation_figures(checks, results.get("separation", {"items": []})["items"])
    print(f"run time {time.time() - started:.0f} s")
    print(f"{checks[0]} passed, {checks[1]} failed")
    return 0 if checks[1] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

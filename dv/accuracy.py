#!/usr/bin/env python3
"""Accuracy of the block in the simulator against the floating-point model.

python3 dv/accuracy.py --sim-cmd CMD [--occasions 2000] [--noise-windows 20000] [--jobs 8] [--seed 1]

Occasions are drawn as dv/model/ykp_accuracy.py draws them and packed into batches, one occasion per
subframe (two for two repetitions) on each of the two cells. Every batch is generated, run through the
testbench with CMD (the simulator command as dv/run_case.py takes it; {seed} in it is replaced by the
batch seed) and its written records are read back from the log. The records are then held against the
floating-point model: the false-alarm rate per window of the noise-only occasions, the share of occasions
whose detected set equals the model's, and the peak power and timing advance of every common detection.
The testbench also compares every record with the fixed-point model. The error budget of the models
(the peak power after each stage of the fixed-point chain) is printed for the signal occasions.
"""

import argparse
import json
import multiprocessing
import os
import shlex
import subprocess
import sys
import time

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv"))

import det_check  # noqa: E402
import run_case  # noqa: E402
import ykp_accuracy as drawing  # noqa: E402
import ykp_common as common  # noqa: E402
import ykp_fixed as fixed  # noqa: E402
import ykp_float as floating  # noqa: E402
import ykp_gen as gen  # noqa: E402

FALSE_ALARM_TARGET = 0.001
MATCH_TARGET = 0.99
POWER_TARGET_DB = 0.2
TA_TARGET = 1.0
RING_LOG2 = {"dring": 6, "rring": 10}


def tracked_windows(desc):
    nzc = 839 if desc["fft_log2"] == 10 else 139
    total = 0
    for position in range(len(desc["roots"])):
        _, table = fixed.windows(nzc, 1 << desc["fft_log2"], desc["ncs"], position)
        total += len(table)
    return total


def ue_power(ue, desc):
    seq = common.SEQ[desc["ratio"]]
    fraction = seq["nzc"] * seq["spacing"] / common.SAMPLE_RATE
    return float(np.mean(10.0 ** (np.array(ue["snr_db"]) / 10.0))) * fraction


def draw_occasions(rng, count, noise_windows):
    """Signal occasions, then noise-only ones until their windows reach noise_windows, mixed in one list."""
    drawn = []
    for index in range(count):
        case = drawing.random_occasion(rng, False)
        drawn.append({"kind": "signal", "number": index, "case": case})
    windows = 0
    index = 0
    while windows < noise_windows:
        case = drawing.random_occasion(rng, True)
        windows += tracked_windows(common.normalize_case(json.loads(json.dumps(case)))["cells"][0]["descriptors"][0])
        drawn.append({"kind": "noise", "number": index, "case": case})
        index += 1
    order = rng.permutation(len(drawn))
    return [drawn[k] for k in order]


def pack_batches(occasions, subframes, rng):
    """Cases of two cells, each cell taking occasions in turn while its subframes last."""
    batches = []
    position = 0
    while position < len(occasions):
        cells = []
        for cell_index in range(common.NUM_CELLS):
            descriptors = []
            ues = []
            members = []
            subframe = 1
            while position < len(occasions):
                entry = occasions[position]
                desc = dict(entry["case"]["cells"][0]["descriptors"][0])
                if subframe + desc["repetitions"] - 1 > subframes:
                    break
                desc["start_subframe"] = subframe
                desc["tag"] = len(descriptors)
                for ue in entry["case"]["cells"][0]["ues"]:
                    ues.append(dict(ue, desc=len(descriptors)))
                descriptors.append(desc)
                members.append(entry)
                subframe += desc["repetitions"]
                position += 1
            # the input level of the cell follows the mean noise level of its occasions as drawn
            noise_levels = []
            for entry, desc in zip(members, descriptors):
                load = sum(ue_power(ue, desc) for ue in entry["case"]["cells"][0]["ues"])
                noise_levels.append(entry["case"]["input_rms"] / np.sqrt(1.0 + load))
            total = sum(ue_power(ue, descriptors[ue["desc"]]) for ue in ues)
            level = float(np.mean(noise_levels) * np.sqrt(1.0 + total)) if noise_levels else 2000.0
            cells.append({"cell": cell_index, "dring_log2": RING_LOG2["dring"], "rring_log2": RING_LOG2["rring"],
                          "regs": dict(drawing.REGS), "descriptors": descriptors, "ues": ues,
                          "members": members, "level": level})
        case = {"seed": int(rng.integers(0, 2**31)), "subframes": subframes + 2, "noise": True, "cells": []}
        batches.append({"case": case, "cells": cells})
    return batches


def write_case(batch, path):
    case = dict(batch["case"])
    case["cells"] = [{key: value for key, value in cell.items() if key not in ("members", "level")}
                     for cell in batch["cells"] if cell["descriptors"]]
    with open(path, "w") as handle:
        json.dump(case, handle, indent=1)
    return case


def generate(batch, outdir):
    """Lanes, memory, host script, expected records and run limits of one batch."""
    case_path = os.path.join(outdir, "case.json")
    write_case(batch, case_path)
    code, text = run_case.run([sys.executable, os.path.join("dv", "model", "ykp_gen.py"), case_path, outdir],
                              log=os.path.join(outdir, "gen.log"))
    if code != 0:
        return None, text
    with open(os.path.join(outdir, "run.txt"), "a") as handle:
        handle.write("\n".join(run_case.last_beats(case_path)) + "\n")
    return case_path, ""


def run_batch(job):
    """Generate, simulate and compare one batch; returns plain data for the summary."""
    index, batch, sim_cmd, build, keep = job
    started = time.time()
    outdir = os.path.join(ROOT, build, f"batch{index:03d}")
    os.makedirs(outdir, exist_ok=True)
    result = {"index": index, "occasions": [], "bench_ok": False, "bench_line": "", "error": ""}

    case_path, text = generate_cells(batch, outdir)
    if case_path is None:
        result["error"] = "generation failed: " + text[-2000:]
        return result

    seed = 1000 + index
    command = sim_cmd.replace("{seed}", str(seed))
    plusargs = [f"+seed={seed}", "+test=case", f"+case_dir={os.path.relpath(outdir, ROOT)}", "+verbose=1"]
    command = command + " " + " ".join(shlex.quote(word) for word in plusargs)
    log_path = os.path.join(outdir, "sim.log")
    code, text = run_case.run(command, log=log_path)
    closing = None
    errors = 0
    for line in text.splitlines():
        match = run_case.CLOSING.match(line.strip())
        if match:
            closing = (int(match.group(1)), int(match.group(2)))
        if line.startswith("%Error") or line.startswith("ERROR"):
            errors += 1
    result["bench_ok"] = code == 0 and closing is not None and closing[1] == 0 and closing[0] > 0 and errors == 0
    result["bench_line"] = (f"exit code {code}, closing line {closing}, {errors} errors reported "
                            f"(log {os.path.relpath(log_path, ROOT)})")

    records = [det_check.decode(cell, words) for cell, words in det_check.written_records(log_path)]
    streams = common.read_lanes(outdir)
    case = common.load_case(case_path)
    for cell in case["cells"]:
        members = [entry for entry in batch["cells"] if entry["cell"] == cell["cell"]][0]["members"]
        for desc, entry in zip(cell["descriptors"], members):
            found, summaries = det_check.occasion_records(records, cell["cell"], desc)
            reference = floating.run_occasion(streams, cell["cell"], dict(desc, regs=cell["regs"]))
            expected = {} if reference is None else {hit["preamble"]: hit for hit in reference}
            pairs = []
            for preamble in sorted(set(found) & set(expected)):
                power = det_check.block_power_db(found[preamble], desc["fft_log2"]) - \
                    10.0 * np.log10(expected[preamble]["power"])
                pairs.append((preamble, float(power), float(found[preamble]["ta"] - expected[preamble]["ta"])))
            complete = len(summaries) == 1 and summaries[0]["status"] == common.STATUS_OK and \
                summaries[0]["roots"] == len(desc["roots"])
            ues = [(ue["root_pos"], ue["v"], round(ue["delay"], 1), round(ue["snr_db"][0], 1), len(ue["taps"]))
                   for ue in cell["ues"] if cell["descriptors"][ue["desc"]] is desc]
            budget = None
            if entry["kind"] == "signal" and reference is not None:
                hits = drawing.budget_occasion(streams, cell["cell"], desc, cell["regs"])
                budget = None if hits is None else drawing.budget_differences(hits)
            result["occasions"].append({
                "kind": entry["kind"], "number": entry["number"], "cell": cell["cell"],
                "subframe": desc["start_subframe"], "ncs": desc["ncs"], "ratio": desc["ratio"],
                "repetitions": desc["repetitions"], "roots": list(desc["roots"]), "ues": ues,
                "windows": tracked_windows(desc), "block": sorted(found), "model": sorted(expected),
                "captured": reference is not None, "complete": complete, "pairs": pairs, "budget": budget})
    # the lane files take about 300 MB a batch
    if not keep:
        for folder in [outdir] + [os.path.join(outdir, f"cell{cell}") for cell in range(common.NUM_CELLS)]:
            for lane in range(common.NUM_LANES):
                path = os.path.join(folder, f"lane{lane}.hex")
                if os.path.exists(path):
                    os.remove(path)
    result["seconds"] = time.time() - started
    return result


def generate_cells(batch, outdir):
    """Both cells of a batch in one run.

    The input level is one value per case, so each cell is generated as a case of its own at its own level
    and the lanes, memory image, host script and expected records of the two are merged."""
    cells = [cell for cell in batch["cells"] if cell["descriptors"]]
    merged_path = os.path.join(outdir, "case.json")
    parts = []
    for cell in cells:
        part_dir = os.path.join(outdir, f"cell{cell['cell']}")
        os.makedirs(part_dir, exist_ok=True)
        single = {"case": dict(batch["case"], input_rms=cell["level"], seed=batch["case"]["seed"] + cell["cell"]),
                  "cells": [cell]}
        path, text = generate(single, part_dir)
        if path is None:
            return None, text
        parts.append((cell, part_dir))
    lanes = {}
    for cell, part_dir in parts:
        for lane in (2 * cell["cell"], 2 * cell["cell"] + 1):
            lanes[lane] = os.path.join(part_dir, f"lane{lane}.hex")
    # a lane of a cell without occasions comes from any part: the generator writes zero samples with markers
    for lane in range(common.NUM_LANES):
        source = lanes.get(lane, os.path.join(parts[0][1], f"lane{lane}.hex"))
        with open(source) as handle, open(os.path.join(outdir, f"lane{lane}.hex"), "w") as out:
            out.write(handle.read())
    merge_text(outdir, parts)
    full = dict(batch["case"])
    full["cells"] = []
    for cell, _ in parts:
        full["cells"].append({key: value for key, value in cell.items() if key not in ("members", "level")})
    with open(merged_path, "w") as handle:
        json.dump(full, handle, indent=1)
    return merged_path, ""


def merge_text(outdir, parts):
    """Memory image, host script, expected records and run limits of both cells."""
    memory = []
    expected = ["# cell word0 word1 word2 word3"]
    apb_before = []
    apb_after = []
    cycles = 0
    run_lines = []
    for index, (cell, part_dir) in enumerate(parts):
        with open(os.path.join(part_dir, "mem.hex")) as handle:
            memory += [line for line in handle.read().splitlines() if line.strip()]
        with open(os.path.join(part_dir, "expected.txt")) as handle:
            expected += [line for line in handle.read().splitlines() if line.strip() and not line.startswith("#")]
        with open(os.path.join(part_dir, "apb.txt")) as handle:
            lines = handle.read().splitlines()
        stream = lines.index("STREAM")
        wait = [k for k, line in enumerate(lines) if line.startswith("WAIT")][0]
        head = lines[:wait] if index == 0 else lines[1:wait]
        apb_before += head
        apb_after = lines[wait:]
        assert stream > wait
        with open(os.path.join(part_dir, "run.txt")) as handle:
            for line in handle.read().splitlines():
                if line.startswith("CYCLES"):
                    cycles = max(cycles, int(line.split()[1]))
                elif line.strip() and line not in run_lines:
                    run_lines.append(line)
    with open(os.path.join(outdir, "mem.hex"), "w") as handle:
        handle.write("\n".join(memory) + "\n")
    with open(os.path.join(outdir, "expected.txt"), "w") as handle:
        handle.write("\n".join(expected) + "\n")
    with open(os.path.join(outdir, "apb.txt"), "w") as handle:
        handle.write("\n".join(apb_before + apb_after) + "\n")
    with open(os.path.join(outdir, "run.txt"), "w") as handle:
        handle.write("\n".join([f"CYCLES {cycles}"] + run_lines) + "\n")


def figure(checks, name, value_text, ok, target_text):
    print(f"{name}: {value_text} (target {target_text}) {'PASS' if ok else 'FAIL'}")
    checks[0 if ok else 1] += 1


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sim-cmd", required=True, help="simulator command; {seed} is replaced per batch")
    parser.add_argument("--occasions", type=int, default=2000)
    parser.add_argument("--noise-windows", type=int, default=20000)
    parser.add_argument("--subframes", type=int, default=40, help="subframes of occasions per batch and cell")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", default=os.path.join("build", "accuracy"))
    parser.add_argument("--keep", action="store_true", help="keep the lane files of every batch")
    args = parser.parse_args(argv)

    started = time.time()
    rng = np.random.default_rng(args.seed)
    occasions = draw_occasions(rng, args.occasions, args.noise_windows)
    batches = pack_batches(occasions, args.subframes, rng)
    print(f"{len(occasions)} occasions ({args.occasions} with UEs) in {len(batches)} batches of up to "
          f"{args.subframes} subframes per cell, {args.jobs} at a time", flush=True)
    jobs = [(index, batch, args.sim_cmd, args.build, args.keep) for index, batch in enumerate(batches)]
    results = []
    with multiprocessing.Pool(args.jobs) as pool:
        for result in pool.imap_unordered(run_batch, jobs):
            state = "bench pass" if result["bench_ok"] else "bench FAIL"
            print(f"batch {result['index']}: {len(result['occasions'])} occasions, {state}, "
                  f"{result.get('seconds', 0.0):.0f} s", flush=True)
            results.append(result)
    results.sort(key=lambda entry: entry["index"])

    checks = [0, 0]
    everything = [occasion for result in results for occasion in result["occasions"]]

    # occasions lost before the comparison
    for result in results:
        if result["error"]:
            print(f"batch {result['index']}: {result['error']}")
        if not result["bench_ok"]:
            print(f"batch {result['index']}: testbench {result['bench_line']}")
    incomplete = [occasion for occasion in everything if not occasion["complete"] or not occasion["captured"]]
    # an occasion that did not run to a complete summary counts for no figure
    everything = [occasion for occasion in everything if occasion["complete"] and occasion["captured"]]
    signal = [occasion for occasion in everything if occasion["kind"] == "signal"]
    noise = [occasion for occasion in everything if occasion["kind"] == "noise"]
    for occasion in incomplete:
        print(f"occasion not complete: cell {occasion['cell']} subframe {occasion['subframe']} "
              f"({occasion['kind']} {occasion['number']})")
    bench_ok = sum(result["bench_ok"] for result in results)
    figure(checks, "batches whose records equal the fixed-point model", f"{bench_ok} of {len(results)}",
           bench_ok == len(results) and len(results) > 0, "all")
    figure(checks, "occasions drawn, run and reported complete", f"{len(everything)} of {len(occasions)}",
           len(everything) == len(occasions), "all")

    # false alarms
    windows = sum(occasion["windows"] for occasion in noise)
    alarms = sum(len(occasion["block"]) for occasion in noise)
    model_alarms = sum(len(occasion["model"]) for occasion in noise)
    for occasion in noise:
        if occasion["block"]:
            print(f"false alarm: noise {occasion['number']} cell {occasion['cell']} subframe {occasion['subframe']} "
                  f"preambles {occasion['block']} (ncs {occasion['ncs']}, roots {occasion['roots']})")
    rate = alarms / windows if windows else float("inf")
    figure(checks, "false alarms per noise-only window",
           f"{alarms} in {windows} windows of {len(noise)} occasions run, {100 * rate:.4f} % "
           f"(floating-point model {model_alarms})",
           windows >= 20000 and rate <= FALSE_ALARM_TARGET, "at most 0.1 % over 20,000 windows")

    # detected sets
    matched = 0
    for occasion in signal:
        if occasion["block"] == occasion["model"]:
            matched += 1
            continue
        print(f"miss: occasion {occasion['number']} cell {occasion['cell']} subframe {occasion['subframe']}: "
              f"block {occasion['block']} model {occasion['model']} (ratio {occasion['ratio']}, ncs {occasion['ncs']}, "
              f"reps {occasion['repetitions']}, roots {occasion['roots']}, UEs root_pos/v/delay/snr/taps "
              f"{occasion['ues']})")
    share = matched / args.occasions if args.occasions else 0.0
    figure(checks, "occasions whose detected set equals the floating-point model",
           f"{matched} of {args.occasions} drawn, {len(signal)} run ({100 * share:.2f} %)",
           args.occasions >= 2000 and share >= MATCH_TARGET, "at least 99 % of 2,000")

    # power and timing advance of common detections
    pairs = [(occasion, pair) for occasion in everything for pair in occasion["pairs"]]
    powers = np.array([pair[1] for _, pair in pairs])
    advances = np.array([pair[2] for _, pair in pairs])
    for occasion, (preamble, power, advance) in pairs:
        if abs(power) > POWER_TARGET_DB or abs(advance) > TA_TARGET:
            print(f"off target: {occasion['kind']} {occasion['number']} cell {occasion['cell']} subframe "
                  f"{occasion['subframe']} preamble {preamble}: power {power:+.3f} dB, timing advance "
                  f"{advance:+.3f} points (ratio {occasion['ratio']}, ncs {occasion['ncs']}, UEs {occasion['ues']})")
    if powers.size:
        print(f"power against the model over {powers.size} detections: mean {powers.mean():+.3f} dB, 1st to 99th "
              f"percentile {np.percentile(powers, 1):+.3f} to {np.percentile(powers, 99):+.3f} dB, "
              f"{int(np.sum(np.abs(powers) > POWER_TARGET_DB))} beyond 0.2 dB")
        worst_power = float(np.max(np.abs(powers)))
        worst_advance = float(np.max(np.abs(advances)))
    else:
        worst_power = worst_advance = float("inf")
    figure(checks, "largest peak power difference", f"{worst_power:.3f} dB over {powers.size} detections",
           worst_power <= POWER_TARGET_DB, "within 0.2 dB")
    figure(checks, "largest timing advance difference", f"{worst_advance:.3f} points over {advances.size} detections",
           worst_advance <= TA_TARGET, "within one sample")

    # error budget of the models over the signal occasions
    budget = [occasion["budget"] for occasion in signal if occasion["budget"] is not None]
    print("\n".join(drawing.budget_table(budget)))
    figure(checks, "occasions in the error budget", f"{len(budget)} of {len(signal)} run", len(budget) == len(signal),
           "all")

    print(f"run time {time.time() - started:.0f} s")
    print(f"{checks[0]} passed, {checks[1]} failed")
    return 0 if checks[1] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Uplink stimulus generator: python3 dv/ul/model/ykp_ul_gen.py CASE.json OUTDIR."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ykp_ul_channel as channel  # noqa: E402
import ykp_ul_common as common  # noqa: E402

# register map
REG_ID = 0x000
ID_VALUE = 0x594B5501
CELL_BASE = (0x100, 0x200)
REG = {
    "CTRL": 0x00, "STATUS": 0x04, "IRQ_STATUS": 0x08, "IRQ_ENABLE": 0x0C,
    "DRING_BASE_LO": 0x10, "DRING_BASE_HI": 0x14, "DRING_LOG2": 0x18, "DRING_PROD": 0x1C, "DRING_CONS": 0x20,
    "RRING_BASE_LO": 0x24, "RRING_BASE_HI": 0x28, "RRING_LOG2": 0x2C, "RRING_WR": 0x30, "RRING_RD": 0x34,
    "BUDGET": 0x38, "WEIGHT": 0x3C, "NOISE_FLOOR": 0x40,
    "CNT_ITEMS": 0x44, "CNT_DROPPED": 0x48, "CNT_DESC_ERROR": 0x4C, "CNT_ALLOC_ERROR": 0x50,
    "CNT_RD_ERROR": 0x54, "CNT_WR_ERROR": 0x58, "CNT_RPT_ERROR": 0x5C, "CNT_EXPIRED": 0x60,
}
REG_RESET = {"BUDGET": 80000, "WEIGHT": 1, "NOISE_FLOOR": 0x100, "IRQ_ENABLE": 0}

# memory map of a case
DRING_AREA = 0x00_0010_0000
RRING_AREA = 0x00_0020_0000
TABLE_AREA = 0x00_0040_0000
GRID_AREA = 0x00_1000_0000
GRID_SPACING = 0x0010_0000
OUTPUT_AREA = 0x00_4000_0000
CELL_SPACING = 0x0800_0000

# output buffers start filled with this word, so that a missing or stray write shows
FILL_WORD = 0xA5A5A5A5_5A5A5A5A_A5A5A5A5_5A5A5A5A
GUARD_BYTES = 64
WATCHDOG_BASE = 200000
CYCLES_PER_BEAT = 2


def field(value, lsb, width):
    return (int(value) & ((1 << width) - 1)) << lsb


def pack_descriptor(desc):
    if "raw" in desc:
        return common.to_int(desc["raw"])
    word = field(desc["grid_addr"], 0, 40)
    word |= field(desc["stride"], 40, 24)
    word |= field(desc["table_addr"], 64, 40)
    word |= field(desc.get("count_field", len(desc["allocations"])), 104, 5)
    word |= field(desc.get("cp_field", 1 if desc["cp"] == "extended" else 0), 109, 2)
    word |= field(desc["tag"], 112, 16)
    return word


def pack_allocation(alloc):
    """Four 128-bit words of an allocation record."""
    if "raw" in alloc:
        return [common.to_int(word) for word in alloc["raw"]]
    outputs = alloc["out_addr"]
    word0 = field(outputs[0], 0, 40) | field(outputs[1], 40, 40) | field(outputs[2], 80, 40)
    word1 = field(outputs[3], 0, 40)
    word1 |= field(alloc["num_rb"], 40, 7)
    word1 |= field(alloc["layers"], 48, 3)
    word1 |= field(alloc["spacing"], 52, 3)
    word1 |= field(alloc["smooth"], 56, 4)
    word1 |= field(1 if alloc["shortened"] else 0, 60, 1)
    word1 |= field(sum((1 << layer) for layer in range(4) if alloc["occ"][layer]), 64, 4)
    words = [word0, word1]
    for slot in alloc["slots"]:
        word = field(slot["first_rb"], 0, 7)
        for layer in range(4):
            word |= field(slot["shift"][layer], 16 + 4 * layer, 4)
        word |= field(slot["root"], 32, 11)
        word |= field(slot["nzc"], 48, 11)
        for index, code in enumerate(slot["phase_list"]):
            word |= field(code, 64 + 2 * index, 2)
        words.append(word)
    return words


def word_of_samples(real, imag):
    """One grid beat from four antennas' I and Q."""
    word = 0
    for antenna in range(common.NUM_ANTENNAS):
        word |= field(real[antenna], 32 * antenna, 16) | field(imag[antenna], 32 * antenna + 16, 16)
    return word


def output_bytes(desc, alloc):
    rows = common.output_rows(desc["cp"] == "extended", alloc["shortened"])
    return 4 * common.RB_SUBCARRIERS * alloc["num_rb"] * rows


def repeat_subframes(case):
    """A cell with "subframes" N plays its descriptors over and over until there are N of them. Each copy
    has a tag of its own and shares the grid, allocation table and output buffers of its original."""
    for cell in case["cells"]:
        count = cell.pop("subframes", None)
        originals = cell["descriptors"]
        if count is None or not originals:
            continue
        copies = []
        for number in range(len(originals), count):
            copy = json.loads(json.dumps(originals[number % len(originals)]))
            copy["tag"] = (copy["tag"] + number) & 0xFFFF
            copy["copy_of"] = number % len(originals)
            copies.append(copy)
        originals.extend(copies)
    return case


def place(case):
    """Addresses of rings, tables, grids and output buffers; kept in the case where not given."""
    cross = case["placement"] == "cross4k"
    repeat_subframes(case)
    for cell in case["cells"]:
        index = cell["cell"]
        area = index * CELL_SPACING
        count = len(cell["descriptors"])
        cell.setdefault("dring_base", DRING_AREA + area)
        cell.setdefault("dring_log2", max(1, int(np.ceil(np.log2(max(count, 1))))))
        records = sum(2 * len(desc["allocations"]) + 1 for desc in cell["descriptors"])
        cell.setdefault("rring_base", RRING_AREA + area)
        cell.setdefault("rring_log2", min(12, max(2, int(np.ceil(np.log2(records))))))
        cell["dring_base"] = common.to_int(cell["dring_base"])
        cell["rring_base"] = common.to_int(cell["rring_base"])
        output = OUTPUT_AREA + area
        for number, desc in enumerate(cell["descriptors"]):
            if "copy_of" in desc:
                original = cell["descriptors"][desc["copy_of"]]
                desc["grid_addr"] = original["grid_addr"]
                desc["table_addr"] = original["table_addr"]
                for alloc, source in zip(desc["allocations"], original["allocations"]):
                    alloc["out_addr"] = list(source["out_addr"])
                continue
            desc.setdefault("table_addr", TABLE_AREA + area + 0x400 * number)
            grid = GRID_AREA + area + GRID_SPACING * number
            if cross and desc["allocations"]:
                # put the first chunk of slot 0's DMRS of the first allocation across a 4 KB boundary
                first = 16 * common.RB_SUBCARRIERS * desc["allocations"][0]["slots"][0]["first_rb"]
                dmrs = common.dmrs_symbol(desc["cp"] == "extended", 0) * desc["stride"]
                grid += (common.PAGE_BYTES - 384 - dmrs - first) % common.PAGE_BYTES
            desc.setdefault("grid_addr", grid)
            for alloc in desc["allocations"]:
                if "out_addr" in alloc:
                    alloc["out_addr"] = [common.to_int(value) for value in alloc["out_addr"]]
                    continue
                size = output_bytes(desc, alloc) if alloc["num_rb"] <= common.MAX_RB else 0
                addresses = []
                for layer in range(4):
                    if layer >= alloc["layers"]:
                        addresses.append(0)
                        continue
                    if cross:
                        output += (common.PAGE_BYTES - 96 - output) % common.PAGE_BYTES
                    else:
                        output += (-output) % common.PAGE_BYTES
                    addresses.append(output)
                    output += size + 2 * GUARD_BYTES
                alloc["out_addr"] = addresses
    return case


def build_grids(case):
    """Quantized grid and truth of every descriptor, keyed by (cell, descriptor)."""
    rng = np.random.default_rng(case["seed"])
    built = {}
    for cell in case["cells"]:
        for number, desc in enumerate(cell["descriptors"]):
            if "copy_of" in desc:
                built[(cell["cell"], number)] = built[(cell["cell"], desc["copy_of"])]
                continue
            grid, truth = channel.build_subframe(desc, case["level"], rng)
            noise = channel.add_noise(grid, desc, case["level"], rng)
            real, imag, clipped = channel.quantize(grid)
            built[(cell["cell"], number)] = {"real": real, "imag": imag, "truth": truth, "noise": noise,
                                             "clipped": clipped}
    return built


def item_samples(grid, item, complex_values=True):
    """DMRS [M, antenna] and data [symbol, M, antenna] of one item from a quantized grid."""
    m = common.RB_SUBCARRIERS * item["num_rb"]
    first = common.RB_SUBCARRIERS * item["first_rb"]
    band = slice(first, first + m)
    count = common.data_symbol_count(item["ext_cp"], item["shortened"], item["slot"])
    rows = [common.data_symbol(item["ext_cp"], item["slot"], index) for index in range(count)]
    dmrs_row = common.dmrs_symbol(item["ext_cp"], item["slot"])
    real, imag = grid["real"], grid["imag"]
    if complex_values:
        values = real + 1j * imag
        return values[dmrs_row, band, :], values[rows][:, band, :]
    return (real[dmrs_row, band, :], imag[dmrs_row, band, :]), (real[rows][:, band, :], imag[rows][:, band, :])


def grid_rows(desc, full_grid):
    """Subcarriers of the grid that the memory image holds."""
    if full_grid:
        return np.arange(common.GRID_SUBCARRIERS)
    used = set()
    for alloc in desc["allocations"]:
        for slot in alloc["slots"]:
            first = common.RB_SUBCARRIERS * slot["first_rb"]
            last = min(first + common.RB_SUBCARRIERS * alloc["num_rb"], common.GRID_SUBCARRIERS)
            used.update(range(first, last))
    return np.array(sorted(used), dtype=np.int64)


def memory_image(case, built):
    """Words of the initial memory as {byte address: 128-bit value}."""
    memory = {}
    for cell in case["cells"]:
        for address in range(cell["rring_base"], cell["rring_base"] + (64 << cell["rring_log2"]), 16):
            memory[address] = FILL_WORD
        for number, desc in enumerate(cell["descriptors"]):
            size = 1 << cell["dring_log2"]
            memory[cell["dring_base"] + 16 * (number % size)] = pack_descriptor(desc)
            if "copy_of" in desc:
                continue
            for index, alloc in enumerate(desc["allocations"]):
                for offset, word in enumerate(pack_allocation(alloc)):
                    memory[desc["table_addr"] + 64 * index + 16 * offset] = word
            grid = built[(cell["cell"], number)]
            subcarriers = grid_rows(desc, case["full_grid"])
            for symbol in range(grid["real"].shape[0]):
                base = desc["grid_addr"] + symbol * desc["stride"]
                for k in subcarriers:
                    memory[base + 16 * int(k)] = word_of_samples(grid["real"][symbol, k], grid["imag"][symbol, k])
            for region in output_regions(cell, desc, number):
                for address in range(region["base"] - GUARD_BYTES, region["base"] + region["bytes"] + GUARD_BYTES, 16):
                    memory[address] = FILL_WORD
    return memory


def output_regions(cell, desc, number):
    regions = []
    if "copy_of" in desc:
        return regions
    for index, alloc in enumerate(desc["allocations"]):
        layers = alloc["layers"] if 1 <= alloc["layers"] <= 4 else 0
        if alloc["num_rb"] > common.MAX_RB or alloc["num_rb"] == 0:
            continue
        for layer in range(layers):
            if alloc["out_addr"][layer] % 16:
                continue
            regions.append({"cell": cell["cell"], "desc": number, "alloc": index, "layer": layer,
                            "base": alloc["out_addr"][layer], "bytes": output_bytes(desc, alloc),
                            "m": common.RB_SUBCARRIERS * alloc["num_rb"], "ext_cp": desc["cp"] == "extended"})
    return regions


def apb_script(case):
    lines = [f"R {REG_ID:03x} {ID_VALUE:08x} ffffffff"]
    for cell in case["cells"]:
        base = CELL_BASE[cell["cell"]]

        def write(name, value, base=base):
            lines.append(f"W {base + REG[name]:03x} {value & 0xFFFFFFFF:08x}")

        write("DRING_BASE_LO", cell["dring_base"] & 0xFFFFFFF0)
        write("DRING_BASE_HI", (cell["dring_base"] >> 32) & 0xFF)
        write("DRING_LOG2", cell["dring_log2"])
        write("RRING_BASE_LO", cell["rring_base"] & 0xFFFFFFC0)
        write("RRING_BASE_HI", (cell["rring_base"] >> 32) & 0xFF)
        write("RRING_LOG2", cell["rring_log2"])
        regs = dict(REG_RESET)
        regs.update({name: common.to_int(value) for name, value in cell["regs"].items()})
        for name in ("BUDGET", "WEIGHT", "NOISE_FLOOR", "IRQ_ENABLE"):
            write(name, regs[name])
        write("DRING_PROD", len(cell["descriptors"]))
        if cell["enable"]:
            write("CTRL", 1)
    return lines


def cell_regs(cell):
    regs = dict(REG_RESET)
    regs.update({name: common.to_int(value) for name, value in cell["regs"].items()})
    return regs


def run_lines(case, expected):
    beats = 0
    for cell in case["cells"]:
        for desc in cell["descriptors"]:
            for alloc in desc["allocations"]:
                rows = common.output_rows(desc["cp"] == "extended", alloc["shortened"])
                beats += (2 * 3 + rows) * common.RB_SUBCARRIERS * alloc["num_rb"]
    lines = [f"CYCLES {WATCHDOG_BASE + CYCLES_PER_BEAT * beats}"]
    for cell in case["cells"]:
        lines.append(f"RECORDS {cell['cell']} {expected['record_counts'].get(cell['cell'], 0)}")
    for entry in case.get("axi_errors", []):
        import ykp_ul_fixed as fixed

        address, _ = fixed.error_address(case, entry)
        direction = "WRITE" if entry["kind"] in ("output_write", "record_write") else "READ"
        lines.append(f"AXI_{direction}_ERROR {address:010x} {entry.get('resp', 2)}")
    for cell in case["cells"]:
        lines.append(f"DUMP {cell['rring_base']:010x} {64 << cell['rring_log2']}")
        for number, desc in enumerate(cell["descriptors"]):
            for region in output_regions(cell, desc, number):
                start = region["base"] - GUARD_BYTES
                lines.append(f"DUMP {start:010x} {region['bytes'] + 2 * GUARD_BYTES}")
    return lines


def layout(case):
    """What the checker needs to name a word: output regions and rings."""
    regions = []
    for cell in case["cells"]:
        for number, desc in enumerate(cell["descriptors"]):
            regions.extend(output_regions(cell, desc, number))
    rings = [{"cell": cell["cell"], "base": cell["rring_base"], "log2": cell["rring_log2"]} for cell in case["cells"]]
    return {"outputs": regions, "rings": rings, "guard": GUARD_BYTES}


def write_text(path, lines):
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + ("\n" if lines else ""))


def hex_lines(memory):
    return [f"{address:010x} {memory[address]:032x}" for address in sorted(memory)]


def random_allocation(rng, first_rb, max_rb=24):
    """One valid allocation as the accuracy runs draw them: 1 to 4 layers over one or two UEs."""
    num_rb = int(rng.integers(1, max_rb + 1))
    layers = int(rng.integers(1, 5))
    spacing = int(rng.choice([value for value in common.SPACINGS if value >= layers]))
    step = 12 // spacing
    offset = int(rng.integers(0, step))
    picks = rng.permutation(spacing)[:layers]
    slots = []
    for _ in range(2):
        slot = {"first_rb": first_rb, "shift": [int(offset + step * pick) % 12 for pick in picks]}
        if num_rb >= 3:
            slot["group"] = int(rng.integers(0, 30))
        else:
            slot["phase_list"] = [int(code) for code in rng.integers(0, 4, 12 * num_rb)]
        slots.append(slot)
    ue_count = 1 if layers == 1 else int(rng.integers(1, 3))
    first_layers = layers if ue_count == 1 else int(rng.integers(1, layers))
    ues = []
    for count in ([first_layers] if ue_count == 1 else [first_layers, layers - first_layers]):
        ues.append({"layers": count, "channel": str(rng.choice(["epa", "eva"])), "delay_us": float(rng.uniform(0, 0.5)),
                    "power_db": float(rng.uniform(-3, 0)), "modulation": str(rng.choice(["qpsk", "16qam", "64qam"]))})
    return {"num_rb": num_rb, "layers": layers, "spacing": spacing, "smooth": int(rng.choice([3, 5, 7, 9, 11, 13, 15])),
            "shortened": bool(rng.random() < 0.3), "occ": [int(bit) for bit in rng.integers(0, 2, 4)],
            "slots": slots, "ues": ues}


def random_case(seed, allocations=3):
    """A one-cell, one-subframe case of random allocations at a random SNR from -5 to 30 dB."""
    rng = np.random.default_rng(seed)
    allocs = []
    first = 0
    for _ in range(allocations):
        alloc = random_allocation(rng, first)
        if first + alloc["num_rb"] > common.MAX_RB:
            break
        allocs.append(alloc)
        first += alloc["num_rb"]
    desc = {"tag": seed & 0xFFFF, "cp": "extended" if rng.random() < 0.2 else "normal",
            "snr_db": float(rng.uniform(-5, 30)), "allocations": allocs}
    level = float(rng.choice([256.0, 1024.0, 2048.0]))
    return {"seed": seed, "level": level, "cells": [{"cell": 0, "descriptors": [desc]}]}


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the memory image, register script and expected files.")
    parser.add_argument("case", help="test case; with --random, the JSON file to write")
    parser.add_argument("outdir", nargs="?")
    parser.add_argument("--no-expected", action="store_true", help="skip the fixed-point model")
    parser.add_argument("--random", type=int, metavar="SEED", help="write a random test case file and stop")
    args = parser.parse_args(argv)
    if args.random is not None:
        with open(args.case, "w") as handle:
            json.dump(random_case(args.random), handle, indent=1)
        return 0
    if args.outdir is None:
        parser.error("OUTDIR is needed")

    case = place(common.load_case(args.case))
    os.makedirs(args.outdir, exist_ok=True)
    built = build_grids(case)
    memory = memory_image(case, built)
    write_text(os.path.join(args.outdir, "mem.hex"), hex_lines(memory))
    write_text(os.path.join(args.outdir, "apb.txt"), apb_script(case))
    with open(os.path.join(args.outdir, "layout.json"), "w") as handle:
        json.dump(layout(case), handle, indent=1)

    if args.no_expected:
        import ykp_ul_records as records

        expected = {"record_counts": {}}
        for cell in case["cells"]:
            expected["record_counts"][cell["cell"]] = sum(2 * len(desc["allocations"]) + 1
                                                          if records.descriptor_valid(desc) else 1
                                                          for desc in cell["descriptors"])
    else:
        import ykp_ul_fixed as fixed

        expected = fixed.run_case(case, built, memory)
        write_text(os.path.join(args.outdir, "expected_mem.hex"), expected["memory_lines"])
        write_text(os.path.join(args.outdir, "expected_records.txt"), expected["record_lines"])
        write_text(os.path.join(args.outdir, "apb_end.txt"), expected["apb_end"])
    write_text(os.path.join(args.outdir, "run.txt"), run_lines(case, expected))
    return 0


if __name__ == "__main__":
    sys.exit(main())

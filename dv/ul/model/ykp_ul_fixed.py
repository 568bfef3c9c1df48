"""Bit-exact model of the uplink block: datapath arithmetic per item, and the records and memory of a run."""

import numpy as np

import ykp_ul_common as common
import ykp_ul_records as records

FULL = (1 << 128) - 1


# datapath

def run_item(item, dmrs, data, noise_floor):
    """Figures and outputs of one item.

    dmrs: (I, Q) int arrays [M, antenna]; data: (I, Q) int arrays [symbol, M, antenna]; noise_floor in units
    of 2^-8 LSB^2. Returns noise, power[l], offset[l], gain[l] as the record holds them and out (I, Q) as
    int arrays [layer, symbol, M]."""
    raise NotImplementedError("datapath arithmetic")


# a run

def pack_outputs(real, imag):
    """128-bit words of four consecutive subcarriers from I and Q arrays of a multiple of four values."""
    values = (real.astype(np.int64) & 0xFFFF) | ((imag.astype(np.int64) & 0xFFFF) << 16)
    words = []
    for start in range(0, values.size, 4):
        word = 0
        for index in range(4):
            word |= int(values[start + index]) << (32 * index)
        words.append(word)
    return words


def item_output_words(desc, alloc, item, result):
    """{address: word} of the outputs of one item."""
    m = common.RB_SUBCARRIERS * alloc["num_rb"]
    base = common.output_symbol_base(item["ext_cp"], item["slot"])
    real, imag = result["out"]
    words = {}
    for layer in range(alloc["layers"]):
        for symbol in range(real.shape[1]):
            address = alloc["out_addr"][layer] + 4 * (base + symbol) * m
            for offset, word in enumerate(pack_outputs(real[layer, symbol], imag[layer, symbol])):
                words[address + 16 * offset] = word
    return words


def run_case(case, built, memory):
    """Expected records, memory words and final register reads of an ordinary run of a case."""
    import ykp_ul_gen as gen

    expected_memory = {}
    by_cell = {}
    apb_end = []
    counts = {}
    for cell in case["cells"]:
        regs = gen.cell_regs(cell)
        produced = []
        for number, desc in enumerate(cell["descriptors"]):
            for region in gen.output_regions(cell, desc, number):
                for address in range(region["base"] - gen.GUARD_BYTES, region["base"] + region["bytes"] + gen.GUARD_BYTES,
                                     16):
                    expected_memory[address] = (memory.get(address, 0), FULL)
            results = {}
            if records.descriptor_valid(desc):
                grid = built[(cell["cell"], number)]
                for alloc_index, slot in common.items_of_desc(desc):
                    alloc = desc["allocations"][alloc_index]
                    if not records.allocation_valid(alloc):
                        continue
                    item = common.item_params(desc, alloc_index, slot)
                    dmrs, data = gen.item_samples(grid, item, complex_values=False)
                    result = run_item(item, dmrs, data, regs["NOISE_FLOOR"])
                    results[(alloc_index, slot)] = result
                    for address, word in item_output_words(desc, alloc, item, result).items():
                        expected_memory[address] = (word, FULL)
            produced.extend(records.descriptor_records(desc, number, results))
        numbered = records.number(produced)
        by_cell[cell["cell"]] = numbered
        counts[cell["cell"]] = len(numbered)
        apb_end.extend(final_reads(cell, numbered))

    memory_lines = [f"{address:010x} {value:032x} {mask:032x}" for address, (value, mask) in sorted(expected_memory.items())]
    return {"memory_lines": memory_lines, "record_lines": records.format_records(by_cell), "record_counts": counts,
            "apb_end": apb_end, "records": by_cell}


def final_reads(cell, numbered):
    import ykp_ul_gen as gen

    base = gen.CELL_BASE[cell["cell"]]
    counters = records.cell_counters(cell, None)
    lines = []

    def read(name, value, mask=0xFFFFFFFF):
        lines.append(f"R {base + gen.REG[name]:03x} {value & 0xFFFFFFFF:08x} {mask:08x}")

    read("DRING_CONS", len(cell["descriptors"]), 0xFFFF)
    read("RRING_WR", len(numbered), 0xFFFF)
    for name, value in counters.items():
        read(name, value, 0xFFFF)
    read("STATUS", 1 if cell["enable"] else 0, 0x3F)
    summary = any(record["kind"] == "summary" for record in numbered)
    error = any(record["kind"] == "desc_error" or (record["kind"] == "item" and (record["words"][0] >> 56) & 0xF)
                for record in numbered)
    read("IRQ_STATUS", (1 if summary else 0) | (2 if error else 0), 0x3F)
    return lines

#!/usr/bin/env python3
"""Compare a testbench dump with the expected results: python3 dv/ul/model/ykp_ul_check.py OUTDIR."""

import argparse
import json
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ykp_ul_common as common  # noqa: E402
import ykp_ul_records as records  # noqa: E402

FULL = (1 << 128) - 1
REC_BYTES = 64


def read_lines(path):
    with open(path) as handle:
        return [line.strip() for line in handle if line.strip() and not line.startswith("#")]


def read_memory(path, with_mask=False):
    memory = {}
    for line in read_lines(path):
        fields = line.split()
        if len(fields) != (3 if with_mask else 2):
            raise ValueError(f"{path}: cannot parse '{line}'")
        address = int(fields[0], 16)
        if with_mask:
            memory[address] = (int(fields[1], 16), int(fields[2], 16))
        else:
            memory[address] = int(fields[1], 16)
    return memory


def read_observed_records(path):
    written = {}
    failed = {}
    for line in read_lines(path):
        fields = line.split()
        target = written
        if fields[0] == "E":
            target = failed
            fields = fields[1:]
        if len(fields) != 6:
            raise ValueError(f"{path}: cannot parse '{line}'")
        target.setdefault(int(fields[0]), []).append(
            {"address": int(fields[1], 16), "words": [int(value, 16) for value in fields[2:6]]})
    return written, failed


def signed(value, width):
    return value - (1 << width) if value & (1 << (width - 1)) else value


def sample(word, index):
    value = (word >> (32 * index)) & 0xFFFFFFFF
    return signed(value & 0xFFFF, 16), signed(value >> 16, 16)


def name_output(layout, address):
    """(region, data symbol, first subcarrier) of an output word, or None."""
    for region in layout["outputs"]:
        if region["base"] <= address < region["base"] + region["bytes"]:
            offset = address - region["base"]
            row, byte = divmod(offset, 4 * region["m"])
            return region, row, byte // 4
    return None


def describe_region(region, row):
    base = common.output_symbol_base(region["ext_cp"], 1)
    slot = 1 if row >= base else 0
    return (f"cell {region['cell']} descriptor {region['desc']} allocation {region['alloc']} slot {slot} "
            f"layer {region['layer']} symbol {row}")


def check_memory(expected, dump, layout, limit):
    problems = []
    for address, (value, mask) in sorted(expected.items()):
        if address not in dump:
            problems.append(f"word {address:010x} missing from the dump")
            continue
        if (dump[address] ^ value) & mask == 0:
            continue
        named = name_output(layout, address)
        if named is None:
            problems.append(f"word {address:010x} outside the outputs: expected {value:032x} observed {dump[address]:032x}")
            continue
        region, row, first = named
        for index in range(4):
            lane = ((FULL >> (128 - 32)) << (32 * index)) & mask
            if (dump[address] ^ value) & lane:
                problems.append(f"{describe_region(region, row)} subcarrier {first + index}: expected "
                                f"{sample(value, index)} observed {sample(dump[address], index)}")
    shown = problems[:limit]
    if len(problems) > limit:
        shown.append(f"... {len(problems) - limit} more output mismatches")
    return problems, shown


def decode(words):
    word0 = words[0]
    kind = (word0 >> 16) & 0xFF
    text = (f"seq {word0 & 0xFFFF} type {kind} ovf {(word0 >> 24) & 1} tag {(word0 >> 32) & 0xFFFF} "
            f"status {(word0 >> 56) & 0xFF:#04x}")
    if kind == records.REC_ITEM:
        text += f" alloc {(word0 >> 48) & 0xF} slot {(word0 >> 52) & 1} noise {(word0 >> 64) & 0xFFFFFFFF}"
        for layer in range(4):
            entry = (words[1 + layer // 2] >> (64 * (layer % 2))) & ((1 << 64) - 1)
            text += (f" | L{layer} power {entry & 0xFFFFFFFF} offset {signed((entry >> 32) & 0xFFFF, 16)}"
                     f" gain {entry >> 48}")
    else:
        text += (f" counts {(word0 >> 64) & 0xFF}/{(word0 >> 72) & 0xFF}/{(word0 >> 80) & 0xFF}/"
                 f"{(word0 >> 88) & 0xFF} index {(word0 >> 96) & 0xFFFF}")
    return text


def matches(expected, words):
    return all((word ^ value) & mask == 0 for word, value, mask in zip(words, expected["words"], expected["mask"]))


def check_records(expected, observed, rings, dump, exact_sequence=False):
    """Records of every cell: count, order, contents, ring slot and what the ring holds at the end.

    Without exact_sequence the sequence numbers must run from 0 without a gap; with it they are compared with
    the expected records, as dropped records leave gaps."""
    problems = []
    for cell in sorted(set(expected) | set(observed)):
        wanted = expected.get(cell, [])
        seen = observed.get(cell, [])
        ring = rings.get(cell)
        ordered = [record for record in wanted if record["order"] == "seq"]
        floating = [record for record in wanted if record["order"] == "any"]
        if len(seen) != len(wanted):
            problems.append(f"cell {cell}: {len(seen)} records written, {len(wanted)} expected")
        position = 0
        for index, record in enumerate(seen):
            sequence = record["words"][0] & 0xFFFF
            if not exact_sequence and sequence != index & 0xFFFF:
                problems.append(f"cell {cell} record {index}: sequence {sequence}, expected {index & 0xFFFF}")
            if ring is not None:
                slot = ring["base"] + REC_BYTES * (index % (1 << ring["log2"]))
                if record["address"] != slot:
                    problems.append(f"cell {cell} record {index}: written at {record['address']:010x}, "
                                    f"expected {slot:010x}")
            found = next((entry for entry in floating if matches(entry, record["words"])), None)
            if found is not None:
                floating.remove(found)
                continue
            if position < len(ordered) and matches(ordered[position], record["words"]):
                position += 1
                continue
            if position < len(ordered):
                problems.append(f"cell {cell} record {index}:\n  expected {decode(ordered[position]['words'])}\n"
                                f"  observed {decode(record['words'])}")
                position += 1
            else:
                problems.append(f"cell {cell} record {index} not expected: {decode(record['words'])}")
        for entry in ordered[position:] + floating:
            problems.append(f"cell {cell}: record not written: {decode(entry['words'])}")

        # the ring holds the last record written to each slot
        if ring is not None and dump is not None:
            last = {}
            for record in seen:
                last[record["address"]] = record["words"]
            for address, words in last.items():
                for offset, word in enumerate(words):
                    if dump.get(address + 16 * offset) != word:
                        problems.append(f"cell {cell}: ring word {address + 16 * offset:010x} does not hold the "
                                        f"record written there")
    return problems


def timing_expected(case_path, observed):
    """Expected memory and records for the outcomes that the written records show."""
    import ykp_ul_fixed as fixed
    import ykp_ul_gen as gen

    case = gen.place(common.load_case(case_path))
    built = gen.build_grids(case)
    memory = gen.memory_image(case, built)
    written = {cell: [record["words"] for record in values] for cell, values in observed.items()}
    outcomes = fixed.outcomes_from_records(case, written)
    result = fixed.run_case(case, built, memory, outcomes)
    expected_memory = {}
    for line in result["memory_lines"]:
        address, value, mask = line.split()
        expected_memory[int(address, 16)] = (int(value, 16), int(mask, 16))
    expected_records = {}
    for cell, values in result["records"].items():
        expected_records[cell] = [{"order": record.get("order", "seq"), "words": record["words"], "mask": record["mask"]}
                                  for record in values]
    return expected_memory, expected_records


def main(argv=None):
    parser = argparse.ArgumentParser(description="Compare the testbench dump with the model's expected results.")
    parser.add_argument("outdir")
    parser.add_argument("--limit", type=int, default=50, help="output mismatches to print")
    parser.add_argument("--case", help="recompute the expected results from this case, with the outcome of every "
                        "item (expired, aborted, dropped, errors) taken from the records written")
    args = parser.parse_args(argv)

    try:
        with open(os.path.join(args.outdir, "layout.json")) as handle:
            layout = json.load(handle)
        expected_memory = read_memory(os.path.join(args.outdir, "expected_mem.hex"), with_mask=True)
        dump = read_memory(os.path.join(args.outdir, "dump.hex"))
        expected_records = records.parse_records(read_lines(os.path.join(args.outdir, "expected_records.txt")))
        observed, failed = read_observed_records(os.path.join(args.outdir, "records.txt"))
    except (OSError, ValueError) as error:
        print(f"FAIL: {error}")
        return 1

    exact_sequence = False
    if args.case:
        expected_memory, expected_records = timing_expected(args.case, observed)
        exact_sequence = True

    rings = {ring["cell"]: ring for ring in layout["rings"]}
    memory_problems, shown = check_memory(expected_memory, dump, layout, args.limit)
    record_problems = check_records(expected_records, observed, rings, dump, exact_sequence)
    for line in shown + record_problems:
        print(line)
    words = len(expected_memory)
    count = sum(len(value) for value in expected_records.values())
    print(f"outputs: {words} words, {len(memory_problems)} mismatches; records: {count} expected, "
          f"{len(record_problems)} problems; record writes with an error response: "
          f"{sum(len(value) for value in failed.values())}")
    if memory_problems or record_problems:
        print("FAIL")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())

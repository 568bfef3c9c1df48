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
    """Record writes answered OKAY and those answered with an error, per cell, in response order."""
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
    slot = 1 if row >= common.output_symbol_base(region["ext_cp"], 1) else 0
    return (f"cell {region['cell']} descriptor {region['desc']} allocation {region['alloc']} slot {slot} "
            f"layer {region['layer']} symbol {row}")


def check_memory(expected, dump, layout):
    """Every compared word of the dumped regions; returns the count of words that match and the problems."""
    problems = []
    matched = 0
    for address, (value, mask) in sorted(expected.items()):
        if address not in dump:
            problems.append(f"word {address:010x} missing from the dump")
            continue
        if (dump[address] ^ value) & mask == 0:
            matched += 1
            continue
        named = name_output(layout, address)
        if named is None:
            problems.append(f"word {address:010x} outside the outputs (guard): expected {value:032x} "
                            f"observed {dump[address]:032x}")
            continue
        region, row, first = named
        for index in range(4):
            lane = (0xFFFFFFFF << (32 * index)) & mask
            if (dump[address] ^ value) & lane:
                problems.append(f"{describe_region(region, row)} subcarrier {first + index}: expected "
                                f"{sample(value, index)} observed {sample(dump[address], index)}")
    return matched, problems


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


def final_ring(cell, seen, ring, problems):
    """Ring slots as the last OKAY write to each left them, and the first writes in response order."""
    slots = {}
    first_sequences = []
    for index, record in enumerate(seen):
        offset = record["address"] - ring["base"]
        if offset % REC_BYTES or not 0 <= offset < REC_BYTES << ring["log2"]:
            problems.append(f"cell {cell} record write {index} at {record['address']:010x}, outside the ring slots")
            continue
        sequence = record["words"][0] & 0xFFFF
        if sequence not in first_sequences:
            first_sequences.append(sequence)
        slots[offset // REC_BYTES] = record["words"]
    return slots, first_sequences


def check_records(expected, observed, rings, dump):
    """Records of every cell as the ring holds them at the end, the order of first writes, and the dump.

    A record written again after a failed write (from the failed slot on) replaces the earlier copy, so the
    slots from 0 hold the records in sequence order; a slot past them may keep a stale copy of one of them."""
    matched = 0
    problems = []
    for cell in sorted(set(expected) | set(observed)):
        wanted = expected.get(cell, [])
        seen = observed.get(cell, [])
        ring = rings[cell]
        size = 1 << ring["log2"]
        if len(wanted) > size:
            problems.append(f"cell {cell}: {len(wanted)} records expected in a ring of {size}, so they cannot be "
                            f"checked from the ring")
            continue
        slots, first_sequences = final_ring(cell, seen, ring, problems)

        for index, record in enumerate(wanted):
            if index not in slots:
                problems.append(f"cell {cell} slot {index}: not written, expected {decode(record['words'])}")
            elif matches(record, slots[index]):
                matched += 1
            else:
                problems.append(f"cell {cell} slot {index}:\n  expected {decode(record['words'])}\n"
                                f"  observed {decode(slots[index])}")
        kept = [slots[index] for index in range(len(wanted)) if index in slots]
        for index in sorted(slot for slot in slots if slot >= len(wanted)):
            if slots[index] not in kept:
                problems.append(f"cell {cell} slot {index}: record not expected: {decode(slots[index])}")

        if first_sequences != sorted(first_sequences):
            problems.append(f"cell {cell}: records first written out of sequence order: {first_sequences}")

        # the ring memory holds the last record written to each slot
        for index, words in slots.items():
            address = ring["base"] + REC_BYTES * index
            for offset, word in enumerate(words):
                if dump.get(address + 16 * offset) != word:
                    problems.append(f"cell {cell}: ring word {address + 16 * offset:010x} does not hold the record "
                                    f"written there")
    return matched, problems


def timing_expected(case_path, observed, failed):
    """Expected memory and records for the outcomes that the records written, and those whose write failed,
    show."""
    import ykp_ul_fixed as fixed
    import ykp_ul_gen as gen

    case = gen.place(common.load_case(case_path))
    built = gen.build_grids(case)
    memory = gen.memory_image(case, built)
    rings = {cell["cell"]: {"base": cell["rring_base"], "log2": cell["rring_log2"]} for cell in case["cells"]}
    written = {}
    for cell, seen in observed.items():
        slots, _ = final_ring(cell, seen, rings[cell], [])
        written[cell] = [slots[index] for index in sorted(slots)]
    failed_words = {cell: [record["words"] for record in values] for cell, values in failed.items()}
    outcomes = fixed.outcomes_from_records(case, written, {cell: 1 << ring["log2"] for cell, ring in rings.items()},
                                           failed_words)
    result = fixed.run_case(case, built, memory, outcomes)
    expected_memory = {}
    for line in result["memory_lines"]:
        address, value, mask = line.split()
        expected_memory[int(address, 16)] = (int(value, 16), int(mask, 16))
    expected_records = {cell: [{"words": record["words"], "mask": record["mask"]} for record in values]
                        for cell, values in result["records"].items()}
    return expected_memory, expected_records


def main(argv=None):
    parser = argparse.ArgumentParser(description="Compare the testbench dump with the model's expected results.")
    parser.add_argument("outdir")
    parser.add_argument("--limit", type=int, default=50, help="mismatches to print")
    parser.add_argument("--case", help="recompute the expected results from this case, with the outcome of every "
                        "item (expired, aborted, dropped, errors) taken from the records written")
    args = parser.parse_args(argv)

    try:
        with open(os.path.join(args.outdir, "layout.json")) as handle:
            layout = json.load(handle)
        dump = read_memory(os.path.join(args.outdir, "dump.hex"))
        observed, failed = read_observed_records(os.path.join(args.outdir, "records.txt"))
        if args.case:
            expected_memory, expected_records = timing_expected(args.case, observed, failed)
        else:
            expected_memory = read_memory(os.path.join(args.outdir, "expected_mem.hex"), with_mask=True)
            expected_records = records.parse_records(read_lines(os.path.join(args.outdir, "expected_records.txt")))
    except (OSError, ValueError, KeyError) as error:
        print(f"cannot check: {error}")
        print("0 passed, 1 failed")
        return 1

    rings = {ring["cell"]: ring for ring in layout["rings"]}
    words_matched, memory_problems = check_memory(expected_memory, dump, layout)
    records_matched, record_problems = check_records(expected_records, observed, rings, dump)
    for line in memory_problems[:args.limit]:
        print(line)
    if len(memory_problems) > args.limit:
        print(f"... {len(memory_problems) - args.limit} more memory mismatches")
    for line in record_problems[:args.limit]:
        print(line)
    if len(record_problems) > args.limit:
        print(f"... {len(record_problems) - args.limit} more record problems")
    print(f"memory: {len(expected_memory)} words compared, {len(memory_problems)} mismatches; records: "
          f"{sum(len(value) for value in expected_records.values())} expected, {len(record_problems)} problems; "
          f"record writes answered with an error: {sum(len(value) for value in failed.values())}")
    passed = words_matched + records_matched
    failures = len(memory_problems) + len(record_problems)
    print(f"{passed} passed, {failures} failed")
    return 0 if failures == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())

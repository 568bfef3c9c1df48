#!/usr/bin/env python3
"""Run one top-level test of the uplink equalizer: generate the case, simulate, check against the model.

python3 dv/ul/run_ul.py TEST [--seed N] [--sim-cmd CMD] [--plusarg +WORD ...]

TEST is a case name in dv/ul/tests/cases (without .json) or the directed test ul_regs. Without
--sim-cmd the testbench is built and run with Verilator; with it, CMD is the simulator command
line (file list, top and seed included) to which the test's plusargs are appended. A case's
"testbench" object may give plusargs of its own (memory latency, backpressure, reset).
"""

import argparse
import json
import os
import re
import shlex
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv"))

import run_case  # noqa: E402

DIRECTED = {"ul_regs": "regs", "ul_irq": "irq"}
CASES = os.path.join(HERE, "tests", "cases")
MODEL = os.path.join(HERE, "model")
GENERATOR = os.path.join(MODEL, "ykp_ul_gen.py")
CHECKER = os.path.join(MODEL, "ykp_ul_check.py")
CLOSING = re.compile(r"^(\d+) passed, (\d+) failed\s*$")
BENCH_FOLDERS = ("rtl", os.path.join("rtl", "chk"), os.path.join("dv", "tb"), os.path.join("dv", "ul", "tb"))
RECORD_BYTES = 64


def run(command, log=None):
    return run_case.run(command, log=log, cwd=ROOT)


def closing_line(text):
    closing = None
    for line in text.splitlines():
        match = CLOSING.match(line.strip())
        if match:
            closing = (int(match.group(1)), int(match.group(2)))
    return closing


def generate(case_path, outdir):
    code, text = run([sys.executable, GENERATOR, case_path, outdir], log=os.path.join(outdir, "gen.log"))
    if code != 0:
        print(text[-4000:])
        print(f"generator failed with exit code {code}")
        return False
    for needed in ("mem.hex", "apb.txt", "run.txt", "layout.json"):
        if not os.path.exists(os.path.join(outdir, needed)):
            print(f"generator wrote no {needed}")
            return False
    return True


def read_log(outdir):
    """Write bursts, responses and records of the run from the testbench's AXI log."""
    events = []
    path = os.path.join(outdir, "axi_log.txt")
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "RESET":
                events.clear()
            elif words[0] == "AW":
                events.append(("AW", int(words[1]), int(words[2], 16), int(words[3]), int(words[4])))
            elif words[0] == "AR":
                events.append(("AR", int(words[1]), int(words[2], 16), int(words[3]), int(words[4])))
            elif words[0] == "B":
                events.append(("B", int(words[1]), int(words[2], 16), int(words[3]), int(words[4]), int(words[5])))
            elif words[0] == "STATUS":
                events.append(("STATUS", int(words[1]), int(words[2], 16), int(words[3])))
            elif words[0] == "RECORD":
                events.append(("RECORD",) + tuple(int(word) for word in words[1:8]) + (int(words[8], 16),))
    return events


def order_checks(outdir):
    """Every write lands in an output region or a ring, and an item's record is issued after the
    responses of all its output writes. Returns (checks, failures, per-item cycle lines)."""
    events = read_log(outdir)
    if events is None:
        return 0, ["no axi_log.txt from the testbench"], []
    with open(os.path.join(outdir, "layout.json")) as handle:
        layout = json.load(handle)
    regions = layout["outputs"]
    rings = {ring["cell"]: (ring["base"], RECORD_BYTES << min(ring["log2"], 12)) for ring in layout["rings"]}
    failures = []
    checks = 0

    def region_of(address):
        for region in regions:
            if region["base"] <= address < region["base"] + region["bytes"]:
                return region
        return None

    def ring_of(address):
        for cell, (base, size) in rings.items():
            if base <= address < base + size:
                return cell
        return None

    # subcarriers and data rows of every item, for the read beats it costs
    shape = {}
    for region in regions:
        rows = region["bytes"] // (4 * region["m"])
        first = 5 if region["ext_cp"] else 6
        for slot, count in ((0, first), (1, rows - first)):
            shape[(region["cell"], region["desc"], region["alloc"], slot)] = (region["m"], count)

    # last output response per (cell, descriptor, allocation, slot)
    last_response = {}
    previous = {}
    record_issue = {}
    descriptor = {cell: 0 for cell in rings}
    cycles = []
    for event in events:
        if event[0] == "AW":
            _, ident, address, beats, cycle = event
            checks += 1
            end = address + 16 * beats - 1
            if ring_of(address) is not None:
                record_issue[address] = cycle
                continue
            region = region_of(address)
            if region is None or region_of(end) is not region:
                failures.append(f"write of {beats} beats at 0x{address:010x} (ID {ident}) outside every output region")
                continue
            if region["cell"] != ident:
                failures.append(f"output write at 0x{address:010x} carries ID {ident}, cell {region['cell']}")
        elif event[0] == "B":
            _, ident, address, beats, resp, cycle = event
            region = region_of(address)
            if region is None:
                continue
            rows_slot0 = 5 if region["ext_cp"] else 6
            row = (address - region["base"]) // (4 * region["m"])
            slot = 0 if row < rows_slot0 else 1
            key = (region["cell"], region["desc"], region["alloc"], slot)
            last_response[key] = max(last_response.get(key, 0), cycle)
        elif event[0] == "RECORD":
            cell, sequence, kind, alloc, slot, since, cycle, address = event[1:]
            if kind == 1:
                key = (cell, descriptor[cell], alloc, slot)
                issued = record_issue.get(address)
                checks += 1
                if issued is None:
                    failures.append(f"cell {cell} record {sequence} answered with no write address seen")
                elif key in last_response and last_response[key] >= issued:
                    failures.append(f"cell {cell} allocation {alloc} slot {slot}: record issued at cycle {issued}, "
                                    f"an output write answered at cycle {last_response[key]}")
                step = cycle - previous[cell] if cell in previous else None
                m, rows = shape.get(key, (0, 0))
                beats = 3 * m + rows * m
                line = (f"cell {cell} descriptor {descriptor[cell]} allocation {alloc} slot {slot}: "
                        f"{since} cycles from DRING_PROD")
                if step is not None:
                    line += f", {step} since the previous record, {beats} read beats, {step - beats} over them"
                cycles.append((line, m // 12, step, beats))
            else:
                descriptor[cell] += 1
            previous[cell] = cycle
    return checks, failures, cycles


# memory latency up to 1,000 cycles with heavy backpressure, as the Makefile's slow variants
SLOW_MEMORY = ["+axi_latency=1000", "+axi_ready=30", "+axi_valid=40", "+cycles_percent=300"]

# error and abort tests: a case played with one fault, checked against the rules of the
# interface specification rather than the model
SPEC_TESTS = {
    "ul_err_grid": {"case": "ul_tb_errors", "fault": "grid_read", "desc": 0, "alloc": 1, "slot": 0},
    "ul_err_grid_data": {"case": "ul_tb_errors", "fault": "grid_read", "desc": 0, "alloc": 1, "slot": 0,
                         "data_chunk": 1, "resp": 3},
    "ul_err_output": {"case": "ul_tb_errors", "fault": "output_write", "desc": 0, "alloc": 1, "slot": 1},
    "ul_err_record": {"case": "ul_tb_errors", "fault": "record_write", "index": 2},
    "ul_err_fetch": {"case": "ul_tb_errors", "fault": "descriptor_read", "desc": 1},
    "ul_err_table": {"case": "ul_tb_errors", "fault": "table_read", "desc": 1},
    "ul_abort": {"case": "ul_tb_mixed", "fault": "abort", "cell": 0, "after": 15000},
    "ul_ring_full": {"case": "ul_tb_ring_full", "fault": "ring_full"},
    "ul_budget": {"case": "ul_tb_budget", "fault": "budget"},
    "ul_queue_full": {"case": "ul_tb_queue_full", "fault": "queue_full", "plusargs": SLOW_MEMORY},
}
FAULT_CELL = 0

# aborts at a stage of one item of cell 0 (descriptor, allocation, slot), with slow memory, and the
# cell then run again with the rings and work of a second case
for _stage in ("pass1", "pass2", "weights", "output"):
    SPEC_TESTS[f"ul_abort_{_stage}"] = {"case": "ul_tb_mixed", "fault": "abort", "cell": 0, "stage": _stage,
                                        "item": (0, 3, 0), "rerun": "ul_tb_rerun", "plusargs": SLOW_MEMORY}

# the same while the descriptor read of descriptor 1 is outstanding, which must not be consumed
SPEC_TESTS["ul_abort_fetch"] = {"case": "ul_tb_mixed", "fault": "abort", "cell": 0, "stage": "fetch",
                                "item": (1, 0, 0), "rerun": "ul_tb_rerun", "plusargs": SLOW_MEMORY}

# units that hold work of the cell when the abort starts, by stage
STAGE_BUSY = {"pass1": ("rd", "chest"), "pass2": ("rd", "chest"), "weights": ("mmse",), "output": ("wr",),
              "fetch": ()}
BUSY_NAMES = ("rd", "ref", "chest", "mmse", "eq", "wr")

# cases played with plusargs of their own
PLUSARG_TESTS = {"ul_reset_flight": ("ul_tb_mixed", ["+reset_after=6000", "+reset_in_flight=1"] + SLOW_MEMORY)}

# cases played again with the check of STATUS bits 5:4 against the descriptors still in work
HELD_TESTS = {"ul_desc_held": "ul_tb_full_band"}
REG_OFFSET = {"CTRL": 0x00, "STATUS": 0x04, "IRQ_STATUS": 0x08, "DRING_CONS": 0x20, "RRING_WR": 0x30,
              "CNT_ITEMS": 0x44, "CNT_DROPPED": 0x48, "CNT_DESC_ERROR": 0x4C, "CNT_ALLOC_ERROR": 0x50,
              "CNT_RD_ERROR": 0x54, "CNT_WR_ERROR": 0x58, "CNT_RPT_ERROR": 0x5C, "CNT_EXPIRED": 0x60}
CELL_BASE = (0x100, 0x200)


def placed_case(case_path):
    sys.path.insert(0, MODEL)
    import ykp_ul_common as common
    import ykp_ul_gen as gen

    return common, gen.place(common.load_case(case_path))


def fault_setup(spec, case_path, outdir):
    """Run-file lines and plusargs of the fault, and the records each cell must reach."""
    common, case = placed_case(case_path)
    cells = {cell["cell"]: cell for cell in case["cells"]}
    cell = cells[FAULT_CELL]
    counts = {number: sum(2 * len(desc["allocations"]) + 1 for desc in entry["descriptors"])
              for number, entry in cells.items()}
    lines, plusargs = [], []
    fault = spec["fault"]
    if fault == "grid_read":
        desc = cell["descriptors"][spec["desc"]]
        slot = desc["allocations"][spec["alloc"]]["slots"][spec["slot"]]
        symbol = common.dmrs_symbol(desc["cp"] == "extended", spec["slot"])
        if "data_chunk" in spec:
            # one pass-3 data burst only: the first data symbol at the given chunk
            symbol = common.data_symbol(desc["cp"] == "extended", spec["slot"], 0)
        address = (desc["grid_addr"] + symbol * desc["stride"] + 16 * common.RB_SUBCARRIERS * slot["first_rb"]
                   + 16 * common.CHUNK_SUBCARRIERS * spec.get("data_chunk", 0))
        lines.append(f"AXI_READ_ERROR {address:010x} {spec.get('resp', 2)}")
    elif fault == "output_write":
        desc = cell["descriptors"][spec["desc"]]
        alloc = desc["allocations"][spec["alloc"]]
        row = common.output_symbol_base(desc["cp"] == "extended", spec["slot"])
        address = alloc["out_addr"][0] + 4 * row * common.RB_SUBCARRIERS * alloc["num_rb"]
        lines.append(f"AXI_WRITE_ERROR {address:010x} 2")
    elif fault == "record_write":
        lines.append(f"AXI_WRITE_ERROR {cell['rring_base'] + 64 * spec['index']:010x} 2")
        counts[FAULT_CELL] -= 1
    elif fault in ("descriptor_read", "table_read"):
        desc = cell["descriptors"][spec["desc"]]
        address = cell["dring_base"] + 16 * spec["desc"] if fault == "descriptor_read" else desc["table_addr"]
        lines.append(f"AXI_READ_ERROR {address:010x} 2")
        counts[FAULT_CELL] = sum(2 * len(entry["allocations"]) + 1 for entry in cell["descriptors"][:spec["desc"]])
    elif fault == "abort" and "stage" in spec:
        address, count, delay = abort_trigger(common, cells[spec["cell"]], spec)
        plusargs += [f"+abort_cell={spec['cell']}", f"+abort_address={address:x}", f"+abort_count={count}",
                     f"+abort_delay={delay}"]
        rerun_dir = os.path.join(outdir, "rerun")
        os.makedirs(rerun_dir, exist_ok=True)
        for stale in ("records.txt", "dump.hex"):
            if os.path.exists(os.path.join(rerun_dir, stale)):
                os.remove(os.path.join(rerun_dir, stale))
        if not generate(os.path.join(CASES, spec["rerun"] + ".json"), rerun_dir):
            raise RuntimeError("the second run's case was not generated")
        plusargs.append(f"+rerun_dir={os.path.relpath(rerun_dir, ROOT)}")
    elif fault == "abort":
        plusargs += [f"+abort_cell={spec['cell']}", f"+abort_after={spec['after']}"]
    elif fault in ("ring_full", "queue_full"):
        # the records dropped count towards the cell's completion: software never reads the ring,
        # or the report queue overflows
        lines.append(f"COUNT_DROPPED {FAULT_CELL}")
    plusargs += spec.get("plusargs", [])
    run_path = os.path.join(outdir, "run.txt")
    with open(run_path) as handle:
        kept = [line for line in handle.read().splitlines() if not line.startswith("RECORDS")]
    kept += [f"RECORDS {number} {count}" for number, count in sorted(counts.items())]
    with open(run_path, "w") as handle:
        handle.write("\n".join(kept + lines) + "\n")
    return case, plusargs


def abort_trigger(common, cell, spec):
    """Address, occurrence and delay of the bus event at which the stage's abort is written: the
    second DMRS chunk of the item read in pass 1 or 2, the data of its second chunk read in pass 3
    while the weights are computed, its first output burst, or the read of the descriptor itself."""
    number, alloc_index, slot = spec["item"]
    desc = cell["descriptors"][number]
    alloc = desc["allocations"][alloc_index]
    item = common.item_params(desc, alloc_index, slot)
    ext_cp = desc["cp"] == "extended"
    chunk = 16 * common.CHUNK_SUBCARRIERS

    def row(symbol):
        return desc["grid_addr"] + symbol * desc["stride"] + 16 * common.RB_SUBCARRIERS * item["first_rb"]

    stage = spec["stage"]
    if stage == "fetch":
        return cell["dring_base"] + 16 * (number % (1 << cell["dring_log2"])), 1, 0
    if stage in ("pass1", "pass2"):
        return row(common.dmrs_symbol(ext_cp, slot)) + chunk, 1 if stage == "pass1" else 2, 0
    if stage == "weights":
        return row(common.data_symbol(ext_cp, slot, 0)) + chunk, 1, 0
    m = common.RB_SUBCARRIERS * alloc["num_rb"]
    return alloc["out_addr"][0] + 4 * common.output_symbol_base(ext_cp, slot) * m, 1, 0


def read_records(outdir):
    """Record writes in response order: (cell, address, error, fields of word 0)."""
    records = []
    with open(os.path.join(outdir, "records.txt")) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            error = words[0] == "E"
            if error:
                words = words[1:]
            word0 = int(words[2], 16)
            records.append({"cell": int(words[0]), "address": int(words[1], 16), "error": error,
                            "seq": word0 & 0xFFFF, "type": (word0 >> 16) & 0xFF, "overflow": (word0 >> 24) & 1,
                            "tag": (word0 >> 32) & 0xFFFF, "alloc": (word0 >> 48) & 0xF, "slot": (word0 >> 52) & 1,
                            "status": (word0 >> 56) & 0xFF, "counts": [(word0 >> (64 + 8 * k)) & 0xFF for k in range(4)],
                            "index": (word0 >> 96) & 0xFFFF, "words": [int(word, 16) for word in words[2:6]]})
    return records


def read_regs(outdir):
    regs = {}
    with open(os.path.join(outdir, "regs.txt")) as handle:
        for line in handle:
            words = line.split()
            if len(words) == 2:
                regs[int(words[0], 16)] = int(words[1], 16)
    return regs


def spec_checks(spec, case, outdir):
    """Checks of a fault test from the interface specification. Returns (checks, failures)."""
    failures = []
    checks = [0]

    def expect(what, observed, expected):
        checks[0] += 1
        if observed != expected:
            failures.append(f"{what}: expected {expected}, observed {observed}")

    if not os.path.exists(os.path.join(outdir, "records.txt")) or not os.path.exists(os.path.join(outdir, "regs.txt")):
        return 0, ["the testbench wrote no records.txt or regs.txt"]
    records = read_records(outdir)
    regs = read_regs(outdir)

    def reg(cell, name):
        return regs.get(CELL_BASE[cell] + REG_OFFSET[name], -1)

    fault = spec["fault"]
    for cell in case["cells"]:
        number = cell["cell"]
        written = [record for record in records if record["cell"] == number and not record["error"]]
        failed = [record for record in records if record["cell"] == number and record["error"]]
        descs = cell["descriptors"]
        faulty = number == FAULT_CELL and fault != "abort" or fault == "abort" and number == spec["cell"]

        # sequence numbers rise by one, except past a lost record; a record rewritten after a
        # failed one counts once
        latest = {record["seq"]: record for record in written}
        own = [latest[sequence] for sequence in sorted(latest)]
        sequences = [record["seq"] for record in own]
        lost = []
        if fault == "record_write" and number == FAULT_CELL:
            expect(f"cell {number} record writes answered with an error", len(failed), 1)
            lost = [spec["index"]]
        else:
            expect(f"cell {number} records written twice", len(written), len(own))
        if fault == "queue_full" and number == FAULT_CELL:
            queue_full_checks(cell, own, lambda name, cell_number=number: reg(cell_number, name), expect, outdir)
            continue
        expected_sequences = [value for value in range(len(own) + len(lost)) if value not in lost]
        expect(f"cell {number} sequence numbers", sequences, expected_sequences)
        if fault == "ring_full" and number == FAULT_CELL:
            size = 1 << cell["rring_log2"]
            total = sum(2 * len(desc["allocations"]) + 1 for desc in descs)
            expect("records written into a full ring", len(own), size)
            expect("CNT_DROPPED", reg(number, "CNT_DROPPED"), total - size)
            expect("RRING_WR", reg(number, "RRING_WR"), size)
            expect("IRQ_STATUS record dropped", reg(number, "IRQ_STATUS") & 0x10, 0x10)
            expect("CNT_ITEMS", reg(number, "CNT_ITEMS"), total - len(descs))
            expect("STATUS", reg(number, "STATUS"), 0x01)
            continue
        expect(f"cell {number} overflow flags", sum(record["overflow"] for record in own), 0)

        # records per descriptor in order: items, then the summary
        position = 0
        produced = 0
        held = len(descs)
        if faulty and fault in ("descriptor_read", "table_read"):
            held = spec["desc"]
        elif faulty and spec.get("stage") == "fetch":
            held = spec["item"][0]
        for index, desc in enumerate(descs[:held]):
            allocations = len(desc["allocations"])
            items = []
            while position < len(own) and own[position]["type"] == 1:
                items.append(own[position])
                position += 1
            summary = own[position] if position < len(own) else None
            position += 1
            if summary is None or summary["type"] != 2:
                failures.append(f"cell {number} descriptor {index}: no summary after its item records")
                checks[0] += 1
                break
            expect(f"cell {number} descriptor {index} summary tag", summary["tag"], desc["tag"])
            expect(f"cell {number} descriptor {index} summary index", summary["index"], index)
            expect(f"cell {number} descriptor {index} summary counts add up", sum(summary["counts"]), 2 * allocations)
            aborted = bool(summary["status"] & 0x10)
            if fault == "abort" and faulty:
                expect(f"cell {number} descriptor {index} summary status", summary["status"] & ~0x10, 0)
                for item in items:
                    expect(f"cell {number} descriptor {index} item {item['alloc']}/{item['slot']} status",
                           item["status"] & ~0x10, 0)
                if not aborted:
                    expect(f"cell {number} descriptor {index} item records", len(items), 2 * allocations)
                continue
            if fault == "budget" and faulty:
                # items not issued when the budget ran out expire, at the end of the descriptor
                expired = [item for item in items if item["status"] == 0x08]
                expect(f"cell {number} descriptor {index} summary status", summary["status"],
                       0x08 if expired else 0)
                expect(f"cell {number} descriptor {index} summary expired", summary["counts"][1], len(expired))
                expect(f"cell {number} descriptor {index} expired items last",
                       [item["status"] for item in items],
                       [0] * (len(items) - len(expired)) + [0x08] * len(expired))
                expect(f"cell {number} descriptor {index} item records", len(items), 2 * allocations)
                continue
            expect(f"cell {number} descriptor {index} summary status", summary["status"], 0)
            expect(f"cell {number} descriptor {index} summary processed", summary["counts"][0], 2 * allocations)
            order = [(alloc, slot) for alloc in range(allocations) for slot in (0, 1)]
            if lost and produced <= lost[0] < produced + len(order):
                del order[lost[0] - produced]
            produced += 2 * allocations + 1
            expect(f"cell {number} descriptor {index} item order", [(item["alloc"], item["slot"]) for item in items],
                   order)
            for item in items:
                status = 0
                if faulty and index == spec.get("desc") and item["alloc"] == spec.get("alloc") \
                        and item["slot"] == spec.get("slot"):
                    status = {"grid_read": 0x02, "output_write": 0x04}[fault]
                expect(f"cell {number} descriptor {index} item {item['alloc']}/{item['slot']} status",
                       item["status"], status)
                expect(f"cell {number} descriptor {index} item {item['alloc']}/{item['slot']} tag",
                       item["tag"], desc["tag"])
        expect(f"cell {number} records beyond its descriptors", len(own) - position, 0)

        # registers
        irq = reg(number, "IRQ_STATUS")
        if not faulty:
            expect(f"cell {number} IRQ_STATUS", irq, 0x01)
            expect(f"cell {number} STATUS", reg(number, "STATUS"), 0x01)
            continue
        items_total = sum(2 * len(desc["allocations"]) for desc in descs)
        if fault == "grid_read":
            expect("CNT_RD_ERROR", reg(number, "CNT_RD_ERROR"), 1)
            expect("CNT_ITEMS", reg(number, "CNT_ITEMS"), items_total)
            expect("IRQ_STATUS", irq, 0x03)
        elif fault == "output_write":
            expect("CNT_WR_ERROR", reg(number, "CNT_WR_ERROR"), 1)
            expect("CNT_ITEMS", reg(number, "CNT_ITEMS"), items_total)
            expect("IRQ_STATUS", irq, 0x03)
        elif fault == "record_write":
            expect("CNT_RPT_ERROR", reg(number, "CNT_RPT_ERROR"), 1)
            expect("STATUS", reg(number, "STATUS"), 0x09)
            expect("IRQ_STATUS", irq, 0x09)
            expect("RRING_WR", reg(number, "RRING_WR"), len(own))
            # slots below RRING_WR hold the records in rising sequence order
            ring = [record for record in own if record["address"] >= cell["rring_base"]]
            final = {}
            for record in ring:
                final[(record["address"] - cell["rring_base"]) // 64] = record["seq"]
            expect("ring slots after the rewrite", [final.get(slot) for slot in range(len(own))],
                   [slot if slot < spec["index"] else slot + 1 for slot in range(len(own))])
        elif fault in ("descriptor_read", "table_read"):
            expect("CTRL", reg(number, "CTRL"), 0)
            expect("STATUS", reg(number, "STATUS") & 0x0F, 0x04)
            expect("IRQ_STATUS", irq & 0x04, 0x04)
            expect("DRING_CONS", reg(number, "DRING_CONS"), spec["desc"])
        elif fault == "budget":
            expired = sum(1 for record in own if record["type"] == 1 and record["status"] == 0x08)
            expect("CNT_EXPIRED", reg(number, "CNT_EXPIRED"), expired)
            expect("an item expired", expired > 0, True)
            expect("IRQ_STATUS", irq, 0x03)
        elif fault == "abort":
            expect("CTRL", reg(number, "CTRL"), 0)
            expect("STATUS", reg(number, "STATUS") & 0x03, 0)
            expect("IRQ_STATUS abort done", irq & 0x20, 0x20)
    return checks[0], failures


def queue_full_checks(cell, own, reg, expect, outdir):
    """Records dropped for a full report queue: counted, flagged in a later record written, never a
    stall, and the counters count every record produced. The queue holds eight records waiting for
    their first write, and up to eight record writes of the cell can be outstanding besides. A drop
    flags the next record written, the oldest of the eight waiting, so the first flagged record has
    exactly seven records kept between it and the first dropped one, and when it is issued at most
    sixteen records older than the first dropped one are unanswered."""
    import ykp_ul_records as records

    descs = cell["descriptors"]
    total = sum(2 * len(desc["allocations"]) + 1 for desc in descs)
    invalid = sum(2 for desc in descs for alloc in desc["allocations"] if not records.allocation_valid(alloc))
    valid = sum(2 * len(desc["allocations"]) for desc in descs) - invalid
    dropped = reg("CNT_DROPPED")
    flagged = [record["seq"] for record in own if record["overflow"]]
    expect("records dropped for the full queue", dropped > 0, True)
    expect("records written and dropped", len(own) + dropped, total)
    expect("a record written after the drops carries the overflow flag", len(flagged) > 0, True)
    expect("overflow flags at most one per dropped record", len(flagged) <= dropped, True)
    expect("sequence numbers rise", [record["seq"] for record in own], sorted(record["seq"] for record in own))
    expect("RRING_WR", reg("RRING_WR"), len(own))
    expect("CNT_ALLOC_ERROR", reg("CNT_ALLOC_ERROR"), invalid)
    expect("CNT_ITEMS", reg("CNT_ITEMS"), valid)
    expect("IRQ_STATUS dropped and error", reg("IRQ_STATUS") & 0x12, 0x12)
    expect("STATUS", reg("STATUS"), 0x01)

    events = read_log(outdir)
    if events is None:
        expect("the testbench's AXI log", None, "axi_log.txt")
        return
    ring_base = cell["rring_base"]
    ring_end = ring_base + RECORD_BYTES * (1 << cell["rring_log2"])
    issued = {}
    answered = {}
    steps = []
    for event in events:
        if event[0] in ("AW", "B") and event[1] == cell["cell"] and ring_base <= event[2] < ring_end:
            if event[0] == "AW":
                issued.setdefault(event[2], []).append(event[4])
                steps.append((event[4], 1, 1))
            else:
                steps.append((event[5], 0, -1))
        elif event[0] == "RECORD" and event[1] == cell["cell"]:
            answered[event[2]] = (event[7], event[8])

    # record writes outstanding, a response counted before an address in the same cycle
    outstanding = 0
    most = 0
    for _, _, change in sorted(steps):
        outstanding += change
        most = max(most, outstanding)
    expect("record writes of the cell outstanding at once, at most eight", most <= 8, True)

    sequences = set(answered)
    missing = [value for value in range(total) if value not in sequences]
    expect("a sequence number missing from the records written", len(missing) > 0, True)
    if not flagged or not missing:
        return
    first_dropped = missing[0]
    flag_address = answered[flagged[0]][1]
    expect(f"write address of the first flagged record ({flagged[0]}) in the log", flag_address in issued, True)
    if flag_address not in issued:
        return
    first_flag = min(issued[flag_address])
    between = [value for value in sequences if flagged[0] < value < first_dropped]
    expect(f"records kept between the first flagged record ({flagged[0]}) and the first dropped one "
           f"({first_dropped}), the seven queued behind it", len(between), 7)
    pending = [value for value in sequences if value < first_dropped and answered[value][0] > first_flag]
    expect(f"records older than the first dropped one ({first_dropped}) unanswered when the first flagged record "
           f"({flagged[0]}) was issued at cycle {first_flag}, at most eight queued and eight in flight",
           pending if len(pending) > 16 else [], [])


def log_lines(outdir, keyword):
    path = os.path.join(outdir, "axi_log.txt")
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return [line.split()[1:] for line in handle if line.startswith(keyword + " ")]


def abort_stage_checks(spec, case_path, outdir):
    """The stage reached at the abort, and the second run of the cell with new rings against the model:
    its records continue the cell's sequence numbers, take the ring slots from RRING_WR on and name
    the descriptors by their ring index from DRING_CONS on, and every access of the cell after the
    re-enable lands in the second run's memory."""
    sys.path.insert(0, MODEL)
    import ykp_ul_check as check
    import ykp_ul_records as records

    failures = []
    checks = [0]

    def expect(what, observed, expected):
        checks[0] += 1
        if observed != expected:
            failures.append(f"{what}: expected {expected}, observed {observed}")

    starts = [line for line in log_lines(outdir, "ABORT_START") if int(line[0]) == spec["cell"]]
    expect("abort starts logged", len(starts), 1)
    if starts:
        busy = dict(zip(BUSY_NAMES, (int(value) for value in starts[0][2:8])))
        reads, writes = int(starts[0][8]), int(starts[0][9])
        print(f"abort at cycle {starts[0][1]}: busy {' '.join(name for name in BUSY_NAMES if busy[name])}, "
              f"{reads} reads and {writes} writes of the cell outstanding")
        for name in STAGE_BUSY[spec["stage"]]:
            expect(f"{name} busy at the abort", busy[name], 1)
        if spec["stage"] == "output":
            expect("writes of the cell outstanding at the abort", writes > 0, True)
        else:
            expect("reads of the cell outstanding at the abort", reads > 0, True)
    expect("abort done logged", len(log_lines(outdir, "ABORT_DONE")), 1)
    enabled = log_lines(outdir, "REENABLE")
    expect("second run started", len(enabled), 1)
    if not enabled:
        return checks[0], failures
    cycle, consumed, written = int(enabled[0][1]), int(enabled[0][2]), int(enabled[0][3])
    if spec["stage"] == "fetch":
        expect("DRING_CONS after an abort during a descriptor's fetch", consumed, spec["item"][0])

    rerun_dir = os.path.join(outdir, "rerun")
    try:
        with open(os.path.join(rerun_dir, "layout.json")) as handle:
            layout = json.load(handle)
        dump = check.read_memory(os.path.join(rerun_dir, "dump.hex"))
        observed, failed = check.read_observed_records(os.path.join(rerun_dir, "records.txt"))
        wanted = records.parse_records(check.read_lines(os.path.join(rerun_dir, "expected_records.txt")))
        expected_memory = check.read_memory(os.path.join(rerun_dir, "expected_mem.hex"), with_mask=True)
    except (OSError, ValueError, KeyError) as error:
        failures.append(f"second run: {error}")
        return checks[0] + 1, failures

    # outputs
    matched, problems = check.check_memory(expected_memory, dump, layout)
    checks[0] += matched
    failures += [f"second run: {line}" for line in problems[:40]]

    # records, renumbered as the cell goes on from the first run
    ring = next(entry for entry in layout["rings"] if entry["cell"] == spec["cell"])
    size = 1 << ring["log2"]
    own = observed.get(spec["cell"], [])
    expect("second run record writes answered with an error", len(failed.get(spec["cell"], [])), 0)
    expected = wanted.get(spec["cell"], [])
    expect("second run record writes", len(own), len(expected))
    last = {record["address"]: record["words"] for record in own}
    for number, record in enumerate(expected):
        words = list(record["words"])
        words[0] = (words[0] & ~0xFFFF) | ((written + number) & 0xFFFF)
        if (words[0] >> 16) & 0xFF != records.REC_ITEM:
            index = ((words[0] >> 96) + consumed) & 0xFFFF
            words[0] = (words[0] & ~(0xFFFF << 96)) | (index << 96)
        address = ring["base"] + 64 * ((written + number) % size)
        got = last.get(address)
        checks[0] += 1
        if got is None:
            failures.append(f"second run record {number}: slot at 0x{address:010x} not written")
        elif any((value ^ word) & mask for value, word, mask in zip(got, words, record["mask"])):
            failures.append(f"second run record {number} at 0x{address:010x}:\n  expected {check.decode(words)}\n"
                            f"  observed {check.decode(got)}")
        elif [dump.get(address + 16 * offset) for offset in range(4)] != got:
            failures.append(f"second run record {number}: the ring at 0x{address:010x} does not hold it")

    # accesses of the cell after the re-enable
    common, case = placed_case(os.path.join(CASES, spec["rerun"] + ".json"))
    cell = next(entry for entry in case["cells"] if entry["cell"] == spec["cell"])
    spans = [(cell["dring_base"], 16 << cell["dring_log2"]), (ring["base"], 64 * size)]
    for desc in cell["descriptors"]:
        spans.append((desc["table_addr"], 64 * len(desc["allocations"])))
        spans.append((desc["grid_addr"], common.symbols_per_subframe(desc["cp"] == "extended") * desc["stride"]))
    spans += [(region["base"], region["bytes"]) for region in layout["outputs"] if region["cell"] == spec["cell"]]
    stray = []
    with open(os.path.join(outdir, "axi_log.txt")) as handle:
        for line in handle:
            words = line.split()
            if words[0] not in ("AR", "AW") or int(words[4]) < cycle:
                continue
            address, beats = int(words[2], 16), int(words[3])
            owner = int(words[1]) if words[0] == "AW" else (address >> 27) & 1
            if owner != spec["cell"]:
                continue
            checks[0] += 1
            if not any(low <= address and address + 16 * beats <= low + span for low, span in spans):
                stray.append(f"{words[0]} of {beats} beats at 0x{address:010x}, cycle {words[4]}")
    failures += [f"access of the cell after the re-enable outside the second run's memory: {line}"
                 for line in stray[:20]]
    return checks[0], failures


def read_checks(case_path, outdir):
    """Every word of the grid, descriptor ring and allocation tables is read as often as the
    interface specification says: each item's DMRS three times and its data once, each descriptor
    and each valid descriptor's table once, in grid bursts that stay within one chunk."""
    events = read_log(outdir)
    if events is None:
        return 0, ["no axi_log.txt from the testbench"]
    common, case = placed_case(case_path)
    import ykp_ul_records as records

    expected = {}
    chunks = {}

    # a word can belong to the bands of several items where allocations overlap
    def add(address, count, chunk=None):
        expected[address] = expected.get(address, 0) + count
        if chunk is not None:
            chunks.setdefault(address, set()).add(chunk)

    for cell in case["cells"]:
        if not cell["enable"]:
            continue
        size = 1 << cell["dring_log2"]
        for number, desc in enumerate(cell["descriptors"]):
            add(cell["dring_base"] + 16 * (number % size), 1)
            if not records.descriptor_valid(desc):
                continue
            for index in range(len(desc["allocations"])):
                for word in range(4):
                    add(desc["table_addr"] + 64 * index + 16 * word, 1)
            ext_cp = desc["cp"] == "extended"
            for index, alloc in enumerate(desc["allocations"]):
                if not records.allocation_valid(alloc):
                    continue
                m = common.RB_SUBCARRIERS * alloc["num_rb"]
                for slot in (0, 1):
                    first = common.RB_SUBCARRIERS * alloc["slots"][slot]["first_rb"]
                    symbols = [(common.dmrs_symbol(ext_cp, slot), 3)]
                    symbols += [(common.data_symbol(ext_cp, slot, row), 1)
                                for row in range(common.data_symbol_count(ext_cp, alloc["shortened"], slot))]
                    for symbol, count in symbols:
                        base = desc["grid_addr"] + symbol * desc["stride"] + 16 * first
                        for k in range(m):
                            add(base + 16 * k, count, (base, k // common.CHUNK_SUBCARRIERS))
    observed = {}
    failures = []
    checks = 0
    for event in events:
        if event[0] != "AR":
            continue
        _, ident, address, beats, _ = event
        checks += 1
        # ID 0 carries grid reads and ID 1 descriptor and table reads
        if (address in chunks) != (ident == 0) and address in expected:
            failures.append(f"read of {beats} beats at 0x{address:010x} with ID {ident}")
        if ident == 0 and address in chunks and address + 16 * (beats - 1) in chunks \
                and not chunks[address] & chunks[address + 16 * (beats - 1)]:
            failures.append(f"grid read of {beats} beats at 0x{address:010x} crosses a chunk boundary")
        for beat in range(beats):
            word = address + 16 * beat
            observed[word] = observed.get(word, 0) + 1
    wrong = sorted(word for word in set(expected) | set(observed) if expected.get(word, 0) != observed.get(word, 0))
    checks += len(expected)
    for word in wrong[:20]:
        failures.append(f"word 0x{word:010x} read {observed.get(word, 0)} times, expected {expected.get(word, 0)}")
    if len(wrong) > 20:
        failures.append(f"{len(wrong) - 20} more words read a wrong number of times")
    return checks, failures


def model_check(label, outdir, extra):
    """Outputs and records against the fixed-point model."""
    if not os.path.exists(CHECKER):
        print(f"{label}: no checker {os.path.relpath(CHECKER, ROOT)}, the outputs are not compared")
        return False
    if not os.path.exists(os.path.join(outdir, "dump.hex")):
        print(f"{label}: the testbench wrote no dump.hex")
        return False
    code, text = run([sys.executable, CHECKER, outdir] + extra, log=os.path.join(outdir, "check.log"))
    for line in text.splitlines()[-60:]:
        print(line)
    checked = closing_line(text)
    if code != 0 or checked is None or checked[1] != 0 or checked[0] == 0:
        print(f"{label}: checker reports a mismatch or did not finish (exit code {code})")
        return False
    return True


def held_checks(case_path, outdir):
    """A descriptor is held from the start of its fetch until every one of its items has been issued,
    and an item is issued before its first grid read: STATUS bits 5:4 sampled after a descriptor's
    fetch started and before its first grid read must count it."""
    events = read_log(outdir)
    if events is None:
        return 0, ["no axi_log.txt from the testbench"]
    common, case = placed_case(case_path)
    fetch = {}
    grids = []
    for cell in case["cells"]:
        size = 1 << cell["dring_log2"]
        for number, desc in enumerate(cell["descriptors"]):
            fetch[cell["dring_base"] + 16 * (number % size)] = (cell["cell"], number)
            symbols = common.symbols_per_subframe(desc["cp"] == "extended")
            grids.append((desc["grid_addr"], desc["grid_addr"] + symbols * desc["stride"], cell["cell"], number))
    fetched = {}
    first_read = {}
    for event in events:
        if event[0] != "AR":
            continue
        _, ident, address, _, cycle = event
        if ident == 1 and address in fetch:
            fetched.setdefault(fetch[address], cycle)
        if ident == 0:
            for low, high, cell, number in grids:
                if low <= address < high:
                    first_read.setdefault((cell, number), cycle)
    checks, failures = 0, []
    for event in events:
        if event[0] != "STATUS":
            continue
        _, cell, value, sampled = event
        owed = [number for (owner, number), start in fetched.items()
                if owner == cell and start < sampled and first_read.get((owner, number), 0) > sampled + 4]
        checks += 1
        if (value >> 4) & 3 < min(len(owed), 2):
            failures.append(f"cell {cell} STATUS 0x{value:02x} at cycle {sampled}: descriptors {owed} were fetched "
                            f"and none of their items had read the grid yet, so not every item was issued")
    return checks, failures


# throughput and isolation cases: a "perf" object in the case posts one descriptor per cell every
# period cycles and measures each subframe from its DRING_PROD write
APB_WRITE_CYCLES = 2
FNV_OFFSET = 0xCBF29CE484222325
FNV_PRIME = 0x100000001B3
MASK64 = (1 << 64) - 1
FULL_BAND_BUDGET = 600
SMALL_ITEM_BUDGET = 300


def perf_of(case_path):
    with open(case_path) as handle:
        return json.load(handle).get("perf")


def perf_setup(perf, case_path, outdir):
    """Post the descriptors one per period instead of all at once, and set the watchdog to the last
    posting plus three periods."""
    common, case = placed_case(case_path)
    period = int(perf["period"])
    counts = {cell["cell"]: len(cell["descriptors"]) for cell in case["cells"]}
    producers = {CELL_BASE[cell] + 0x1C: cell for cell in counts}
    apb_path = os.path.join(outdir, "apb.txt")
    with open(apb_path) as handle:
        lines = handle.read().splitlines()
    kept = [line for line in lines if not (line.startswith("W ") and int(line.split()[1], 16) in producers)]
    if len(kept) != len(lines) - len(counts):
        return False
    for index in range(1, max(counts.values()) + 1):
        posted = [cell for cell in sorted(counts) if index <= counts[cell]]
        kept += [f"W {CELL_BASE[cell] + 0x1C:03x} {index:08x}" for cell in posted]
        if index < max(counts.values()):
            kept.append(f"WAIT {period - APB_WRITE_CYCLES * len(posted)}")
    with open(apb_path, "w") as handle:
        handle.write("\n".join(kept) + "\n")
    run_path = os.path.join(outdir, "run.txt")
    with open(run_path) as handle:
        lines = [line for line in handle.read().splitlines() if not line.startswith("CYCLES")]
    with open(run_path, "w") as handle:
        handle.write("\n".join([f"CYCLES {(max(counts.values()) + 3) * period}"] + lines) + "\n")
    if perf.get("share_cell") is not None:
        # the overloaded cell's expiries depend on timing, so the checker recomputes the closing reads
        os.remove(os.path.join(outdir, "apb_end.txt"))
    return True


def read_perf_log(outdir):
    """AW, AR, B (with the digest of the burst's data), PROD and RECORD lines of the AXI log."""
    lines = {"AW": [], "AR": [], "B": [], "PROD": [], "RECORD": []}
    path = os.path.join(outdir, "axi_log.txt")
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words or words[0] not in lines:
                continue
            if words[0] in ("AW", "AR"):
                lines[words[0]].append((int(words[1]), int(words[2], 16), int(words[3]), int(words[4])))
            elif words[0] == "B":
                lines["B"].append((int(words[1]), int(words[2], 16), int(words[3]), int(words[4]), int(words[5]),
                                   int(words[6], 16) if len(words) > 6 else None))
            elif words[0] == "PROD":
                lines["PROD"].append(tuple(int(word) for word in words[1:4]))
            else:
                lines["RECORD"].append(tuple(int(word) for word in words[1:8]))
    return lines


def digest(words):
    value = FNV_OFFSET
    for word in words:
        for half in (word & MASK64, word >> 64):
            value = ((value ^ half) * FNV_PRIME) & MASK64
    return value


def perf_checks(perf, case_path, outdir):
    """Latency of every subframe from its posting, every output burst against the model, outputs and
    records complete and in order, per-item fixed cost and, for an overloaded cell, its share of the
    grants. Returns (checks, failures, report lines)."""
    log = read_perf_log(outdir)
    if log is None:
        return 0, ["no axi_log.txt from the testbench"], []
    common, case = placed_case(case_path)
    with open(os.path.join(outdir, "layout.json")) as handle:
        layout = json.load(handle)
    expected = {}
    with open(os.path.join(outdir, "expected_mem.hex")) as handle:
        for line in handle:
            words = line.split()
            if len(words) == 3:
                expected[int(words[0], 16)] = int(words[1], 16)
    written = read_records(outdir)
    regs = read_regs(outdir)
    period, bound = int(perf["period"]), int(perf["bound"])
    measured = perf.get("latency_cells", [cell["cell"] for cell in case["cells"]])
    share_cell = perf.get("share_cell")
    failures, report = [], []
    checks = 0

    # items of every descriptor, and the sequence number of each record
    cells = {cell["cell"]: cell for cell in case["cells"]}
    items, record_of = {}, {}
    for number, cell in cells.items():
        sequence = 0
        for index, desc in enumerate(cell["descriptors"]):
            ext_cp = desc["cp"] == "extended"
            for alloc_index, slot in common.items_of_desc(desc):
                alloc = desc["allocations"][alloc_index]
                m = common.RB_SUBCARRIERS * alloc["num_rb"]
                rows = common.data_symbol_count(ext_cp, alloc["shortened"], slot)
                items[(number, index, alloc_index, slot)] = {
                    "rb": alloc["num_rb"], "layers": alloc["layers"], "reads": 3 * m + rows * m,
                    "writes": alloc["layers"] * rows * m // 4, "source": desc.get("copy_of", index)}
                record_of[(number, sequence)] = (index, alloc_index, slot)
                sequence += 1
            record_of[(number, sequence)] = (index, None, None)
            sequence += 1
    sequence_of = {(cell,) + value: sequence for (cell, sequence), value in record_of.items()}

    # outcome and response cycle of every record
    status, done, summary = {}, {}, {}
    for record in written:
        key = record_of.get((record["cell"], record["seq"]))
        if record["error"] or key is None:
            failures.append(f"cell {record['cell']} record {record['seq']} not expected or answered with an error")
            continue
        index, alloc_index, slot = key
        if alloc_index is None:
            summary[(record["cell"], index)] = record["status"]
        else:
            status[(record["cell"], index, alloc_index, slot)] = record["status"]
    for cell, sequence, _, _, _, _, cycle in log["RECORD"]:
        key = record_of.get((cell, sequence))
        if key is not None:
            done.setdefault((cell,) + key, cycle)
    posted = {}
    for cell, index, cycle in log["PROD"]:
        posted.setdefault((cell, index - 1), cycle)

    # posting period
    for number, cell in cells.items():
        steps = [posted[(number, index)] - posted[(number, index - 1)] for index in range(1, len(cell["descriptors"]))
                 if (number, index) in posted and (number, index - 1) in posted]
        checks += 1
        if len(steps) != len(cell["descriptors"]) - 1 or max(steps) > period:
            failures.append(f"cell {number}: descriptors posted {len(steps) + 1} times, at most "
                            f"{max(steps, default=0)} cycles apart, period {period}")
        report.append(f"cell {number}: {len(steps) + 1} descriptors posted {min(steps, default=0)} to "
                      f"{max(steps, default=0)} cycles apart")

    # output bursts: each one against the model, and counted to its item in the cell's item order
    regions = layout["outputs"]
    issued = {}
    for ident, address, beats, cycle in log["AW"]:
        issued.setdefault(address, []).append(cycle)
    per_source = {}
    for key, item in items.items():
        if status.get(key) == 0:
            per_source.setdefault((key[0], item["source"], key[2], key[3]), []).append(key)
    filled, last_write = {}, {}
    for ident, address, beats, resp, cycle, value in log["B"]:
        region = next((entry for entry in regions if entry["base"] <= address < entry["base"] + entry["bytes"]), None)
        if region is None:
            continue
        checks += 1
        words = [expected.get(address + 16 * beat) for beat in range(beats)]
        if resp != 0 or value is None or None in words or digest(words) != value:
            failures.append(f"output burst of {beats} beats at 0x{address:010x} answered at cycle {cycle}: "
                            f"response {resp}, data {'not logged' if value is None else 'differs from the model'}")
        row = (address - region["base"]) // (4 * region["m"])
        slot = 1 if row >= common.output_symbol_base(region["ext_cp"], 1) else 0
        source = (region["cell"], region["desc"], region["alloc"], slot)
        owners = per_source.get(source, [])
        count = filled.get(source, 0)
        size = items[owners[0]]["writes"] if owners else 0
        if not owners or count >= size * len(owners):
            failures.append(f"output burst at 0x{address:010x} beyond the items of cell {source[0]} allocation "
                            f"{source[2]} slot {slot} that completed")
            continue
        owner = owners[count // size]
        filled[source] = count + beats
        last_write[owner] = max(last_write.get(owner, 0), cycle)
    for source, owners in per_source.items():
        checks += 1
        if filled.get(source, 0) != items[owners[0]]["writes"] * len(owners):
            failures.append(f"cell {source[0]} allocation {source[2]} slot {source[3]}: {filled.get(source, 0)} "
                            f"output beats written, expected {items[owners[0]]['writes'] * len(owners)}")

    # latency of every subframe, no expiry or drop in the measured cells
    for number, cell in cells.items():
        worst = (0, None)
        for index in range(len(cell["descriptors"])):
            keys = [key for key in items if key[:2] == (number, index)]
            finished = [done.get(key) for key in keys] + [done.get((number, index, None, None))]
            finished += [last_write[key] for key in keys if key in last_write]
            if None in finished or (number, index) not in posted:
                failures.append(f"cell {number} descriptor {index}: not posted or records missing")
                continue
            latency = max(finished) - posted[(number, index)]
            worst = max(worst, (latency, index))
            for key in keys:
                if key in last_write:
                    checks += 1
                    slot_address = cells[number]["rring_base"] + 64 * (sequence_of[key] % (1 << cells[number]["rring_log2"]))
                    if min(issued.get(slot_address, [0])) <= last_write[key]:
                        failures.append(f"cell {number} descriptor {index} allocation {key[2]} slot {key[3]}: record "
                                        f"issued before the response of its last output write")
            if number not in measured:
                continue
            checks += 1
            if latency > bound:
                failures.append(f"cell {number} descriptor {index}: written {latency} cycles after its posting, "
                                f"bound {bound}")
            if summary.get((number, index)) != 0 or any(status.get(key) != 0 for key in keys):
                failures.append(f"cell {number} descriptor {index}: an item or the summary has a non-zero status")
        report.append(f"cell {number}: worst subframe latency {worst[0]} cycles (descriptor {worst[1]}), "
                      f"bound {bound}" + ("" if number in measured else ", not checked"))
        if number in measured:
            checks += 1
            dropped = regs.get(CELL_BASE[number] + REG_OFFSET["CNT_DROPPED"], -1)
            expired = regs.get(CELL_BASE[number] + REG_OFFSET["CNT_EXPIRED"], -1)
            if dropped != 0 or expired != 0:
                failures.append(f"cell {number}: CNT_DROPPED {dropped}, CNT_EXPIRED {expired}")

    # grid reads counted to the items in each cell's order; the reader takes one item at a time, so
    # the order of the items' first reads is the order of the grants
    grids = []
    for number, cell in cells.items():
        for index, desc in enumerate(cell["descriptors"]):
            if "copy_of" not in desc:
                size = common.symbols_per_subframe(desc["cp"] == "extended") * desc["stride"]
                grids.append((desc["grid_addr"], desc["grid_addr"] + size, number, index))
    queues = {number: [key for key in sorted(items) if key[0] == number and status.get(key, 0) & 0x08 == 0]
              for number in cells}
    position = {number: 0 for number in cells}
    left = {number: 0 for number in cells}
    first_read, last_read = {}, {}
    for ident, address, beats, cycle in log["AR"]:
        if ident != 0:
            continue
        owner = next((grid for grid in grids if grid[0] <= address < grid[1]), None)
        if owner is None:
            failures.append(f"grid read at 0x{address:010x} outside every grid")
            continue
        number = owner[2]
        if left[number] == 0:
            if position[number] >= len(queues[number]):
                failures.append(f"cell {number}: grid read at 0x{address:010x} after its last item")
                continue
            key = queues[number][position[number]]
            position[number] += 1
            left[number] = items[key]["reads"]
            first_read[key] = cycle
        key = queues[number][position[number] - 1]
        if items[key]["source"] != owner[3]:
            failures.append(f"cell {number} descriptor {key[1]}: read at 0x{address:010x} in another grid")
        left[number] -= beats
        last_read[key] = cycle
        if left[number] < 0:
            failures.append(f"cell {number} descriptor {key[1]} allocation {key[2]} slot {key[3]}: more grid beats "
                            f"read than the item has")
            left[number] = 0
    for number in cells:
        checks += 1
        if position[number] != len(queues[number]) or left[number] != 0:
            failures.append(f"cell {number}: grid reads of {position[number]} of {len(queues[number])} items, "
                            f"{left[number]} beats missing")

    # fixed cost over the read beats of items that followed a busy pipeline
    order = sorted(first_read, key=lambda key: first_read[key])
    costs = {"full band": [], "small": []}
    for before, key in zip(order, order[1:]):
        ready = posted.get(key[:2], 0) + 2000 <= last_read.get(before, 0) or key[2:] != (0, 0)
        if not ready or before not in done or key not in done or not status.get(key, 1) == 0:
            continue
        cost = done[key] - done[before] - items[key]["reads"]
        kind = "full band" if items[key]["rb"] == 100 and items[key]["layers"] == 4 else \
            "small" if items[key]["rb"] <= 24 else None
        if kind:
            costs[kind].append(cost)
    for kind, budget in (("full band", FULL_BAND_BUDGET), ("small", SMALL_ITEM_BUDGET)):
        values = costs[kind]
        if values:
            report.append(f"fixed cost of {len(values)} {kind} items over their read beats: mean "
                          f"{sum(values) / len(values):.0f}, worst {max(values)}, best {min(values)} cycles, "
                          f"{sum(1 for value in values if value > budget)} over {budget} (not checked)")

    if share_cell is not None and perf.get("share_replay"):
        checks_rule, rule_failures, rule_report = share_rule_check(share_cell, cells, items, order, first_read, posted)
        checks += checks_rule
        failures += rule_failures
        report += rule_report
    elif share_cell is not None:
        checks_share, share_failures, share_report = share_check(share_cell, cells, items, order, first_read,
                                                                 posted, done, regs)
        checks += checks_share
        failures += share_failures
        report += share_report
    return checks, failures, report


def share_check(share_cell, cells, items, order, first_read, posted, done, regs):
    """Grants of the overloaded cell B against its share. The other cell A has work from the grant of a
    descriptor's first item to the grant of its last, and B is backlogged there when its next item was
    posted before A's first one was read. Over every window of consecutive grants inside such a span,
    B's grants must reach WEIGHT_B / (WEIGHT_A + WEIGHT_B) of the window's cost less one item of the
    largest cost."""
    other = next(number for number in cells if number != share_cell)
    weights = {number: max(1, int(cells[number]["regs"].get("WEIGHT", 1)) & 0xF) for number in cells}
    fraction = weights[share_cell] / (weights[share_cell] + weights[other])
    largest = max((items[key]["rb"] for key in order), default=0)
    failures, spans, back_to_back = [], 0, 0
    worst, worst_at = 0.0, None
    for index in range(len(cells[other]["descriptors"])):
        places = [place for place, key in enumerate(order) if key[:2] == (other, index)]
        if not places:
            continue
        first, last = min(places), max(places)
        following = next((key for key in order[first + 1:] if key[0] == share_cell), None)
        if following is None or posted.get(following[:2], 1 << 62) > first_read[order[first]]:
            continue
        spans += 1
        window = order[first:last + 1]
        if last - first + 1 >= 2 and all(key[0] == other for key in window):
            back_to_back += 1
        for begin in range(len(window)):
            total, granted = 0, 0
            for key in window[begin:]:
                total += items[key]["rb"]
                granted += items[key]["rb"] if key[0] == share_cell else 0
                if fraction * total - granted > worst:
                    worst, worst_at = fraction * total - granted, (first_read[window[begin]], first_read[key])
    granted_total = sum(items[key]["rb"] for key in order if key[0] == share_cell)
    expired = regs.get(CELL_BASE[share_cell] + REG_OFFSET["CNT_EXPIRED"], -1)
    where = f" (items first read at cycles {worst_at[0]} to {worst_at[1]})" if worst_at else ""
    report = [f"cell {share_cell}: {granted_total} resource blocks granted, {expired} items expired; over {spans} spans "
              f"in which both cells had work, worst shortfall below its share {worst:.0f} resource blocks{where}, "
              f"allowed {largest}; cell {other} took every grant of {back_to_back} spans"]
    if worst > largest + 1e-9 or spans == 0 or granted_total == 0:
        failures.append(f"cell {share_cell}: shortfall of {worst:.0f} resource blocks below its share over "
                        f"{spans} spans, more than one item ({largest})")
    return 2, failures, report


def rule_grants(quantum, first_cell, costs, starts):
    """Grants of the scheduler's arbitration rule from a join, both cells eligible: every credit is set
    to its quantum, a cell that can pay is granted, the cell not granted last wins when both can, and
    both add their quantum when neither can. costs maps each cell to the costs of its candidates in
    order, and starts to the candidates that open a new descriptor. Before such a candidate the cell
    is not eligible for one decision, which sets its credit to zero, and then joins again. Returns
    the cells granted, until the first cell has no candidate left."""
    credit = dict(quantum)
    other = next(cell for cell in quantum if cell != first_cell)
    last, taken, granted = other, {cell: 0 for cell in quantum}, []
    waiting, joining = set(), False
    while taken[first_cell] < len(costs[first_cell]):
        if joining:
            credit, joining = dict(quantum), False
        eligible = [cell for cell in (first_cell, other)
                    if taken[cell] < len(costs[cell]) and not (taken[cell] in starts[cell] and cell not in waiting)]
        for cell in quantum:
            if cell not in eligible:
                credit[cell] = 0
        payers = [cell for cell in eligible if credit[cell] >= costs[cell][taken[cell]]]
        if not payers:
            for cell in eligible:
                credit[cell] += quantum[cell]
        else:
            pick = payers[0] if len(payers) == 1 else next(cell for cell in payers if cell != last)
            credit[pick] -= costs[pick][taken[pick]]
            taken[pick] += 1
            granted.append(pick)
            last = pick
        for cell in quantum:
            if cell not in eligible and taken[cell] < len(costs[cell]):
                waiting.add(cell)
                joining = True
            elif cell in eligible:
                waiting.discard(cell)
    return granted


def share_rule_check(share_cell, cells, items, order, first_read, posted):
    """Grants of the overloaded cell B in each span of the other cell A against the arbitration rule
    replayed from A's join with the same candidates. The span runs from A's first grant of a
    descriptor to its last, and counts when B was granted just before it and B had a candidate when
    A joined: B's next item belongs to the same descriptor as the one before the span, or was posted
    2,000 cycles before A's descriptor. A grant can precede the item's first read by several items,
    so the first read does not bound the join. B's resource blocks in the span must reach the rule's
    less one item of B, and at unequal weights less one quantum of A for each descriptor boundary of
    B in the span, which the rule costs the heavier cell."""
    other = next(number for number in cells if number != share_cell)
    weights = {number: max(1, int(cells[number]["regs"].get("WEIGHT", 1)) & 0xF) for number in cells}
    quantum = {number: 100 * weights[number] for number in cells}
    largest = max((items[key]["rb"] for key in order if key[0] == share_cell), default=0)
    failures, spans, skipped, exact = [], 0, 0, 0
    worst, worst_span, rule_total, measured_total, shortest = None, None, 0, 0, None
    for index in range(len(cells[other]["descriptors"])):
        places = [place for place, key in enumerate(order) if key[:2] == (other, index)]
        if not places:
            continue
        first, last = min(places), max(places)
        following = [key for key in order[first + 1:] if key[0] == share_cell]
        if first == 0 or order[first - 1][0] != share_cell or not following or \
                (following[0][1] != order[first - 1][1] and
                 posted.get(following[0][:2], 1 << 62) + 2000 > posted.get((other, index), 0)):
            skipped += 1
            continue
        spans += 1
        window = order[first:last + 1]
        costs = {other: [items[key]["rb"] for key in window if key[0] == other],
                 share_cell: [items[key]["rb"] for key in following]}
        # at equal weights a descriptor boundary leaves the order as it was
        starts = {other: set(), share_cell: set()}
        if weights[other] != weights[share_cell]:
            starts[share_cell] = {place for place, (before, key) in
                                  enumerate(zip([order[first - 1]] + following, following)) if key[1] != before[1]}
        granted = rule_grants(quantum, other, costs, starts)
        rule_share = sum(costs[share_cell][:granted.count(share_cell)])
        measured = sum(items[key]["rb"] for key in window if key[0] == share_cell)
        exact += granted == [key[0] for key in window]
        boundaries = sum(1 for before, key in zip([order[first - 1]] + following, following)
                         if key in window and key[1] != before[1])
        allowed = largest + (quantum[other] * boundaries if weights[other] != weights[share_cell] else 0)
        rule_total += rule_share
        measured_total += measured
        if worst is None or rule_share - measured > worst:
            worst, worst_span = rule_share - measured, (first_read[order[first]], rule_share, measured, allowed)
        if shortest is None or measured < shortest:
            shortest = measured
        if rule_share - measured > allowed:
            failures.append(f"cell {share_cell}: {measured} resource blocks granted in the span of cell {other} from "
                            f"cycle {first_read[order[first]]}, the rule gives {rule_share}, allowed shortfall {allowed}")
    if spans == 0:
        failures.append(f"cell {share_cell}: no span of cell {other} with both cells at work to compare with the rule")
        return 1, failures, []
    report = [f"cell {share_cell} against the arbitration rule at weights {weights[other]} and {weights[share_cell]}: "
              f"{measured_total} resource blocks granted in {spans} spans of cell {other}, the rule gives "
              f"{rule_total}; worst shortfall {worst} (span from cycle {worst_span[0]}: rule {worst_span[1]}, "
              f"granted {worst_span[2]}, allowed {worst_span[3]}), fewest in one span {shortest}; "
              f"{exact} spans in the rule's exact order, {skipped} spans not counted"]
    return 1, failures, report


def simulate(args, label, outdir, plusargs):
    if args.sim_cmd:
        command = args.sim_cmd + " " + " ".join(shlex.quote(word) for word in plusargs)
    else:
        builddir = os.path.join(ROOT, args.build, "verilator")
        os.makedirs(builddir, exist_ok=True)
        binary = run_case.verilator_build(builddir, args.filelist, top="ykp_ul_tb", folders=BENCH_FOLDERS)
        if binary is None:
            return None
        command = [binary] + plusargs + ["+verilator+error+limit+1000000", f"+verilator+seed+{args.seed}",
                                         "+verilator+rand+reset+2"]
    return run(command, log=os.path.join(outdir, "sim.log"))


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("test")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sim-cmd", default="", help="simulator command; Verilator when empty")
    parser.add_argument("--plusarg", action="append", default=[], help="extra plusarg, such as +axi_latency=1000")
    parser.add_argument("--tag", default="", help="suffix of the run folder")
    parser.add_argument("--fixed-cost", action="store_true", help="check the per-item cost over the read beats")
    parser.add_argument("--filelist", default=os.path.join("dv", "ul", "tb", "tb.f"), help="file list for Verilator")
    parser.add_argument("--build", default=os.path.join("build", "ul"), help="folder for the runs and the Verilator build")
    args = parser.parse_args(argv)

    label = f"{args.test}_s{args.seed}{args.tag}" + ("" if args.sim_cmd else "_verilator")
    outdir = os.path.join(ROOT, args.build, label)
    os.makedirs(outdir, exist_ok=True)
    for stale in ("dump.hex", "regs.txt", "axi_log.txt", "sim.log", "check.log"):
        if os.path.exists(os.path.join(outdir, stale)):
            os.remove(os.path.join(outdir, stale))

    plusargs = [f"+seed={args.seed}"]
    is_case = args.test not in DIRECTED
    spec = SPEC_TESTS.get(args.test)
    if spec is not None:
        case_path = os.path.join(CASES, spec["case"] + ".json")
        if not generate(case_path, outdir):
            print(f"{label}: FAIL (generation)")
            print("0 passed, 1 failed")
            return 1
        # the closing register values of a fault run follow from its outcome, which the checker
        # recomputes
        os.remove(os.path.join(outdir, "apb_end.txt"))
        try:
            case, extra = fault_setup(spec, case_path, outdir)
        except RuntimeError as error:
            print(f"{label}: FAIL ({error})")
            print("0 passed, 1 failed")
            return 1
        plusargs += ["+test=case", f"+case_dir={os.path.relpath(outdir, ROOT)}"] + extra
    elif is_case:
        case_name, own_plusargs = PLUSARG_TESTS.get(args.test, (HELD_TESTS.get(args.test, args.test), []))
        case_path = os.path.join(CASES, case_name + ".json")
        if not os.path.exists(case_path):
            print(f"no case {os.path.relpath(case_path, ROOT)}")
            print(f"{label}: FAIL")
            print("0 passed, 1 failed")
            return 1
        if not generate(case_path, outdir):
            print(f"{label}: FAIL (generation)")
            print("0 passed, 1 failed")
            return 1
        with open(case_path) as handle:
            bench = json.load(handle).get("testbench", {})
        plusargs += ["+test=case", f"+case_dir={os.path.relpath(outdir, ROOT)}"] + list(bench.get("plusargs", []))
        perf = perf_of(case_path)
        if perf is not None and not perf_setup(perf, case_path, outdir):
            print(f"{label}: FAIL (apb.txt of the generator has no DRING_PROD write per cell)")
            print("0 passed, 1 failed")
            return 1
        plusargs += own_plusargs
    else:
        plusargs.append(f"+test={DIRECTED[args.test]}")
    plusargs += args.plusarg

    result = simulate(args, label, outdir, plusargs)
    if result is None:
        print(f"{label}: FAIL (build)")
        print("0 passed, 1 failed")
        return 1
    code, text = result
    closing = closing_line(text)
    reported = sum(1 for line in text.splitlines() if line.startswith(("%Error", "ERROR")))
    shown = 0
    for line in text.splitlines():
        if line.startswith(("%Error", "ERROR", "cell ", "case ", "test ", "item ")) and shown < 200:
            print(line)
            shown += 1
    ok = code == 0 and closing is not None and closing[1] == 0 and closing[0] > 0 and reported == 0
    if closing is None:
        print(f"{label}: the simulation printed no closing line (exit code {code})")
    else:
        print(f"{label}: testbench {closing[0]} checks passed, {closing[1]} failed, {reported} errors reported, "
              f"exit code {code}")

    if spec is not None:
        checks, failures = spec_checks(spec, case, outdir)
        for line in failures[:80]:
            print(f"spec: {line}")
        if "stage" in spec:
            stage_count, stage_failures = abort_stage_checks(spec, case_path, outdir)
            checks += stage_count
            failures += stage_failures
            for line in stage_failures[:80]:
                print(f"spec: {line}")
        print(f"{label}: {checks} checks from the interface specification, {len(failures)} failed")
        if failures or checks == 0:
            ok = False
        ok = model_check(label, outdir, ["--case", case_path]) and ok
    elif is_case:
        timing = perf is not None and perf.get("share_cell") is not None
        ok = model_check(label, outdir, ["--case", case_path] if timing else []) and ok

        # ordering of records after their outputs, and stray writes
        checks, failures, cycles = order_checks(outdir)
        # a reset repeats reads and an error response cuts a cell's fetches short
        with open(case_path) as handle:
            faulted = "axi_errors" in json.load(handle)
        if faulted or any(word.startswith("+reset_after") for word in plusargs):
            print(f"{label}: read counts not checked in a run with a reset or error responses")
        elif timing:
            print(f"{label}: read counts checked per item that was not expired, below")
        else:
            read_count, read_failures = read_checks(case_path, outdir)
            checks += read_count
            failures += read_failures
        if args.test in HELD_TESTS:
            held_count, held_failures = held_checks(case_path, outdir)
            checks += held_count
            failures += held_failures
        for line in failures[:50]:
            print(f"order: {line}")
        if perf is not None:
            perf_count, perf_failures, perf_report = perf_checks(perf, case_path, outdir)
            checks += perf_count
            failures += perf_failures
            for line in perf_failures[:50]:
                print(f"perf: {line}")
            for line in perf_report:
                print(f"perf: {line}")
        for line, _, _, _ in ([] if perf is not None else cycles):
            print(f"item {line}")
        if args.fixed_cost:
            # the per-item budget over the reads: 600 cycles for a full-band item and 300 for a small
            # one; items of other sizes and the first of a cell are only reported
            for line, num_rb, step, beats in cycles:
                limit = 600 if num_rb == 100 else 300 if 0 < num_rb <= 24 else None
                if limit is None or step is None:
                    continue
                checks += 1
                if step - beats > limit:
                    failures.append(f"fixed cost over {limit} cycles: {line}")
                    print(f"order: fixed cost over {limit} cycles: {line}")
        print(f"{label}: {checks} write and record ordering checks, {len(failures)} failed")
        if failures or checks == 0:
            ok = False

    print(f"{label}: {'PASS' if ok else 'FAIL'} (log {os.path.relpath(os.path.join(outdir, 'sim.log'), ROOT)})")
    print("1 passed, 0 failed" if ok else "0 passed, 1 failed")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())

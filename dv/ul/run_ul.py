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

DIRECTED = {"ul_regs": "regs"}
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
            elif words[0] == "B":
                events.append(("B", int(words[1]), int(words[2], 16), int(words[3]), int(words[4]), int(words[5])))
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

    # last output response per (cell, descriptor, allocation, slot)
    last_response = {}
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
                cycles.append(f"cell {cell} descriptor {descriptor[cell]} allocation {alloc} slot {slot}: "
                              f"{since} cycles from DRING_PROD")
            else:
                descriptor[cell] += 1
    return checks, failures, cycles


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
    if is_case:
        case_path = os.path.join(CASES, args.test + ".json")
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

    if is_case:
        # model comparison
        if not os.path.exists(CHECKER):
            print(f"{label}: no checker {os.path.relpath(CHECKER, ROOT)}, the outputs are not compared")
            ok = False
        elif not os.path.exists(os.path.join(outdir, "dump.hex")):
            print(f"{label}: the testbench wrote no dump.hex")
            ok = False
        else:
            code, text = run([sys.executable, CHECKER, outdir], log=os.path.join(outdir, "check.log"))
            for line in text.splitlines()[-60:]:
                print(line)
            checked = closing_line(text)
            if code != 0 or checked is None or checked[1] != 0 or checked[0] == 0:
                print(f"{label}: checker reports a mismatch or did not finish (exit code {code})")
                ok = False

        # ordering of records after their outputs, and stray writes
        checks, failures, cycles = order_checks(outdir)
        for line in failures[:50]:
            print(f"order: {line}")
        for line in cycles:
            print(f"item {line}")
        print(f"{label}: {checks} write and record ordering checks, {len(failures)} failed")
        if failures or checks == 0:
            ok = False

    print(f"{label}: {'PASS' if ok else 'FAIL'} (log {os.path.relpath(os.path.join(outdir, 'sim.log'), ROOT)})")
    print("1 passed, 0 failed" if ok else "0 passed, 1 failed")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())

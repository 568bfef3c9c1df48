#!/usr/bin/env python3
"""Detector corner case at the top level: python3 dv/det_check.py CASE [--seed N] [--sim-cmd CMD].

The case in dv/tests/cases is run by dv/run_case.py, which compares every record with the fixed-point
model. The records that the block wrote are then read back from the simulation log and held against the
case's detect section: the preambles each occasion must (or must not) report and, where float_check is
set, the floating-point model's detected set, peak power (0.2 dB) and timing advance (one point).
"""

import argparse
import json
import os
import re
import shlex
import subprocess
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import ykp_common as common  # noqa: E402
import ykp_float as floating  # noqa: E402

POWER_TARGET_DB = 0.2
TA_TARGET = 1.0
WRITTEN = re.compile(r"\] cell (\d) wrote record ([0-9a-fA-F]{16}) ([0-9a-fA-F]{16}) ([0-9a-fA-F]{16}) "
                     r"([0-9a-fA-F]{16})\s*$")
CLOSING = re.compile(r"^\s*\w*:?\s*\d+ passed, \d+ failed")


def signed6(value):
    return value - 64 if value & 0x20 else value


def power_scale_log2(fft_log2):
    """E of the interface specification: the IFFT scaling twice over."""
    return 14 if fft_log2 == 10 else 10


def written_records(log_path):
    """Records the block wrote, per cell in write order, from the bench's verbose lines."""
    found = []
    with open(log_path, errors="replace") as handle:
        for line in handle:
            match = WRITTEN.search(line)
            if match:
                words = [int(match.group(k), 16) for k in range(2, 6)]
                found.append((int(match.group(1)), words))
    return found


def decode(cell, words):
    word0, word1, word2, word3 = words
    record = {"cell": cell, "type": word0 & 0xFF, "subframe": (word0 >> 32) & 0xFFFF, "tag": (word0 >> 48) & 0xFF}
    if record["type"] == common.REC_DETECTION:
        record.update(preamble=word1 & 0x3F, root_pos=(word1 >> 8) & 0x3F, root=(word1 >> 16) & 0x3FF,
                      ta=((word1 >> 32) & 0xFFFF) / 16.0, peak=word2 & 0xFFFFFFFF,
                      exponent=signed6((word2 >> 32) & 0x3F), noise=word3 & 0xFFFFFFFF)
    elif record["type"] == common.REC_SUMMARY:
        record.update(status=word1 & 0x7, roots=(word1 >> 8) & 0x7F, detections=(word1 >> 16) & 0x7F)
    return record


def occasion_records(records, cell, desc):
    subframe = desc["start_subframe"] & 0xFFFF
    chosen = [entry for entry in records if entry["cell"] == cell and entry["subframe"] == subframe
              and entry["tag"] == desc["tag"]]
    detections = {entry["preamble"]: entry for entry in chosen if entry["type"] == common.REC_DETECTION}
    summaries = [entry for entry in chosen if entry["type"] == common.REC_SUMMARY]
    return detections, summaries


def block_power_db(detection, fft_log2):
    if detection["peak"] == 0:
        return float("-inf")
    return 10.0 * np.log10(detection["peak"]) + 10.0 * np.log10(2.0) * (
        2 * detection["exponent"] + power_scale_log2(fft_log2))


class Checks:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, condition, text):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            print(f"FAIL {text}")
        return condition


def run_bench(args, outdir_label):
    command = [sys.executable, os.path.join("dv", "run_case.py"), args.case, "--seed", str(args.seed),
               "--build", args.build, "--plusarg", "+verbose=1"]
    if args.sim_cmd:
        command += ["--sim-cmd", args.sim_cmd]
    print("+ " + " ".join(shlex.quote(word) for word in command), flush=True)
    result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            errors="replace")
    for line in result.stdout.splitlines():
        # the inner closing line would be taken for this script's own
        if not CLOSING.match(line):
            print("  " + line)
    return result.returncode


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("case", help="case name in dv/tests/cases, without .json")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sim-cmd", default="", help="simulator command as dv/run_case.py takes it")
    parser.add_argument("--build", default=os.path.join("build", "tb"))
    args = parser.parse_args(argv)

    checks = Checks()
    case_path = os.path.join(ROOT, "dv", "tests", "cases", args.case + ".json")
    with open(case_path) as handle:
        detect = json.load(handle).get("detect")
    if not checks.check(detect is not None and detect.get("occasions"), f"{args.case}: no detect section"):
        print(f"{checks.passed} passed, {checks.failed} failed")
        return 1
    case = common.load_case(case_path)
    cells = {cell["cell"]: cell for cell in case["cells"]}

    label = f"{args.case}_s{args.seed}" + ("" if args.sim_cmd else "_verilator")
    outdir = os.path.join(ROOT, args.build, label)
    code = run_bench(args, label)
    checks.check(code == 0, f"{args.case}: records of the block against the fixed-point model (exit code {code})")

    log_path = os.path.join(outdir, "sim.log")
    if not checks.check(os.path.exists(log_path), f"{args.case}: no simulation log {log_path}"):
        print(f"{checks.passed} passed, {checks.failed} failed")
        return 1
    records = [decode(cell, words) for cell, words in written_records(log_path)]
    print(f"{len(records)} records written by the block")
    streams = common.read_lanes(outdir)

    for entry in detect["occasions"]:
        cell = cells[entry["cell"]]
        indices = entry["desc"] if isinstance(entry["desc"], list) else [entry["desc"]]
        for index in indices:
            desc = cell["descriptors"][index]
            roots = desc.get("root_count", len(desc["roots"]))
            name = f"cell {cell['cell']} descriptor {index} (subframe {desc['start_subframe']})"
            found, summaries = occasion_records(records, cell["cell"], desc)
            observed = sorted(found)
            text = ", ".join(f"{p} (ta {found[p]['ta']:.4f})" for p in observed) or "none"
            print(f"{name}: block reports {text}")

            complete = len(summaries) == 1 and summaries[0]["status"] == common.STATUS_OK and \
                summaries[0]["roots"] == roots and summaries[0]["detections"] == len(found)
            checks.check(complete, f"{name}: one complete summary with {roots} roots and {len(found)} detections, "
                                   f"got {summaries}")
            if "preambles" in entry:
                checks.check(observed == sorted(entry["preambles"]),
                             f"{name}: preambles {observed}, expected exactly {sorted(entry['preambles'])}")
            if "present" in entry:
                missing = sorted(set(entry["present"]) - set(observed))
                checks.check(not missing, f"{name}: preambles {missing} missing from {observed}")
            if "count" in entry:
                checks.check(len(observed) == entry["count"],
                             f"{name}: {len(observed)} preambles {observed}, expected {entry['count']}")
            if "absent" in entry:
                extra = sorted(set(entry["absent"]) & set(observed))
                checks.check(not extra, f"{name}: preambles {extra} reported, expected absent")

            if not detect.get("float_check", False):
                continue
            reference = floating.run_occasion(streams, cell["cell"], dict(desc, regs=cell["regs"]))
            if not checks.check(reference is not None, f"{name}: the floating-point model found no capture"):
                continue
            expected = {hit["preamble"]: hit for hit in reference}
            checks.check(sorted(expected) == observed,
                         f"{name}: preambles {observed}, floating-point model {sorted(expected)}")
            for preamble in sorted(set(expected) & set(found)):
                power = block_power_db(found[preamble], desc["fft_log2"]) - 10.0 * np.log10(expected[preamble]["power"])
                ta = found[preamble]["ta"] - expected[preamble]["ta"]
                print(f"  preamble {preamble}: timing advance {found[preamble]['ta']:.4f} against "
                      f"{expected[preamble]['ta']:.4f}, power {power:+.3f} dB against the floating-point model")
                checks.check(abs(power) <= POWER_TARGET_DB,
                             f"{name} preamble {preamble}: power {power:+.3f} dB from the floating-point model "
                             f"(limit {POWER_TARGET_DB} dB)")
                checks.check(abs(ta) <= TA_TARGET,
                             f"{name} preamble {preamble}: timing advance {ta:+.4f} points from the floating-point "
                             f"model (limit {TA_TARGET})")

    print(f"{args.case}: {'PASS' if checks.failed == 0 else 'FAIL'}")
    print(f"{checks.passed} passed, {checks.failed} failed")
    return 0 if checks.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

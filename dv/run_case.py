#!/usr/bin/env python3
"""Run one top-level test: generate the case, run the model and the simulator, report.

python3 dv/run_case.py TEST [--seed N] [--sim-cmd CMD] [--plusarg +WORD ...]

TEST is a case name in dv/tests/cases (without .json) or one of the directed
tests regs, desc_err, axi_err and abort. Without --sim-cmd the testbench is built and run with
Verilator; with it, CMD is the simulator command line (file list, top and seed
included) to which the test's plusargs are appended.
"""

import argparse
import fcntl
import os
import re
import shlex
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
DIRECTED = ("regs", "desc_err", "axi_err", "abort")
SUBFRAME_SAMPLES = 30720
CLOSING = re.compile(r"^(\d+) passed, (\d+) failed\s*$")


def run(command, log=None, cwd=ROOT):
    print("+ " + (command if isinstance(command, str) else " ".join(shlex.quote(word) for word in command)), flush=True)
    result = subprocess.run(command, cwd=cwd, shell=isinstance(command, str), stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, errors="replace")
    if log:
        with open(log, "w") as handle:
            handle.write(result.stdout)
    return result.returncode, result.stdout


def last_beats(case_path):
    """LASTBEAT lines: the lane beat index that carries the last sample of each occasion."""
    sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
    import ykp_common

    case = ykp_common.load_case(case_path)
    skews = {cell["cell"]: [int(value) for value in cell["skew"]] for cell in case["cells"]}
    for index, values in enumerate(case.get("skew", [])):
        skews[index] = [int(value) for value in values]
    lines = []
    for cell in case["cells"]:
        for desc in cell["descriptors"]:
            seq = ykp_common.SEQ.get(desc["ratio"])
            if seq is None:
                continue
            last = (desc["start_subframe"] * SUBFRAME_SAMPLES + desc["sample_offset"] + desc["cp_length"]
                    + desc["repetitions"] * seq["n"] - 1)
            beat = max(2 * (last + skews[cell["cell"]][antenna]) + antenna % 2 for antenna in range(4))
            lines.append(f"LASTBEAT {cell['cell']} {desc['start_subframe'] & 0xFFFF} {beat}")
    return lines


def generate(name, outdir):
    case_path = os.path.join(ROOT, "dv", "tests", "cases", name + ".json")
    if not os.path.exists(case_path):
        print(f"no case {case_path}")
        return False
    code, text = run([sys.executable, os.path.join("dv", "model", "ykp_gen.py"), case_path, outdir],
                     log=os.path.join(outdir, "gen.log"))
    if code != 0:
        print(text)
        print(f"generator failed with exit code {code}")
        return False
    for needed in ("lane0.hex", "lane1.hex", "lane2.hex", "lane3.hex", "mem.hex", "apb.txt",
                   "expected.txt", "run.txt"):
        if not os.path.exists(os.path.join(outdir, needed)):
            print(f"generator wrote no {needed}")
            return False
    run_path = os.path.join(outdir, "run.txt")
    with open(run_path) as handle:
        run_text = handle.read()
    if "LASTBEAT" not in run_text:
        with open(run_path, "a") as handle:
            handle.write("# last beats derived from the case by the test script\n")
            handle.write("\n".join(last_beats(case_path)) + "\n")
    return True


def newest_source(filelist):
    newest = os.path.getmtime(os.path.join(ROOT, filelist))
    for folder in ("rtl", os.path.join("rtl", "chk"), os.path.join("dv", "tb")):
        path = os.path.join(ROOT, folder)
        for name in os.listdir(path):
            if name.endswith((".sv", ".svh", ".f")):
                newest = max(newest, os.path.getmtime(os.path.join(path, name)))
    return newest


def verilator_build(builddir, filelist):
    """Build the bench once per change of its sources; parallel callers wait on one lock."""
    binary = os.path.join(builddir, "tb_sim")
    with open(os.path.join(builddir, "build.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp = os.path.join(builddir, "filelist.txt")
        same_list = os.path.exists(stamp) and open(stamp).read() == filelist
        if same_list and os.path.exists(binary) and os.path.getmtime(binary) > newest_source(filelist):
            return binary
        if os.path.exists(binary):
            os.remove(binary)
        command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                   "--x-initial", "unique", "--x-assign", "unique", "-j", str(os.cpu_count() or 2),
                   "--top-module", "tb", "-f", filelist, "-Mdir", builddir, "-o", "tb_sim"]
        code, text = run(command, log=os.path.join(builddir, "build.log"))
        if code != 0 or not os.path.exists(binary):
            print(text[-6000:])
            print("Verilator build failed")
            return None
        with open(stamp, "w") as handle:
            handle.write(filelist)
    return binary


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("test")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sim-cmd", default="", help="simulator command; Verilator when empty")
    parser.add_argument("--plusarg", action="append", default=[], help="extra plusarg, such as +reset_after=90000")
    parser.add_argument("--tag", default="", help="suffix of the build folder")
    parser.add_argument("--filelist", default=os.path.join("dv", "tb", "tb.f"), help="file list for Verilator")
    args = parser.parse_args(argv)

    label = f"{args.test}_s{args.seed}{args.tag}" + ("" if args.sim_cmd else "_verilator")
    outdir = os.path.join(ROOT, "build", "tb", label)
    os.makedirs(outdir, exist_ok=True)

    plusargs = [f"+seed={args.seed}"]
    if args.test in DIRECTED:
        plusargs.append(f"+test={args.test}")
    else:
        if not generate(args.test, outdir):
            print(f"{label}: FAIL (generation)")
            print("0 passed, 1 failed")
            return 1
        plusargs += ["+test=case", f"+case_dir={os.path.relpath(outdir, ROOT)}"]
    plusargs += args.plusarg

    if args.sim_cmd:
        command = args.sim_cmd + " " + " ".join(shlex.quote(word) for word in plusargs)
    else:
        builddir = os.path.join(ROOT, "build", "tb", "verilator")
        os.makedirs(builddir, exist_ok=True)
        binary = verilator_build(builddir, args.filelist)
        if binary is None:
            print(f"{label}: FAIL (build)")
            print("0 passed, 1 failed")
            return 1
        command = [binary] + plusargs + ["+verilator+error+limit+1000000", f"+verilator+seed+{args.seed}",
                                         "+verilator+rand+reset+2"]
    code, text = run(command, log=os.path.join(outdir, "sim.log"))

    closing = None
    reported = 0
    for line in text.splitlines():
        match = CLOSING.match(line.strip())
        if match:
            closing = (int(match.group(1)), int(match.group(2)))
        # failed assertions of the design's own checkers are counted here
        if line.startswith("%Error") or line.startswith("ERROR"):
            reported += 1
    shown = 0
    for line in text.splitlines():
        if line.startswith(("%Error", "ERROR", "latency", "cell ", "case ", "test ", "radio")) and shown < 200:
            print(line)
            shown += 1
    ok = code == 0 and closing is not None and closing[1] == 0 and closing[0] > 0 and reported == 0
    if closing is None:
        print(f"{label}: the simulation printed no closing line (exit code {code})")
    else:
        print(f"{label}: {closing[0]} checks passed, {closing[1]} failed, {reported} errors reported, exit code {code}")
    print(f"{label}: {'PASS' if ok else 'FAIL'} (log {os.path.relpath(os.path.join(outdir, 'sim.log'), ROOT)})")
    print("1 passed, 0 failed" if ok else "0 passed, 1 failed")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())

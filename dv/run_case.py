#!/usr/bin/env python3
"""Run one top-level test: generate the case, run the model and the simulator, report.

python3 dv/run_case.py TEST [--seed N] [--sim-cmd CMD] [--plusarg +WORD ...]

TEST is a case name in dv/tests/cases (without .json), one of the directed
tests of DIRECTED, or a test of CASE_TESTS, which plays
its case with checks of its own. Without --sim-cmd the testbench is built and run with
Verilator; with it, CMD is the simulator command line (file list, top and seed
included) to which the test's plusargs are appended.
"""

import argparse
import fcntl
import hashlib
import json
import os
import re
import shlex
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
DIRECTED = ("regs", "desc_err", "axi_err", "abort", "irq", "rpt_overflow_error", "rpt_overflow_rewrite",
            "rpt_overflow_inflight")
# tests of rings, errors and resets that play a case with checks of their own
CASE_TESTS = {"ring_full": "err_ring", "queue_full": "err_queue", "err_desc": "err_desc", "err_axi": "err_axi",
              "err_lanes": "err_streams", "err_stall": "err_streams", "err_sparse": "err_sparse",
              "err_reset": "err_reset", "err_overlap": "err_overlap",
              "overrun": "err_overrun", "abort_queued": "abort_queued",
              "abort_late": "abort_late", "abort_sweep": "abort_sweep"}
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
            # an invalid descriptor has no occasion, so it gives no last beat
            if seq is None or not ykp_common.descriptor_valid(desc):
                continue
            last = (desc["start_subframe"] * SUBFRAME_SAMPLES + desc["sample_offset"] + desc["cp_length"]
                    + desc["repetitions"] * seq["n"] - 1)
            beat = max(2 * (last + skews[cell["cell"]][antenna]) + antenna % 2 for antenna in range(4))
            lines.append(f"LASTBEAT {cell['cell']} {desc['start_subframe'] & 0xFFFF} {beat}")
    return lines


def load_json(path):
    with open(path) as handle:
        return json.load(handle)


def generation_stamp(case_path):
    """Inputs of a generated run folder: the case, the generator and model, and this script."""
    parts = [open(case_path).read()]
    model_dir = os.path.join(ROOT, "dv", "model")
    for name in sorted(os.listdir(model_dir)):
        if name.endswith(".py"):
            parts.append(f"{name} {os.path.getmtime(os.path.join(model_dir, name))}")
    parts.append(str(os.path.getmtime(os.path.abspath(__file__))))
    return hashlib.sha256("\n".join(parts).encode()).hexdigest()


def relaxed_lines(case_path, outdir, perf):
    """PERF RELAX and NOISE lines: occasions whose records depend on timing, with per-root model figures."""
    sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
    import ykp_common
    import ykp_model

    case = ykp_common.load_case(case_path)
    cells = {cell["cell"]: cell for cell in case["cells"]}
    streams = None
    lines = []
    for entry in perf.get("relaxed", []):
        cell = cells[entry["cell"]]
        chosen = entry.get("descriptors", "all")
        indices = range(len(cell["descriptors"])) if chosen == "all" else chosen
        statuses = entry.get("statuses", [ykp_common.STATUS_EXPIRED])
        status_mask = sum(1 << status for status in statuses)
        absent = 1 if entry.get("may_be_absent", False) else 0
        for index in indices:
            desc = cell["descriptors"][index]
            roots = desc.get("root_count", len(desc["roots"]))
            if streams is None:
                streams = ykp_common.read_lanes(outdir)
            trace = []
            ykp_model.process_occasion(streams, cell["cell"], desc, cell["regs"], trace)
            exponent = trace[0]["e_max"] if trace else 0
            subframe = desc["start_subframe"] & 0xFFFF
            lines.append(f"PERF RELAX {cell['cell']} {subframe} {desc['tag']} {absent} {status_mask:x} {roots} "
                         f"{exponent & 0x3F}")
            for position, root in enumerate(trace):
                lines.append(f"PERF NOISE {cell['cell']} {subframe} {desc['tag']} {position} {root['noise']}")
    return lines


def perf_run_lines(case_path, outdir, perf):
    """Run settings of the throughput, isolation and scheduling cases."""
    sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
    import ykp_common

    lines = ["# throughput, isolation and scheduling settings from the case", "PERF TRACK"]
    latency_cells = perf.get("latency_cells")
    for line in last_beats(case_path):
        if latency_cells is None or int(line.split()[1]) in latency_cells:
            lines.append(line)
    for cell in (latency_cells if latency_cells is not None else [0, 1]):
        lines.append(f"PERF LATENCY {int(cell)}")
    if "latency_bound" in perf:
        lines.append(f"LATENCY_BOUND {int(perf['latency_bound'])}")
    if "gaps" in perf:
        lines.append(f"PERF GAPS {int(perf['gaps'].get('grace', 16))} {1 if perf['gaps'].get('buffer_waits') else 0}")
    for cell, limit in perf.get("share", {}).items():
        lines.append(f"PERF SHARE {int(cell)} {float(limit)}")
    for cell, values in perf.get("regs", {}).items():
        for name, value in values.items():
            lines.append(f"PERF REG {int(cell)} {ykp_common.REG[name]:x} {int(value)}")
    if perf.get("transforms"):
        lines.append("PERF TRANSFORMS")
    for cell, bound in perf.get("join", {}).items():
        lines.append(f"PERF JOIN {int(cell)} {int(bound)}")
    for cell in perf.get("third_ready", []):
        lines.append(f"PERF THIRD {int(cell)}")
    for cell in perf.get("budget", []):
        lines.append(f"PERF BUDGET {int(cell)}")
    for cell, bound in perf.get("abort", {}).items():
        lines.append(f"PERF ABORT {int(cell)} {int(bound)}")
    lines.extend(relaxed_lines(case_path, outdir, perf))
    if perf.get("fft_sat"):
        lines.extend(fft_sat_lines(case_path, outdir))
    return lines


def fft_sat_lines(case_path, outdir):
    """PERF REG lines: CNT_FFT_SAT of each cell from the model's forward transforms."""
    sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
    import ykp_common
    import ykp_model

    case = ykp_common.load_case(case_path)
    streams = ykp_common.read_lanes(outdir)
    lines = []
    for cell in case["cells"]:
        count = sum(ykp_model.fft_saturations(streams, cell["cell"], desc) for desc in cell["descriptors"]
                    if ykp_common.descriptor_valid(desc))
        lines.append(f"PERF REG {cell['cell']} {ykp_common.REG['CNT_FFT_SAT']:x} {count}")
    return lines


def set_initial_prod(outdir, case_path, perf):
    """A cell may start with fewer descriptors than the case lists; the rest go to a later ring."""
    sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
    import ykp_common

    case = ykp_common.load_case(case_path)
    apb_path = os.path.join(outdir, "apb.txt")
    with open(apb_path) as handle:
        lines = handle.read().splitlines()
    for cell_text, count in perf.get("initial_prod", {}).items():
        cell = [entry for entry in case["cells"] if entry["cell"] == int(cell_text)][0]
        address = ykp_common.CELL_BASE[cell["cell"]] + ykp_common.REG["DRING_PROD"]
        old = f"W {address:03x} {len(cell['descriptors']):08x}"
        if old not in lines:
            print(f"apb.txt has no '{old}'")
            return False
        lines[lines.index(old)] = f"W {address:03x} {int(count):08x}"
    with open(apb_path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return True


def generate_perf(case_path, outdir, perf):
    """Generation of a case with a perf section, kept while its inputs are unchanged."""
    stamp_path = os.path.join(outdir, "generated.stamp")
    stamp = generation_stamp(case_path)
    if os.path.exists(stamp_path) and open(stamp_path).read() == stamp:
        print(f"case files in {os.path.relpath(outdir, ROOT)} are up to date")
        return True
    if os.path.exists(stamp_path):
        os.remove(stamp_path)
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
    if not set_initial_prod(outdir, case_path, perf):
        return False
    run_path = os.path.join(outdir, "run.txt")
    with open(run_path) as handle:
        base = [line for line in handle.read().splitlines() if not line.startswith("LASTBEAT")]
    with open(run_path, "w") as handle:
        handle.write("\n".join(base + perf_run_lines(case_path, outdir, perf)) + "\n")
    with open(stamp_path, "w") as handle:
        handle.write(stamp)
    return True


def generate(name, outdir):
    case_path = os.path.join(ROOT, "dv", "tests", "cases", name + ".json")
    if not os.path.exists(case_path):
        print(f"no case {case_path}")
        return False
    perf = load_json(case_path).get("perf")
    if perf is not None:
        return generate_perf(case_path, outdir, perf)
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


BENCH_FOLDERS = ("rtl", os.path.join("rtl", "chk"), os.path.join("dv", "tb"))


def newest_source(filelist, folders=BENCH_FOLDERS):
    newest = os.path.getmtime(os.path.join(ROOT, filelist))
    for folder in folders:
        path = os.path.join(ROOT, folder)
        for name in os.listdir(path):
            if name.endswith((".sv", ".svh", ".f")):
                newest = max(newest, os.path.getmtime(os.path.join(path, name)))
    return newest


def verilator_build(builddir, filelist, compiler="verilator", opt="-O0", top="tb", folders=BENCH_FOLDERS):
    """Build the bench once per change of its sources; parallel callers wait on one lock."""
    binary = os.path.join(builddir, "tb_sim")
    with open(os.path.join(builddir, "build.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp = os.path.join(builddir, "filelist.txt")
        same_list = os.path.exists(stamp) and open(stamp).read() == filelist
        if same_list and os.path.exists(binary) and os.path.getmtime(binary) > newest_source(filelist, folders):
            return binary
        if os.path.exists(binary):
            os.remove(binary)
        command = shlex.split(compiler) + [
                   "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                   "--x-initial", "unique", "--x-assign", "unique", "-j", str(os.cpu_count() or 2),
                   # the sampled values of every assertion form one huge function: unoptimized, it builds
                   # in under two minutes instead of over ten
                   "-MAKEFLAGS", f"OPT_FAST={opt} OPT_SLOW=-O0 OPT_GLOBAL={opt}",
                   "--top-module", top, "-f", filelist, "-Mdir", builddir, "-o", "tb_sim"]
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
    parser.add_argument("--build", default=os.path.join("build", "tb"), help="folder for the run and the Verilator build")
    parser.add_argument("--verilator", default="verilator", help="command that builds the bench with Verilator's options")
    parser.add_argument("--opt", default="-O0", help="C++ optimization of the Verilator build")
    args = parser.parse_args(argv)

    label = f"{args.test}_s{args.seed}{args.tag}" + ("" if args.sim_cmd else "_verilator")
    outdir = os.path.join(ROOT, args.build, label)
    os.makedirs(outdir, exist_ok=True)

    plusargs = [f"+seed={args.seed}"]
    if args.test in DIRECTED:
        plusargs.append(f"+test={args.test}")
    else:
        case_name = CASE_TESTS.get(args.test, args.test)
        if not generate(case_name, outdir):
            print(f"{label}: FAIL (generation)")
            print("0 passed, 1 failed")
            return 1
        plusargs += [f"+test={args.test if args.test in CASE_TESTS else 'case'}",
                     f"+case_dir={os.path.relpath(outdir, ROOT)}"]
        perf = load_json(os.path.join(ROOT, "dv", "tests", "cases", case_name + ".json")).get("perf", {})
        plusargs += perf.get("plusargs", [])
    plusargs += args.plusarg

    if args.sim_cmd:
        command = args.sim_cmd + " " + " ".join(shlex.quote(word) for word in plusargs)
    else:
        builddir = os.path.join(ROOT, args.build, "verilator")
        os.makedirs(builddir, exist_ok=True)
        binary = verilator_build(builddir, args.filelist, args.verilator, args.opt)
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

#!/usr/bin/env python3
"""Run SymbiYosys harnesses and print each task's result with its depth, or 'proved'. A task that
expects only a failure is a witness: it passes when the search finds the trace its assertion rules out.

python3 dv/formal.py formal/NAME.sby ...
"""

import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
OUT = os.path.join(ROOT, "build", "formal")
TIMEOUT = 3600


def options(config):
    """mode, depth and engine of a task's preprocessed configuration."""
    section = None
    found = {}
    for line in config.split("\n"):
        line = line.strip()
        if line.startswith("["):
            section = line.strip("[]")
        elif line and not line.startswith("#"):
            if section == "options":
                name, _, value = line.partition(" ")
                found[name] = value.strip()
            elif section == "engines":
                found.setdefault("engine", line)
    return found


def run(harness):
    name = os.path.splitext(os.path.basename(harness))[0]
    folder = os.path.dirname(os.path.abspath(harness))
    prefix = os.path.join(OUT, name)
    log = os.path.join(OUT, f"{name}.log")
    tasks = subprocess.run(["sby", "--dumptasks", os.path.basename(harness)], cwd=folder, capture_output=True,
                           text=True).stdout.split() or [""]
    # results of an earlier run must not stand in for a run that fails before it writes its own
    for task in tasks:
        shutil.rmtree(f"{prefix}_{task}" if task else prefix, ignore_errors=True)
    with open(log, "w") as handle:
        # sby and its solvers run in a group of their own, so a time-out stops them all
        process = subprocess.Popen(["sby", "-f", "--prefix", prefix, os.path.basename(harness)], cwd=folder,
                                   stdout=handle, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=TIMEOUT)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    lines = []
    ok = code == 0
    if code is None:
        lines.append(f"{name}: timed out after {TIMEOUT} s")
    for task in tasks:
        label = f"{name} {task}".strip()
        workdir = f"{prefix}_{task}" if task else prefix
        status_path = os.path.join(workdir, "status")
        config_path = os.path.join(workdir, "config.sby")
        if not os.path.exists(status_path) or not os.path.exists(config_path):
            lines.append(f"{label}: no result (log {os.path.relpath(log, ROOT)})")
            ok = False
            continue
        status = open(status_path).read().split()
        found = options(open(config_path).read())
        text = open(os.path.join(workdir, "logfile.txt")).read() if os.path.exists(
            os.path.join(workdir, "logfile.txt")) else ""
        elapsed = re.search(r"Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", text)
        took = f", {elapsed.group(1)} s" if elapsed else ""
        mode = found.get("mode", "?")
        engine = found.get("engine", "?")
        result = status[0] if status else "UNKNOWN"
        expected = [word.strip() for word in found.get("expect", "pass").lower().split(",")]
        if result == "FAIL" and expected == ["fail"]:
            # a witness task: the run must find a trace of the state its assertion rules out
            frame = re.search(r"(?:asserted in frame|Assert failed in step) (\d+)", text) or \
                re.search(r"failed assertion .* step (\d+)", text)
            step = f" at step {frame.group(1)}" if frame else ""
            lines.append(f"{label}: witness found{step} within depth {found.get('depth', '?')} ({engine}{took})")
            continue
        if expected == ["fail"]:
            ok = False
            lines.append(f"{label}: no witness within depth {found.get('depth', '?')} ({result}, {engine}, log "
                         f"{os.path.relpath(workdir, ROOT)}/logfile.txt)")
            continue
        if result != "PASS":
            ok = False
            lines.append(f"{label}: {result} ({mode}, {engine}, log {os.path.relpath(workdir, ROOT)}/logfile.txt)")
        elif mode == "prove":
            lines.append(f"{label}: proved, unbounded ({engine}{took})")
        elif mode == "cover":
            reached = len(set(re.findall(r"Reached cover statement in step \d+ at \S+ (\S+)", text)))
            depth = found.get("depth", "?")
            lines.append(f"{label}: passed, {reached} cover statements reached within depth {depth} ({engine}{took})")
        else:
            lines.append(f"{label}: passed to depth {found.get('depth', '?')} ({mode}, {engine}{took})")
    return ok, lines


def main(argv):
    if not argv:
        print("formal: FAIL (no harness given)")
        return 1
    for tool in ("sby", "yosys"):
        if shutil.which(tool) is None:
            print(f"formal: FAIL ({tool} not found)")
            return 1
    os.makedirs(OUT, exist_ok=True)
    started = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(argv)) as pool:
        results = list(pool.map(run, argv))
    for _, lines in results:
        print("\n".join(lines))
    ok = all(result for result, _ in results)
    print(f"formal: {'PASS' if ok else 'FAIL'} ({time.time() - started:.0f} s)")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))

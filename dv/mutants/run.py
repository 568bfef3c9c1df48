#!/usr/bin/env python3
"""Run the mutant table: apply each row's fault to a copy of the project and run the row's test.

python3 dv/mutants/run.py [--jobs N] [--block ul] [UNIT ...]
python3 dv/mutants/run.py [--block ul] --source ID

Only rows of the units named run (all units without names). A row is killed when its test fails in the
simulator or its cycle watchdog fires. A survivor listed in the waivers counts only when its proof
harness passes. A mutant that does not build, a line whose old text is gone, a wall-clock time-out,
a failed or undecided proof and any other survivor each fail the run, as they need a decision in the table.

--source ID writes the row's file, with its fault applied and its module renamed NAME_mutant, under
build/mutants/BLOCK/source/ID, where an equivalence harness reads it beside the unchanged design.
"""
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
from pathlib import Path

from blocks import block_from_args

ROOT = Path(__file__).resolve().parents[2]
MAX_WAIVERS = 2
BLOCK = None
WALL_SECONDS = 900
PROOF_SECONDS = 1800


def rows():
    lines = (ROOT / BLOCK["table"]).read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def project_files():
    listing = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT, capture_output=True,
                             text=True, check=True).stdout.split()
    return [name for name in listing if not name.startswith("build/") and (ROOT / name).is_file()]


def prepare(row):
    """A fresh copy of the project, with the row's fault applied unless the row names no line."""
    copy = ROOT / "build" / "mutants" / BLOCK["name"] / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    for name in project_files():
        target = copy / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / name, target)
    if row.get("line") is None:
        return copy, None
    if not apply(copy / row["file"], row):
        return None, "line gone"
    return copy, None


def locate(text, row):
    """Index of the row's line, found by its old text; of several equal lines, the one nearest the
    recorded number, as other changes move lines."""
    found = [index for index, line in enumerate(text) if line.strip() == row["old"]]
    if not found:
        return None
    return min(found, key=lambda index: abs(index + 1 - int(row["line"])))


def apply(path, row):
    text = path.read_text().splitlines(keepends=True)
    index = locate(text, row)
    if index is None:
        return False
    indent = text[index][: len(text[index]) - len(text[index].lstrip())]
    text[index] = indent + row["new"] + "\n"
    path.write_text("".join(text))
    return True


def mutant_source(row):
    """The row's file with its fault applied and its module renamed, for a harness that holds both."""
    source = ROOT / row["file"]
    module = source.stem
    folder = ROOT / "build" / "mutants" / BLOCK["name"] / "source" / row["id"]
    folder.mkdir(parents=True, exist_ok=True)
    target = folder / f"{module}_mutant.sv"
    shutil.copy2(source, target)
    if not apply(target, row):
        return None
    text, count = re.subn(rf"^module\s+{module}\b", f"module {module}_mutant", target.read_text(), count=1,
                          flags=re.M)
    if count != 1:
        return None
    target.write_text(text)
    return target


def prove(row, harness):
    """Run the waiver's equivalence harness on the row's mutant source; only a pass counts."""
    if mutant_source(row) is None:
        return "no mutant source"
    # the runner and its solvers run in a group of their own, so a time-out stops them all
    process = subprocess.Popen([sys.executable, "dv/formal.py", harness], cwd=ROOT, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=PROOF_SECONDS)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return "proof timed out"
    for line in output.splitlines():
        print(f"{row['id']} {line}", flush=True)
    return "proved" if process.returncode == 0 else "proof failed"


def builds(copy):
    result = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                             "--top-module", BLOCK["top"], "-F", BLOCK["files"]], cwd=copy, capture_output=True,
                            text=True)
    return result.returncode == 0


def run_test(copy, test):
    results = copy / "build" / "results"
    results.mkdir(parents=True, exist_ok=True)
    try:
        subprocess.run(["make", "--no-print-directory", f"build/results/{test}.run"], cwd=copy,
                       capture_output=True, text=True, timeout=WALL_SECONDS, env=dict(os.environ, JOBS="1"))
    except subprocess.TimeoutExpired:
        return "wall-clock time-out"
    if (results / f"{test}.fail").exists():
        return "fail"
    if (results / f"{test}.pass").exists():
        return "pass"
    return "no result"


def baseline(test):
    copy, _ = prepare({"id": f"base_{test}", "line": None})
    return test, run_test(copy, test)


def run_row(row):
    copy, problem = prepare(row)
    if problem:
        return row, problem
    if not builds(copy):
        return row, "does not build"
    outcome = run_test(copy, row["test"])
    if outcome == "fail":
        shutil.rmtree(copy, ignore_errors=True)
        return row, "killed"
    if outcome == "pass":
        return row, "survived"
    return row, outcome


def waivers():
    """Waived rows: ID, the proof harness that shows the mutant equivalent, and the reason."""
    found = {}
    for line in (ROOT / BLOCK["waivers"]).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, harness, reason = (line.split(None, 2) + ["", ""])[:3]
            found[name] = (harness, reason.strip())
    return found


def main():
    global BLOCK
    args = sys.argv[1:]
    workers = max(1, (os.cpu_count() or 2) // 2)
    if args[:1] == ["--jobs"]:
        workers = max(1, int(args[1]))
        args = args[2:]
    BLOCK, args = block_from_args(args)
    if args[:1] == ["--source"]:
        row = next((row for row in rows() if row["id"] == args[1]), None)
        target = mutant_source(row) if row else None
        print(target.relative_to(ROOT) if target else f"{args[1]}: no such row or its line is gone")
        return 0 if target else 1
    units = set(args)
    selected = [row for row in rows() if not units or row["unit"] in units]
    if not selected:
        print("no mutant rows selected")
        return 1
    waived = waivers()
    if len(waived) > MAX_WAIVERS:
        print(f"{len(waived)} waivers, at most {MAX_WAIVERS} allowed")
        return 1
    for name, (harness, _) in waived.items():
        if not harness.endswith(".sby") or not (ROOT / harness).is_file():
            print(f"{name}: waiver names no proof harness ({harness or 'none'})")
            return 1
        if not waived[name][1]:
            print(f"{name}: waiver gives no reason")
            return 1
    (ROOT / "build" / "mutants" / BLOCK["name"]).mkdir(parents=True, exist_ok=True)

    def run_and_prove(row):
        row, outcome = run_row(row)
        if outcome == "survived" and row["id"] in waived:
            outcome = prove(row, waived[row["id"]][0])
        return row, outcome

    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        # every test must pass on the unchanged design first, or no kill means anything
        broken = [(test, outcome) for test, outcome in pool.map(baseline, sorted({r["test"] for r in selected}))
                  if outcome != "pass"]
        for test, outcome in broken:
            print(f"baseline {test}: {outcome}")
        if broken:
            print(f"0 passed, {len(selected)} failed")
            return 1
        for row, outcome in pool.map(run_and_prove, selected):
            outcomes.append((row, outcome))
            print(f"{row['id']} {row['unit']:8} {row['file']}:{row['line']} {row['operator']:14} {row['test']:24} {outcome}",
                  flush=True)
    killed = sum(1 for _, outcome in outcomes if outcome == "killed")
    proved = [row["id"] for row, outcome in outcomes if outcome == "proved"]
    for name in proved:
        print(f"{name} survived its test, {waived[name][0]} passed, waived: {waived[name][1]}")
    other = len(outcomes) - killed - len(proved)
    print(f"{len(outcomes)} rows of {len(rows())}: {killed} killed, {len(proved)} waived with a passing proof, "
          f"{other} other")
    print(f"{killed + len(proved)} passed, {other} failed")
    return 0 if other == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

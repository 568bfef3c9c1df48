#!/usr/bin/env python3
"""Run the mutant table: apply each row's fault to a copy of the project and run the row's test.

python3 dv/mutants/run.py [--jobs N] [--block ul] [UNIT ...]

Only rows of the units named run (all units without names). A row is killed when its test fails in the
simulator or its cycle watchdog fires. A mutant that does not build, a line whose old text is gone, a
wall-clock time-out and a survivor each fail the run, as they need a decision in the table.
"""
import concurrent.futures
import os
import shutil
import subprocess
import sys
from pathlib import Path

from blocks import block_from_args

ROOT = Path(__file__).resolve().parents[2]
MAX_WAIVERS = 2
BLOCK = None
WALL_SECONDS = 900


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


def main():
    global BLOCK
    args = sys.argv[1:]
    workers = max(1, (os.cpu_count() or 2) // 2)
    if args[:1] == ["--jobs"]:
        workers = max(1, int(args[1]))
        args = args[2:]
    BLOCK, args = block_from_args(args)
    units = set(args)
    selected = [row for row in rows() if not units or row["unit"] in units]
    if not selected:
        print("no mutant rows selected")
        return 1
    (ROOT / "build" / "mutants" / BLOCK["name"]).mkdir(parents=True, exist_ok=True)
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
        for row, outcome in pool.map(run_row, selected):
            outcomes.append((row, outcome))
            print(f"{row['id']} {row['unit']:8} {row['file']}:{row['line']} {row['operator']:14} {row['test']:24} {outcome}",
                  flush=True)
    waived = {}
    for line in (ROOT / BLOCK["waivers"]).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, _, reason = line.partition(" ")
            waived[name] = reason
    if len(waived) > MAX_WAIVERS:
        print(f"{len(waived)} waivers, at most {MAX_WAIVERS} allowed")
        return 1
    killed = sum(1 for _, outcome in outcomes if outcome == "killed")
    accepted = [row["id"] for row, outcome in outcomes if outcome == "survived" and row["id"] in waived]
    for name in accepted:
        print(f"{name} survived and is waived: {waived[name]}")
    print(f"{killed} killed, {len(accepted)} waived, {len(outcomes) - killed - len(accepted)} other")
    print(f"{killed + len(accepted)} passed, {len(outcomes) - killed - len(accepted)} failed")
    return 0 if killed + len(accepted) == len(outcomes) else 1


if __name__ == "__main__":
    sys.exit(main())

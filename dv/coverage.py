#!/usr/bin/env python3
"""Line and branch coverage of the RTL and the test plan's cover points, all tests under Verilator.

python3 dv/coverage.py [--block det|ul] [--jobs N] [--unit-seed S] [--unit UNIT ...] [--top NAME=ARGS ...]
                       [--report-only]

NAME is the result name of a top-level test (top_regs, reset_long_one_root, ulslow_tb_mixed) and
ARGS the arguments of the block's runner for it, test first: dv/run_case.py for the preamble
detector (det) and dv/ul/run_ul.py for the uplink equalizer (ul).
"""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
TEST_TIMEOUT = 3600

# testbench, file lists, waivers, cover points and runner of each block; the lists besides the
# testbench's own decide when its build is stale. The figures are taken over the files of the RTL list
# that start with the prefix, so the wrappers that the uplink shares with the detector count once,
# in the detector's figures.
BLOCKS = {
    "det": {
        "out": os.path.join("build", "cov"),
        "tb_list": os.path.join("dv", "tb", "tb.f"),
        "top": "tb",
        "lists": [os.path.join("dv", "tb", "tb_files.f"), os.path.join("rtl", "ykp_chk.f")],
        "rtl_list": os.path.join("rtl", "ykp.f"),
        "rtl_prefix": "",
        "waivers": os.path.join("dv", "coverage_waivers.txt"),
        "cover": os.path.join("dv", "tb", "ykp_tb_cover.sv"),
        "runner": os.path.join("dv", "run_case.py"),
    },
    "ul": {
        "out": os.path.join("build", "cov", "ul"),
        "tb_list": os.path.join("dv", "ul", "tb", "tb.f"),
        "top": "ykp_ul_tb",
        "lists": [os.path.join("dv", "ul", "tb", "tb_files.f"), os.path.join("rtl", "ykp_ul_chk.f")],
        "rtl_list": os.path.join("rtl", "ykp_ul.f"),
        "rtl_prefix": os.path.join("rtl", "ykp_ul_"),
        "waivers": os.path.join("dv", "ul", "coverage_waivers.txt"),
        "cover": os.path.join("dv", "ul", "tb", "ykp_ul_tb_cover.sv"),
        "runner": os.path.join("dv", "ul", "run_ul.py"),
    },
}
OUT = BLOCKS["det"]["out"]
COVER_FILE = BLOCKS["det"]["cover"]
WAIVER_FILE = BLOCKS["det"]["waivers"]
BLOCK = BLOCKS["det"]


def select(name):
    """Point the module's settings at one block."""
    global OUT, COVER_FILE, WAIVER_FILE, BLOCK
    BLOCK = BLOCKS[name]
    OUT = BLOCK["out"]
    COVER_FILE = BLOCK["cover"]
    WAIVER_FILE = BLOCK["waivers"]


COVER_FLAGS = ["--coverage-line", "--coverage-user"]
TOP_BUILD = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
             "--x-initial", "unique", "--x-assign", "unique", "--output-split-cfuncs", "3000"] + COVER_FLAGS
# The testbench's main thread becomes one C++ coroutine of some 200,000 lines, which takes over ten
# minutes to compile at -Os. Files over 4 MB are compiled at -O0, and without the precompiled header
# because its options must match those of the file. The design's register updates are split into
# functions of at most 3,000 statements, because one function of 15,000 lines took over half an hour.
LARGE_MK = """LARGE_OBJS := $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' -size +4M))
$(LARGE_OBJS): OPT_FAST := -O0
$(LARGE_OBJS): VK_PCH_I_FAST := -include $(VM_PREFIX)__pch.h
"""
UNIT_BUILD = ["verilator", "--binary", "--timing", "--assert", "-j", "2", "-Wno-fatal", "-Wno-lint",
              "-Wno-style"] + COVER_FLAGS


def log_run(command, log, cwd=ROOT, env=None, timeout=TEST_TIMEOUT):
    """Run a command into a log file; the exit code, or None on a time-out."""
    with open(log, "w") as handle:
        handle.write("+ " + " ".join(shlex.quote(word) for word in command) + "\n")
        handle.flush()
        try:
            return subprocess.run(command, cwd=cwd, env=env, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            handle.write(f"\ntimed out after {timeout} s\n")
            return None


def read_list(path, base=None):
    """Source files of a Verilator file list, relative to the repository.

    Entries of a list read with -f are relative to the working folder (base None), entries of one
    read with -F relative to the list's own folder.
    """
    folder = os.path.dirname(path) if base is None else base
    files = []
    for line in open(os.path.join(ROOT, path)).read().split("\n"):
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-F"):
            nested = os.path.normpath(os.path.join(folder, line[2:].strip()))
            files += read_list(nested, os.path.dirname(nested))
        elif line.startswith("-f"):
            files += read_list(os.path.normpath(os.path.join(folder, line[2:].strip())), "")
        elif not line.startswith(("-", "+")):
            files.append(os.path.normpath(os.path.join(folder, line)))
    return files


def top_build(jobs):
    """Coverage build of the top-level testbench, kept while its sources and command are unchanged."""
    builddir = os.path.join(OUT, "tb")
    binary = os.path.join(builddir, "tb_sim")
    command = TOP_BUILD + ["-j", str(jobs), "-MAKEFLAGS", "-f large.mk", "--top-module", BLOCK["top"],
                           "-f", BLOCK["tb_list"], "-Mdir", builddir, "-o", "tb_sim"]
    stamp_path = os.path.join(ROOT, builddir, "command.txt")
    sources = read_list(BLOCK["tb_list"], "")
    lists = [BLOCK["tb_list"], BLOCK["rtl_list"]] + BLOCK["lists"]
    newest = max(os.path.getmtime(os.path.join(ROOT, path)) for path in sources + lists)
    if (os.path.exists(os.path.join(ROOT, binary)) and os.path.exists(stamp_path)
            and open(stamp_path).read() == " ".join(command) + "\n" + LARGE_MK
            and os.path.getmtime(os.path.join(ROOT, binary)) > newest):
        print(f"testbench build {binary} is up to date", flush=True)
        return binary
    os.makedirs(os.path.join(ROOT, builddir), exist_ok=True)
    if os.path.exists(os.path.join(ROOT, binary)):
        os.remove(os.path.join(ROOT, binary))
    with open(os.path.join(ROOT, builddir, "large.mk"), "w") as handle:
        handle.write(LARGE_MK)
    code = log_run(command, os.path.join(ROOT, OUT, "logs", "build_tb.log"))
    if code != 0 or not os.path.exists(os.path.join(ROOT, binary)):
        return None
    with open(stamp_path, "w") as handle:
        handle.write(" ".join(command) + "\n" + LARGE_MK)
    return binary


def unit_test(unit, seed, data):
    top = f"ykp_{unit}_tb"
    build = " ".join(shlex.quote(word) for word in UNIT_BUILD + ["--top-module", top, "-f", "files.f",
                                                                  "--Mdir", "obj"])
    script = (f"{build} > build.log 2>&1 || {{ tail -n 40 build.log; exit 1; }}; "
              f"./obj/V{top} +items=items.txt +bins=bins.hex +verilator+seed+{seed} "
              f"+verilator+error+limit+100000 +verilator+coverage+file+{shlex.quote(data)}")
    env = dict(os.environ, UNIT_OUT=os.path.join(ROOT, OUT, "unit"))
    command = [os.path.join("dv", "unit", "run_unit.sh"), unit, str(seed), "--", "sh", "-c", script]
    return log_run(command, os.path.join(ROOT, OUT, "logs", f"unit_{unit}.log"), env=env)


def top_test(name, args, binary, data):
    words = shlex.split(args)
    parser = argparse.ArgumentParser(add_help=False)
    parser.add_argument("--seed", type=int, default=1)
    known, _ = parser.parse_known_args(words)
    sim = (f"{binary} +verilator+error+limit+1000000 +verilator+seed+{known.seed} +verilator+rand+reset+2 "
           f"+verilator+coverage+file+{data}")
    command = [sys.executable, BLOCK["runner"]] + words + [
        "--build", os.path.join(OUT, "top"), "--sim-cmd", sim]
    return log_run(command, os.path.join(ROOT, OUT, "logs", f"{name}.log"))


def parse_data(path):
    """Coverage points of a Verilator database: list of (fields, count)."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)\s*$")
    for line in open(path, errors="replace"):
        match = pattern.match(line)
        if not match:
            if line.startswith("C "):
                raise ValueError(f"unparsed line in {path}: {line.strip()[:120]}")
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                name, _, value = item.partition("\x02")
                fields[name] = value
        points.append((fields, int(match.group(2))))
    return points


def line_set(text, first):
    lines = set()
    for part in (text or "").split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    lines.add(first)
    return lines


def relative(path):
    return os.path.normpath(os.path.relpath(os.path.join(ROOT, path), ROOT))


def load_waivers(rtl_files):
    """Waived lines per file: {file: {line: reason}}; a waiver that finds no single line is an error."""
    waivers = {}
    errors = []
    for number, text in enumerate(open(os.path.join(ROOT, WAIVER_FILE)).read().split("\n"), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = [field.strip() for field in text.split("|")]
        if len(fields) != 3 or not all(fields):
            errors.append(f"{WAIVER_FILE}:{number}: expected 'file | text on the line | reason'")
            continue
        path, needle, reason = fields
        if path not in rtl_files:
            errors.append(f"{WAIVER_FILE}:{number}: {path} is not an RTL file")
            continue
        matches = [index for index, line in enumerate(open(os.path.join(ROOT, path)).read().split("\n"), 1)
                   if needle in line]
        if len(matches) != 1:
            errors.append(f"{WAIVER_FILE}:{number}: '{needle}' is on {len(matches)} lines of {path}, not one")
            continue
        waivers.setdefault(path, {})[matches[0]] = reason
    return waivers, errors


def figures(points, rtl_files, waivers):
    """Per-file line and branch counts over the RTL, merged over instances and parameter sets.

    A line counts once, covered when a block that holds it ran. Every point other than a plain block
    (if, else, elsif, case item, either arm of ?:) is a branch.
    """
    merged = {}
    for fields, count in points:
        if fields.get("t") not in ("line", "branch"):
            continue
        path = relative(fields["f"])
        if path not in rtl_files:
            continue
        key = (path, int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))
        entry = merged.setdefault(key, [0, line_set(fields.get("S"), int(fields["l"]))])
        entry[0] += count
    # a waiver takes the points that start on its line, with their body lines
    excluded = {path: set(lines) for path, lines in waivers.items()}
    for (path, line, _, _, _), (_, lines) in merged.items():
        if line in waivers.get(path, {}):
            excluded[path].update(lines)
    table = {path: {"lines": {}, "branch_total": 0, "branch_hit": 0, "waived": 0, "waived_hit": []}
             for path in rtl_files}
    for (path, line, _, comment, _), (count, lines) in sorted(merged.items()):
        row = table[path]
        if line in waivers.get(path, {}):
            row["waived"] += 1
            if count:
                row["waived_hit"].append(line)
            continue
        for number in lines - excluded.get(path, set()):
            row["lines"][number] = row["lines"].get(number, 0) + count
        if comment != "block":
            row["branch_total"] += 1
            row["branch_hit"] += 1 if count else 0
    for row in table.values():
        row["line_total"] = len(row["lines"])
        row["line_hit"] = sum(1 for count in row["lines"].values() if count)
    return table


def run_tests(args, tops, datadir, results, failures, started):
    """Unit benches alongside the testbench build, then the top-level tests, args.jobs at a time."""
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(args.jobs, 2)) as pool:
        build = pool.submit(top_build, args.jobs)
        pending = {pool.submit(unit_test, unit, args.unit_seed, os.path.join(datadir, f"unit_{unit}.dat")):
                   f"unit_{unit}" for unit in args.unit}
        pending[build] = None
        while pending:
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                name = pending.pop(future)
                if name is None:
                    binary = future.result()
                    print(f"testbench build {'done' if binary else 'FAILED'} ({time.time() - started:.0f} s)",
                          flush=True)
                    if binary is None:
                        failures.append(f"testbench build failed (log {OUT}/logs/build_tb.log)")
                        continue
                    for top_name, words in tops:
                        data = os.path.join(OUT, "data", f"{top_name}.dat")
                        pending[pool.submit(top_test, top_name, words, binary, data)] = top_name
                    continue
                results[name] = future.result()
                state = "pass" if results[name] == 0 else "time-out" if results[name] is None else "fail"
                print(f"{state} {name} ({time.time() - started:.0f} s, log {OUT}/logs/{name}.log)", flush=True)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--unit", action="append", default=[])
    parser.add_argument("--unit-seed", type=int, default=1)
    parser.add_argument("--block", choices=sorted(BLOCKS), default="det",
                        help="det: preamble detector (ykp_top), ul: uplink equalizer (ykp_ul_top)")
    parser.add_argument("--top", action="append", default=[], help="NAME=ARGS of the block's runner")
    parser.add_argument("--report-only", action="store_true",
                        help="report from the databases of the last run, running no test")
    args = parser.parse_args(argv)
    select(args.block)
    started = time.time()
    failures = []

    for tool in ("verilator", "verilator_coverage"):
        if shutil.which(tool) is None:
            print(f"coverage: FAIL ({tool} not found)")
            return 1
    tops = []
    for spec in args.top:
        name, _, words = spec.partition("=")
        if not name or not words.strip():
            print(f"coverage: FAIL (bad --top '{spec}', expected NAME=ARGS)")
            return 1
        tops.append((name, words))
    expected = [f"unit_{unit}" for unit in args.unit] + [name for name, _ in tops]
    if not expected:
        print("coverage: FAIL (no tests given)")
        return 1
    known = {}
    for line in open(os.path.join(ROOT, "dv", "known_issues.txt")).read().split("\n"):
        if line.strip() and not line.startswith("#"):
            known[line.split()[0]] = line.partition(" ")[2].strip()

    datadir = os.path.join(ROOT, OUT, "data")
    results = {}
    if args.report_only:
        for name in expected:
            log = os.path.join(ROOT, OUT, "logs", f"{name}.log")
            results[name] = 0 if os.path.exists(log) and re.search(
                r"^[1-9][0-9]* passed, 0 failed$", open(log, errors="replace").read(),
                re.M) else 1
    else:
        shutil.rmtree(datadir, ignore_errors=True)
        os.makedirs(datadir)
        os.makedirs(os.path.join(ROOT, OUT, "logs"), exist_ok=True)
        run_tests(args, tops, datadir, results, failures, started)

    datafiles = []
    for name in expected:
        data = os.path.join(datadir, f"{name}.dat")
        if results.get(name) != 0:
            if name in known:
                print(f"KNOWN {name}: {known[name]}")
            else:
                failures.append(f"test {name} failed")
        elif name in known:
            print(f"NOTE {name} passes under Verilator and is listed as a known issue")
        if os.path.exists(data):
            datafiles.append(data)
        elif name not in known:
            failures.append(f"test {name} wrote no coverage data")

    # merge
    merged = os.path.join(ROOT, OUT, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    if not datafiles or log_run(["verilator_coverage", "--write", merged] + datafiles,
                                os.path.join(ROOT, OUT, "logs", "merge.log")) != 0 or not os.path.exists(merged):
        print("\n".join(f"coverage: {failure}" for failure in failures))
        print(f"coverage: FAIL (no merged database, log {OUT}/logs/merge.log)")
        return 1
    annotate = os.path.join(ROOT, OUT, "annotate")
    shutil.rmtree(annotate, ignore_errors=True)
    if log_run(["verilator_coverage", "--annotate", annotate, merged],
               os.path.join(ROOT, OUT, "logs", "annotate.log")) != 0:
        failures.append(f"annotation failed (log {OUT}/logs/annotate.log)")

    rtl_files = [path for path in read_list(BLOCK["rtl_list"], "rtl") if path.startswith(BLOCK["rtl_prefix"])]
    waivers, errors = load_waivers(rtl_files)
    failures += errors
    try:
        points = parse_data(merged)
    except ValueError as error:
        print(f"coverage: FAIL ({error})")
        return 1
    table = figures(points, rtl_files, waivers)

    # per-file and total figures
    scope = BLOCK["rtl_list"] + (f" ({BLOCK['rtl_prefix']}*)" if BLOCK["rtl_prefix"] else "")
    report = [f"line and branch coverage of {scope} over {len(datafiles)} of {len(expected)} tests",
              f"{'file':34} {'lines':>18} {'branches':>18} {'waived':>7}"]
    line_hit = line_total = branch_hit = branch_total = waived_total = 0
    empty = []
    for path in rtl_files:
        row = table[path]
        if row["line_total"] == 0 and row["branch_total"] == 0 and row["waived"] == 0:
            empty.append(path)
            continue
        line_hit += row["line_hit"]
        line_total += row["line_total"]
        branch_hit += row["branch_hit"]
        branch_total += row["branch_total"]
        waived_total += row["waived"]
        line_share = percent(row["line_hit"], row["line_total"])
        branch_share = percent(row["branch_hit"], row["branch_total"])
        report.append(f"{path:34} {row['line_hit']:6}/{row['line_total']:<5} {line_share:5.1f}%"
                      f" {row['branch_hit']:6}/{row['branch_total']:<5} {branch_share:5.1f}% {row['waived']:7}")
        for line in row["waived_hit"]:
            report.append(f"  note: waived point on {path}:{line} was hit")
    # a file with procedural code and not a single point was not measured
    for path in empty:
        if re.search(r"^\s*always", open(os.path.join(ROOT, path)).read(), re.M):
            failures.append(f"{path} has procedural code but no coverage points")
    report.append(f"no coverage points (packages, interfaces, structural modules): {len(empty)} files")
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    if line_total == 0 or branch_total == 0:
        failures.append("no RTL line or branch points in the database")
    report.append(f"total lines    {line_hit}/{line_total} {line_percent:.2f}% (target {LINE_TARGET:.0f}%) "
                  f"{'PASS' if line_percent >= LINE_TARGET and line_total else 'FAIL'}")
    report.append(f"total branches {branch_hit}/{branch_total} {branch_percent:.2f}% (target {BRANCH_TARGET:.0f}%) "
                  f"{'PASS' if branch_percent >= BRANCH_TARGET and branch_total else 'FAIL'}")
    report.append(f"waived points  {waived_total} ({WAIVER_FILE})")
    if line_percent < LINE_TARGET:
        failures.append(f"line coverage {line_percent:.2f}% below {LINE_TARGET:.0f}%")
    if branch_percent < BRANCH_TARGET:
        failures.append(f"branch coverage {branch_percent:.2f}% below {BRANCH_TARGET:.0f}%")

    # cover points: every label of the cover file must be in the database and hit
    labels = re.findall(r"^\s*(c_\w+)\s*:\s*$\s*cover\s+property", open(os.path.join(ROOT, COVER_FILE)).read(),
                        re.M)
    counts = {}
    for fields, count in points:
        if fields.get("t") == "user" and relative(fields["f"]) == COVER_FILE:
            label = fields.get("o", "")
            counts[label] = counts.get(label, 0) + count
    if not labels:
        failures.append(f"no cover properties found in {COVER_FILE}")
    report.append(f"cover points of {COVER_FILE} (target: every point hit)")
    missed = []
    for label in labels:
        if label not in counts:
            report.append(f"  {label:24} absent from the database")
            missed.append(label)
        else:
            report.append(f"  {label:24} {counts[label]:8} {'hit' if counts[label] else 'MISSED'}")
            if not counts[label]:
                missed.append(label)
    report.append(f"cover points hit {len(labels) - len(missed)} of {len(labels)}")
    if missed:
        failures.append(f"cover points missed: {' '.join(missed)}")

    elapsed = time.time() - started
    report.append(f"run time {elapsed:.0f} s with {args.jobs} jobs")
    report += [f"coverage: {failure}" for failure in failures]
    report.append(f"coverage: {'FAIL' if failures else 'PASS'}")
    print("\n".join(report))
    with open(os.path.join(ROOT, OUT, "report.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

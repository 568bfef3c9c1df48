#!/usr/bin/env python3

import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
FIGURES = [f"{check}_slack_{corner}" for corner in CORNERS for check in ("setup", "hold")]
FIGURES += ["unrouted_nets", "drc_violations", "cells", "area_um2"]
NUMBER = re.compile(r"^(\S+) (-?[0-9]+(?:\.[0-9]+)?)$")


def read_figures(path, problems):
    figures = {}
    if not path.is_file():
        problems.append(f"missing report {path}")
        return figures
    for line in path.read_text().splitlines():
        match = NUMBER.match(line.strip())
        if not match or match.group(1) not in FIGURES:
            problems.append(f"unparsed line in {path}: {line!r}")
            continue
        figures[match.group(1)] = float(match.group(2))
    for name in FIGURES:
        if name not in figures:
            problems.append(f"no {name} in {path}")
    return figures


def read_word(path, problems):
    if not path.is_file():
        problems.append(f"missing result {path}")
        return "missing"
    return path.read_text().strip() or "empty"


def flow_seconds(path, problems):
    text = read_word(path, problems)
    match = re.fullmatch(r"exit (\d+) seconds (\d+)", text)
    if not match:
        if text != "missing":
            problems.append(f"unparsed line in {path}: {text!r}")
        return None, None
    return int(match.group(1)), int(match.group(2))


def main():
    root = Path(sys.argv[1])
    units = sys.argv[2:]
    problems = []
    rows = []
    for unit in units:
        unit_problems = []
        reports = root / unit / "reports" / "ihp-sg13g2" / unit / "base"
        figures = read_figures(reports / "6_signoff.rpt", unit_problems)
        exit_code, seconds = flow_seconds(root / unit / "flow.txt", unit_problems)
        if exit_code not in (None, 0):
            unit_problems.append(f"the flow exited with {exit_code}")
        equivalence = read_word(root / unit / "equivalence.txt", unit_problems)
        if equivalence != "equivalent":
            unit_problems.append(f"equivalence: {equivalence}")
        for name in FIGURES[:4]:
            if name in figures and figures[name] < 0:
                unit_problems.append(f"{name} {figures[name]:.3f}")
        for name in ("unrouted_nets", "drc_violations"):
            if figures.get(name, 0) != 0:
                unit_problems.append(f"{name} {figures[name]:.0f}")

        def shown(name, pattern):
            return pattern.format(figures[name]) if name in figures else "-"

        rows.append([unit, shown("cells", "{:.0f}"), shown("area_um2", "{:.0f}")]
                    + [shown(name, "{:.3f}") for name in FIGURES[:4]]
                    + [shown("unrouted_nets", "{:.0f}"), shown("drc_violations", "{:.0f}"),
                       equivalence, "-" if seconds is None else str(seconds),
                       "pass" if not unit_problems else "FAIL"])
        problems += [f"{unit}: {problem}" for problem in unit_problems]

    for test in ("gate_level_test", "reset_from_x"):
        result = read_word(root / "gate_level" / f"{test}.txt", problems)
        rows.append([test] + [""] * 10 + [result])
        if result != "pass":
            problems.append(f"{test}: {result}")

    header = ["unit", "cells", "area um2", "setup slow", "hold slow", "setup fast", "hold fast",
              "unrouted", "DRC", "equivalence", "flow s", "result"]
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    for problem in problems:
        print(f"FAIL {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())

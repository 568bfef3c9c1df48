#!/usr/bin/env python3
"""Print the closing line of a test run from the result files and the known-issue list.

Each test leaves build/results/NAME.pass or NAME.fail. A test named in dv/known_issues.txt may fail
without failing the run; every other failure, and every expected test without a result, fails it.
"""
import sys
from pathlib import Path


def main():
    results = Path(sys.argv[1])
    expected = sys.argv[2].split()
    known = {}
    for line in Path(sys.argv[3]).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    passed, failed, known_failed, missing = [], [], [], []
    for name in expected:
        if (results / f"{name}.pass").exists():
            passed.append(name)
        elif (results / f"{name}.fail").exists():
            (known_failed if name in known else failed).append(name)
        else:
            missing.append(name)
    for name in failed:
        print(f"FAIL {name}")
    for name in missing:
        print(f"FAIL {name} (no result)")
    for name in known_failed:
        print(f"KNOWN {name}: {known[name]}")
    for name in known:
        if name in passed:
            print(f"NOTE {name} passes and is still listed as a known issue")
    print(f"{len(passed)} passed, {len(failed) + len(missing) + len(known_failed)} failed")
    if known_failed:
        print(f"{len(known_failed)} of the failures are listed known issues")
    return 1 if failed or missing else 0


if __name__ == "__main__":
    sys.exit(main())

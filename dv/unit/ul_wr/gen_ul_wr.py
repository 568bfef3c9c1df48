#!/usr/bin/env python3
"""The writer bench draws its own stimulus from the seed; this writes the run's settings."""

import argparse
import pathlib
import random


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--events", type=int, default=400)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    settings = {
        "events": args.events,
        "ring_log2": rng.choice([2, 3, 4]),
        "out_error_pct": rng.choice([0, 2, 5]),
        "rec_error_pct": rng.choice([2, 10, 20]),
        "aborts": rng.choice([1, 2, 3]),
    }
    path = pathlib.Path(args.out) / "items.txt"
    path.write_text(" ".join(str(settings[k]) for k in
                             ("events", "ring_log2", "out_error_pct", "rec_error_pct", "aborts")) + "\n")
    print(settings)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Items for the grid reader bench and the reads, beats and read status expected of each."""

import argparse
import pathlib
import random

PAGE = 4096
BEAT = 16


def dmrs_symbol(ext_cp, slot):
    if ext_cp:
        return 8 if slot else 2
    return 10 if slot else 3


def data_symbols(ext_cp, shortened, slot):
    per_slot = 6 if ext_cp else 7
    first = slot * per_slot
    symbols = [s for s in range(first, first + per_slot) if s != dmrs_symbol(ext_cp, slot)]
    if shortened and slot:
        symbols = symbols[:-1]
    return symbols


def chunks(num_rb):
    total = 12 * num_rb
    return [min(48, total - 48 * c) for c in range((total + 47) // 48)]


def read_order(item):
    """Reads of one item as (address, beats, pass, pass end, item end) before the page split."""
    lengths = chunks(item["num_rb"])
    count = len(lengths)
    base = item["grid"] + BEAT * 12 * item["first_rb"]
    dmrs_row = base + dmrs_symbol(item["ext_cp"], item["slot"]) * item["stride"]
    symbols = data_symbols(item["ext_cp"], item["shortened"], item["slot"])

    def dmrs(c, pas):
        return (dmrs_row + BEAT * 48 * c, lengths[c], pas, c == count - 1, False)

    reads = []
    for pas in (1, 2):
        reads += [dmrs(c, pas) for c in range(count)]
    reads += [dmrs(c, 3) for c in range(min(2, count))]
    for c in range(count):
        if c + 2 < count:
            reads.append(dmrs(c + 2, 3))
        for j, s in enumerate(symbols):
            end = c == count - 1 and j == len(symbols) - 1
            reads.append((item["grid"] + s * item["stride"] + BEAT * (12 * item["first_rb"] + 48 * c),
                          lengths[c], 0, end, end))
    return reads


def split(addr, beats):
    pieces = []
    while beats:
        room = (PAGE - addr % PAGE) // BEAT
        take = min(room, beats)
        pieces.append((addr, take))
        addr += take * BEAT
        beats -= take
    return pieces


def random_item(rng, index):
    num_rb = rng.choice([1, 2, 3, 4, 5, 7, 12, 16, 24, 50, 99, 100, rng.randint(1, 100)])
    first_rb = rng.randint(0, 100 - num_rb)
    grid = rng.randrange(0, 1 << 36, PAGE) + rng.choice([0, PAGE - 16, PAGE - 192 * 2, rng.randrange(0, PAGE, 16)])
    stride = 19200 + 16 * rng.randint(0, 400)
    return {
        "cell": rng.randint(0, 1),
        "grid": grid,
        "stride": stride,
        "ext_cp": rng.random() < 0.3,
        "shortened": rng.random() < 0.3,
        "slot": index % 2,
        "first_rb": first_rb,
        "num_rb": num_rb,
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--items", type=int, default=40)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    out = pathlib.Path(args.out)

    items = [random_item(rng, i) for i in range(args.items)]
    item_lines = []
    read_lines = []
    beat_lines = []
    error_lines = []
    for index, item in enumerate(items):
        reads = read_order(item)
        error_beat = None
        if rng.random() < 0.25:
            pick = rng.choice(reads)
            error_beat = pick[0] + BEAT * rng.randrange(pick[1])
        item_lines.append(" ".join(str(int(v)) for v in (
            item["cell"], item["grid"], item["stride"], item["ext_cp"], item["shortened"],
            item["slot"], item["first_rb"], item["num_rb"])))
        for addr, beats, pas, pass_end, item_end in reads:
            for piece_addr, piece_beats in split(addr, beats):
                read_lines.append(f"{index} {piece_addr} {piece_beats}")
            for b in range(beats):
                last = pass_end and b == beats - 1
                beat_lines.append(f"{index} {addr + BEAT * b} {pas} {int(last)}")
        error = error_beat is not None
        error_lines.append(f"{index} {error_beat if error else 0} {int(error)}")

    (out / "items.txt").write_text(f"{len(items)}\n" + "\n".join(item_lines) + "\n")
    (out / "reads.txt").write_text(f"{len(read_lines)}\n" + "\n".join(read_lines) + "\n")
    (out / "beats.txt").write_text(f"{len(beat_lines)}\n" + "\n".join(beat_lines) + "\n")
    (out / "errors.txt").write_text("\n".join(error_lines) + "\n")
    print(f"{len(items)} items, {len(read_lines)} reads, {len(beat_lines)} beats")


if __name__ == "__main__":
    main()

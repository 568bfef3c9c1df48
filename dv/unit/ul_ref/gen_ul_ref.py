#!/usr/bin/env python3
"""Write the reference generator bench's items and expected values.

For every item the expected value of subcarrier k is computed twice: with the
index arithmetic and sine table of the reference generator specification (the
bench compares it bit for bit), and as 16384 times the base sequence formula of
TS 36.211 section 5.5.1 in floating point (the bench allows 14 LSB per part).
"""

import argparse
import cmath
import math
import pathlib
import random


def round_half_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


SINE = [round_half_away(16384 * math.sin(math.pi * i / 2048)) for i in range(1025)]


def fold(index):
    if index < 1024:
        return SINE[index]
    if index < 2048:
        return SINE[2048 - index]
    if index < 3072:
        return -SINE[index - 2048]
    return -SINE[4096 - index]


def is_prime(value):
    return value > 1 and all(value % d for d in range(2, int(value**0.5) + 1))


def specified(num_rb, root, nzc, phase_list):
    values = []
    recip = (1 << 28) // nzc if num_rb >= 3 else 0
    residue = step = 0
    m = 0
    for k in range(12 * num_rb):
        if num_rb <= 2:
            index = (512 * (2 * ((phase_list >> (2 * k)) & 3) - 3)) % 4096
        else:
            # residue recursion: p(m) = q m (m + 1) / 2 mod nzc with its first difference
            if k == 0 or m == nzc:
                m, residue, step = 0, 0, root
            fraction = (residue * recip) >> 12
            index = (4096 - ((fraction + 8) >> 4)) % 4096
            residue = (residue + step) % nzc
            step = (step + root) % nzc
            m += 1
        values.append((fold((index + 1024) % 4096), fold(index)))
    return values


def formula(num_rb, root, nzc, phase_list):
    out = []
    for k in range(12 * num_rb):
        if num_rb <= 2:
            value = cmath.exp(1j * math.pi / 4 * (2 * ((phase_list >> (2 * k)) & 3) - 3))
        else:
            m = k % nzc
            value = cmath.exp(-1j * math.pi * root * m * (m + 1) / nzc)
        out.append((round(16384 * value.real), round(16384 * value.imag)))
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    out = pathlib.Path(args.out)
    sizes = [1, 2, 3, 4, 5, 100, 99, 3, 1, 2, 100] + [rng.randrange(1, 101) for _ in range(25)] + [100, 50, 20]
    items = []
    lines = []
    worst = 0
    for number, num_rb in enumerate(sizes):
        size = 12 * num_rb
        primes = [p for p in range(3, size) if is_prime(p)]
        nzc = max(primes) if number % 3 else rng.choice(primes[-4:]) if num_rb >= 3 else 0
        if num_rb <= 2:
            nzc = rng.randrange(0, 2048)
        root = rng.choice((1, nzc - 1, rng.randrange(1, nzc))) if num_rb >= 3 else rng.randrange(2048)
        phase_list = rng.getrandbits(48)
        cell = rng.getrandbits(1)
        pressure = rng.choice((0, 1, 2))
        if number >= len(sizes) - 3:
            cell = 0 if number == len(sizes) - 1 else 1
            pressure = 0
        items.append(f"{cell} {num_rb} {root} {nzc} {phase_list:012x} {pressure}")
        exact = specified(num_rb, root, nzc, phase_list)
        ideal = formula(num_rb, root, nzc, phase_list)
        for (i, q), (fi, fq) in zip(exact, ideal):
            worst = max(worst, abs(i - fi), abs(q - fq))
            lines.append(f"{((q & 0xFFFF) << 16) | (i & 0xFFFF):08x} {((fq & 0xFFFF) << 16) | (fi & 0xFFFF):08x}")
    # the bench aborts cell 1 in the first pass of the third item from the end
    print(f"{len(items)} items, {len(lines)} values, largest difference to the formula {worst} LSB")
    if worst > 14:
        raise SystemExit("specified arithmetic outside 14 LSB of the formula")
    (out / "items.txt").write_text(f"{len(items)}\n" + "\n".join(items) + "\n")
    (out / "bins.hex").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()

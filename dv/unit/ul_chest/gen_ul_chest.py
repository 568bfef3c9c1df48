#!/usr/bin/env python3
"""Write the channel estimator bench's items, DMRS beats and expected outputs.

Every item is a grid of one slot's DMRS with several layers, each a flat channel
with its own delay, phase per antenna and amplitude, optional noise, quantized to
16 bits. The expected slope, est and chan beats come from chest_model.py. The
script also prints, per item, the estimate's error against the true channel at
the group centres with the slope put back, relative to each layer's power.
"""

import argparse
import cmath
import math
import pathlib
import random
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import chest_model  # noqa: E402

SUBCARRIER_HZ = 15e3
NZC_BY_RB = {}


def largest_prime_below(limit):
    for candidate in range(limit - 1, 1, -1):
        if all(candidate % d for d in range(2, int(candidate**0.5) + 1)):
            return candidate
    raise ValueError(limit)


def exact_reference(num_rb, root, nzc, phase_list):
    size = 12 * num_rb
    if num_rb <= 2:
        return [cmath.exp(1j * math.pi / 4 * (2 * ((phase_list >> (2 * k)) & 3) - 3)) for k in range(size)]
    return [cmath.exp(-1j * math.pi * root * (k % nzc) * (k % nzc + 1) / nzc) for k in range(size)]


def quantize(value):
    return max(-32768, min(32767, int(round(value))))


def make_item(rng, case):
    num_rb = case["num_rb"]
    layers = case["layers"]
    spacing = case["spacing"]
    size = 12 * num_rb
    nzc = largest_prime_below(size) if num_rb >= 3 else 0
    root = rng.randrange(1, nzc) if num_rb >= 3 else 0
    phase_list = rng.getrandbits(48)
    step = 12 // spacing
    shifts = case.get("shift")
    if shifts is None:
        base = rng.randrange(12)
        order = rng.sample(range(spacing), layers)
        shifts = [(base + o * step) % 12 for o in order]
    shifts = list(shifts) + [rng.randrange(12) for _ in range(4 - len(shifts))]
    occ = case.get("occ", rng.getrandbits(4) if layers > 1 else 0) & ((1 << layers) - 1)
    item = {
        "cell": case.get("cell", rng.getrandbits(1)),
        "num_rb": num_rb,
        "layers": layers,
        "spacing": spacing,
        "smooth": case["smooth"],
        "occ_neg": occ | (rng.getrandbits(4) << layers & 0xF),
        "shift": shifts,
        "noise_floor": case.get("floor", 0),
        "root": root,
        "nzc": nzc,
        "phase_list": phase_list,
    }
    # occ bits of unused layers are random to show that they are ignored
    item["occ_neg"] &= 0xF
    delays = case.get("delay", [rng.uniform(-0.5e-6, 0.5e-6) for _ in range(layers)])
    amplitudes = case.get("amplitude", [rng.uniform(300, 3000) for _ in range(layers)])
    phases = [[rng.uniform(0, 2 * math.pi) for _ in range(4)] for _ in range(layers)]
    noise = case.get("noise", 0.0)
    exact = exact_reference(num_rb, root, nzc, phase_list)
    truth = [[[amplitudes[l] * cmath.exp(1j * (phases[l][a] - 2 * math.pi * SUBCARRIER_HZ * k * delays[l]))
               for k in range(size)] for a in range(4)] for l in range(layers)]
    dmrs = []
    for k in range(size):
        row = []
        for a in range(4):
            total = 0j
            for l in range(layers):
                sign = -1 if (occ >> l) & 1 else 1
                total += truth[l][a][k] * sign * cmath.exp(1j * 2 * math.pi * shifts[l] * k / 12) * exact[k]
            if noise:
                total += complex(rng.gauss(0, noise / math.sqrt(2)), rng.gauss(0, noise / math.sqrt(2)))
            row.append((quantize(total.real), quantize(total.imag)))
        dmrs.append(row)
    return item, dmrs, truth


def truth_error(item, result, truth):
    """Estimate error at the group centres, slope put back, per layer in dB. The slope beat is the turn
    that takes the slope off the data, so the channel carries its conjugate."""
    spacing = item["spacing"]
    centre = chest_model.SPACING_CONSTANTS[spacing][0]
    scale = result["scale"]
    errors = []
    for l in range(item["layers"]):
        start = result["slope"]["start"][l]
        step = result["slope"]["step"][l]
        err = ref = 0.0
        for g, beat in enumerate(result["chan"]):
            k = g * spacing + centre
            turn = cmath.exp(-2j * math.pi * (start + k * step) / 2**24)
            for a in range(4):
                value = complex(*beat["chan"][a][l]) * 2.0**scale * turn
                err += abs(value - truth[l][a][k]) ** 2
                ref += abs(truth[l][a][k]) ** 2
        errors.append(10 * math.log10(max(err, 1e-30) / ref))
    return errors


def cases(rng):
    out = []
    # noiseless pure delays at every spacing: the slope's reference point
    for spacing in (1, 2, 3, 4, 6):
        for layers in sorted({1, min(spacing, 2), spacing if spacing <= 4 else 4}):
            out.append({"num_rb": 16, "layers": layers, "spacing": spacing, "smooth": 15,
                        "delay": [0.5e-6 * (1 if l % 2 == 0 else -0.6) for l in range(layers)],
                        "amplitude": [2000] * layers, "name": f"delay G{spacing} L{layers}"})
    # four layers with OCC at a common 0.5 us, shifts 0, 6, 3, 9
    out.append({"num_rb": 24, "layers": 4, "spacing": 4, "smooth": 7, "shift": [0, 6, 3, 9], "occ": 0b1010,
                "delay": [0.5e-6] * 4, "amplitude": [1500] * 4, "name": "four layers OCC"})
    # two UEs 20 dB apart, shifts 0 and 3, G = 4
    out.append({"num_rb": 24, "layers": 2, "spacing": 4, "smooth": 9, "shift": [0, 3], "occ": 0,
                "delay": [0.5e-6, 0.0], "amplitude": [3000, 300], "name": "two UEs 20 dB apart"})
    # shortest and longest windows, small allocations and phase lists, edges
    for smooth in (3, 15):
        for num_rb, spacing, layers in ((1, 1, 1), (1, 6, 4), (2, 3, 3), (3, 2, 2), (5, 6, 2), (4, 4, 4)):
            out.append({"num_rb": num_rb, "layers": layers, "spacing": spacing, "smooth": smooth,
                        "noise": 30.0, "name": f"small N{num_rb} G{spacing} S{smooth}"})
    # noisy items with a floor, full band
    out.append({"num_rb": 100, "layers": 4, "spacing": 6, "smooth": 11, "noise": 200.0, "name": "full band L4 G6"})
    out.append({"num_rb": 100, "layers": 1, "spacing": 1, "smooth": 5, "noise": 50.0, "name": "full band L1 G1"})
    out.append({"num_rb": 8, "layers": 2, "spacing": 2, "smooth": 5, "noise": 5.0, "floor": 1 << 20,
                "name": "floor above noise"})
    out.append({"num_rb": 6, "layers": 1, "spacing": 3, "smooth": 7, "noise": 0.0, "amplitude": [0.0],
                "name": "no UE transmitting"})
    out.append({"num_rb": 12, "layers": 2, "spacing": 2, "smooth": 13, "noise": 9000.0,
                "amplitude": [20000, 12000], "name": "strong input"})
    for index in range(rng.randrange(6, 10)):
        spacing = rng.choice((1, 2, 3, 4, 6))
        out.append({"num_rb": rng.randrange(1, 40), "layers": rng.randrange(1, min(spacing, 4) + 1),
                    "spacing": spacing, "smooth": rng.choice(range(3, 16, 2)),
                    "noise": rng.choice((0.0, 10.0, 100.0, 1000.0)), "name": f"random {index}"})
    # the bench aborts cell 1 in the second pass of the third item from the end, while the next
    # item of cell 1 waits; the last item, of cell 0, must come out unchanged
    out.append({"num_rb": 24, "layers": 2, "spacing": 2, "smooth": 5, "noise": 20.0, "cell": 1, "name": "aborted"})
    out.append({"num_rb": 8, "layers": 1, "spacing": 1, "smooth": 3, "noise": 20.0, "cell": 1,
                "name": "dropped from the queue"})
    out.append({"num_rb": 12, "layers": 3, "spacing": 3, "smooth": 7, "noise": 20.0, "cell": 0,
                "name": "after the abort"})
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    out = pathlib.Path(args.out)
    items = []
    beats = []
    expect = []
    for number, case in enumerate(cases(rng)):
        item, dmrs, truth = make_item(rng, case)
        ref = chest_model.reference(item["num_rb"], item["root"], item["nzc"], item["phase_list"])
        result = chest_model.estimate(item, dmrs, ref)
        pressure = 0 if case["name"] in ("aborted", "dropped from the queue", "after the abort") else \
            rng.choice((0, 0, 1, 2))
        items.append(" ".join(str(v) for v in (
            item["cell"], item["num_rb"], item["layers"], item["spacing"], item["smooth"], item["occ_neg"],
            *item["shift"], item["noise_floor"], pressure)))
        for k in range(12 * item["num_rb"]):
            word = 0
            for a in range(4):
                i, q = dmrs[k][a]
                word |= ((i & 0xFFFF) | ((q & 0xFFFF) << 16)) << (32 * a)
            r_i, r_q = ref[k]
            beats.append(f"{word:032x} {((r_q & 0xFFFF) << 16) | (r_i & 0xFFFF):08x}")
        slope = result["slope"]
        expect.append(" ".join(f"{v & 0xFFFFFF:06x}" for v in slope["start"] + slope["step"]))
        est = result["est"]
        expect.append(" ".join([f"{est['noise']:08x}"] + [f"{v:08x}" for v in est["power"]] +
                               [f"{v & 0xFFFF:04x}" for v in est["offset"]]))
        for beat in result["chan"]:
            values = []
            for a in range(4):
                for l in range(4):
                    i, q = beat["chan"][a][l]
                    values.append(f"{((q & 0xFFFF) << 16) | (i & 0xFFFF):08x}")
            expect.append(" ".join([f"{result['sigma']:06x}", f"{result['scale'] & 0x3F:02x}",
                                    str(int(beat["first"])), str(int(beat["last"]))] + values))
        errors = truth_error(item, result, truth) if case.get("noise", 0.0) == 0.0 and \
            case.get("amplitude", [1])[0] else []
        print(f"item {number} ({case['name']}): N {item['num_rb']} L {item['layers']} G {item['spacing']} "
              f"S {item['smooth']} scale {result['scale']} noise {est['noise']} "
              f"error to true channel {' '.join(f'{e:.1f}' for e in errors) or '-'} dB")
    (out / "items.txt").write_text(f"{len(items)}\n" + "\n".join(items) + "\n")
    (out / "bins.hex").write_text("\n".join(beats) + "\n")
    (out / "expect.txt").write_text("\n".join(expect) + "\n")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Floating-point PRACH receiver: python3 dv/model/ykp_float.py CASE.json [--lanes DIR]."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ykp_common as common  # noqa: E402

# reset value of the window guard, in points
WINDOW_GUARD = 2
ENVELOPE = {}


def envelope(nzc, m):
    if (nzc, m) not in ENVELOPE:
        ENVELOPE[(nzc, m)] = common.sidelobe_envelope(nzc, m)
    return ENVELOPE[(nzc, m)]


def occasion_spectra(streams, cell, desc):
    """Occupied bins Y[rep][antenna][k] of the ideally decimated capture, or None if not captured."""
    seq = common.SEQ[desc["ratio"]]
    n = seq["n"]
    nzc = seq["nzc"]
    ratio = desc["ratio"]
    increment = common.signed32(desc["freq_shift"])
    offsets = np.arange(nzc) - (nzc - 1) // 2
    spectra = np.zeros((desc["repetitions"], common.NUM_ANTENNAS, nzc), dtype=np.complex128)
    for antenna in range(common.NUM_ANTENNAS):
        start = common.capture_start(streams, cell, antenna, desc)
        samples = common.stream_complex(streams, cell, antenna)
        if start is None or start + desc["repetitions"] * n > samples.size:
            return None
        block = samples[start:start + desc["repetitions"] * n]
        phase = np.arange(block.size, dtype=np.float64) * increment / 2.0**common.PHASE_BITS
        block = block * np.exp(2j * np.pi * phase)
        for rep in range(desc["repetitions"]):
            full = np.fft.fft(block[rep * n:(rep + 1) * n])
            # ideal lowpass and decimation: the M-point DFT equals the in-band N-point bins over the ratio
            spectra[rep, antenna] = full[offsets % n] / ratio
    return spectra


def root_pdp(spectra, root, nzc, m):
    """Power-delay profile summed over antennas and repetitions, with unscaled transforms."""
    reference = np.conj(common.root_spectrum_float(root, nzc))
    bins = common.subcarrier_bins(nzc, m)
    pdp = np.zeros(m)
    for rep in range(spectra.shape[0]):
        for antenna in range(spectra.shape[1]):
            grid = np.zeros(m, dtype=np.complex128)
            grid[bins] = spectra[rep, antenna] * reference
            z = np.fft.ifft(grid) * m
            pdp += np.abs(z) ** 2
    return pdp


def noise_estimate(pdp, pre_thresh):
    """Mean of the points below the pre-threshold, None when there is none."""
    level = pdp.mean() * pre_thresh
    quiet = pdp[pdp < level]
    return quiet.mean() if quiet.size else None


def window_geometry(nzc, m, ncs, root_pos):
    """Tracked windows as exact start positions in points; the same preamble limit as the detector."""
    shifts = common.shifts_per_root(nzc, ncs)
    if root_pos * shifts >= 64:
        return shifts, [], float(m)
    count = min(shifts, 64 - root_pos * shifts)
    if ncs == 0:
        return shifts, [(0.0, float(m))], float(m)
    spans = [(0.0, ncs * m / nzc)]
    for v in range(1, count):
        spans.append(((nzc - v * ncs) * m / nzc, (nzc - (v - 1) * ncs) * m / nzc))
    return shifts, spans, ncs * m / nzc


def interpolate(left, centre, right):
    """Three-point peak offset in points, limited to half a point."""
    curvature = 2.0 * centre - left - right
    delta = right - left
    if delta == 0:
        return 0.0
    if curvature <= 0:
        return 0.5 * np.sign(delta)
    return float(np.clip(0.5 * delta / curvature, -0.5, 0.5))


def detect_root(pdp, nzc, ncs, root_pos, regs, thresh_b=0.0):
    """Window detections of one root: noise and a list of (v, peak index, peak power, offset in points).

    Every window starts G points (the GUARD register) ahead of its shift position, so the search runs on the
    rotated profile and the offset drops the guard again; the guard is cut to leave every window one point
    of delay range. A weaker window peak is a sidelobe when it lies below SIDELOBE times the exact envelope
    L(d) times the peak of a neighbour window or of the strongest other window. thresh_b is in the
    units of pdp; the register THRESH_B is in fixed-point PDP units, so it is not used."""
    m = pdp.size
    guard = regs.get("GUARD", WINDOW_GUARD)
    if ncs >= 1:
        guard = min(guard, max(0, int(np.floor(ncs * m / nzc)) - 1))
    noise = noise_estimate(pdp, regs["PRE_THRESH"] / 256.0)
    if noise is None:
        return 0.0, []
    threshold_a = noise * regs["THRESH_A"] / 256.0
    sidelobe = regs["SIDELOBE"] / 256.0
    if pdp.max() < threshold_a:
        return noise, []
    shifts, spans, _ = window_geometry(nzc, m, ncs, root_pos)
    starts = [start for start, _ in spans]
    rotated = np.roll(pdp, guard)
    peaks = []
    for v, (start, end) in enumerate(spans):
        index = np.arange(int(np.ceil(start)), int(np.ceil(end)))
        best = int(index[np.argmax(rotated[index])])
        peaks.append((v, best, float(rotated[best])))

    detections = []
    for v, best, power in peaks:
        if power == 0 or power < threshold_a or power < thresh_b:
            continue
        phantom = False
        if sidelobe > 0 and len(peaks) > 1:
            limits = envelope(nzc, m)
            others = [w for w in range(len(peaks)) if w != v]
            strongest = min(others, key=lambda w: (-peaks[w][2], w))
            for other in {(v - 1) % len(peaks), (v + 1) % len(peaks), strongest}:
                _, other_best, other_power = peaks[other]
                distance = abs(best - other_best)
                distance = min(distance, m - distance)
                stronger = other_power > power or (other_power == power and other < v)
                if stronger and power < sidelobe * limits[distance] * other_power:
                    phantom = True
        if phantom:
            continue
        delta = interpolate(rotated[(best - 1) % m], rotated[best], rotated[(best + 1) % m])
        offset = max(best - starts[v] + delta - guard, 0.0)
        detections.append((v, (best - guard) % m, power, offset))
    return noise, detections


def run_occasion(streams, cell, desc):
    seq = common.SEQ[desc["ratio"]]
    spectra = occasion_spectra(streams, cell, desc)
    if spectra is None:
        return None
    shifts = common.shifts_per_root(seq["nzc"], desc["ncs"])
    results = []
    for position, root in enumerate(desc["roots"][:desc.get("root_count", len(desc["roots"]))]):
        pdp = root_pdp(spectra, root, seq["nzc"], seq["m"])
        noise, found = detect_root(pdp, seq["nzc"], desc["ncs"], position, desc["regs"])
        for v, best, power, offset in found:
            results.append({"root_pos": position, "root": root, "preamble": position * shifts + v, "index": best,
                            "power": power, "ta": offset, "noise": noise})
    return results


def run_case(case, streams):
    occasions = []
    for cell in case["cells"]:
        for index, desc in enumerate(cell["descriptors"]):
            if not common.descriptor_valid(desc):
                continue
            desc = dict(desc, regs=cell["regs"])
            occasions.append({"cell": cell["cell"], "desc": index, "detections": run_occasion(streams, cell["cell"], desc)})
    return occasions


def main(argv=None):
    parser = argparse.ArgumentParser(description="Floating-point detections of a test case.")
    parser.add_argument("case")
    parser.add_argument("--lanes", help="folder with laneL.hex; the generator is run when absent")
    args = parser.parse_args(argv)
    case = common.load_case(args.case)
    if args.lanes:
        streams = common.read_lanes(args.lanes)
    else:
        import ykp_gen

        streams, _ = ykp_gen.build_streams(case)
    for occasion in run_case(case, streams):
        print(f"cell {occasion['cell']} descriptor {occasion['desc']}")
        for found in occasion["detections"] or []:
            print(f"  preamble {found['preamble']:2d} root {found['root']} index {found['index']} "
                  f"ta {found['ta']:.3f} power {10 * np.log10(found['power']):.2f} dB "
                  f"noise {10 * np.log10(max(found['noise'], 1e-30)):.2f} dB")
    return 0


if __name__ == "__main__":
    sys.exit(main())

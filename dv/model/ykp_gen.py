#!/usr/bin/env python3
"""PRACH stimulus generator: python3 dv/model/ykp_gen.py CASE.json OUTDIR."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ykp_common as common  # noqa: E402

# cycles between the configuration writes and the start of the lanes, for the descriptor fetch
CONFIG_WAIT = 4000
WATCHDOG_MARGIN = 200000
LATENCY_BOUND = 80000


def ue_burst(ue, desc, seq, cyclic_shift, arrival, length, band_offset_hz):
    """First input sample index and samples of one UE burst arriving at fractional sample `arrival`."""
    nzc = seq["nzc"]
    n = seq["n"]
    centre = (nzc - 1) // 2
    spectrum = np.fft.fft(common.zc_shifted(desc["roots"][ue["root_pos"]], nzc, cyclic_shift))

    whole = int(np.floor(arrival))
    fraction = arrival - whole
    if fraction > 0:
        first = whole + 1
    else:
        first = whole
    offsets = np.arange(nzc) - centre
    tones = spectrum * np.exp(-2j * np.pi * offsets * fraction / n)
    grid = np.zeros(n, dtype=np.complex128)
    grid[offsets % n] = tones
    period = np.fft.ifft(grid) * (n / nzc)

    count = int(np.ceil(arrival + length)) - first
    index = np.arange(count) + (first - whole)
    tau = index - fraction
    burst = period[(index - desc["cp_length"]) % n]
    burst = burst * np.exp(2j * np.pi * band_offset_hz * (tau - desc["cp_length"]) / common.SAMPLE_RATE)
    return first, burst


def tap_gains(ue, rng):
    taps = ue.get("taps", [[0.0, 0.0]])
    powers = np.array([10.0 ** (tap[1] / 10.0) for tap in taps])
    powers = powers / powers.sum()
    fading = ue.get("fading", "static")
    gains = np.zeros((common.NUM_ANTENNAS, len(taps)), dtype=np.complex128)
    for antenna in range(common.NUM_ANTENNAS):
        for index, power in enumerate(powers):
            if fading == "rayleigh":
                value = (rng.standard_normal() + 1j * rng.standard_normal()) * np.sqrt(power / 2.0)
            else:
                value = np.sqrt(power) * np.exp(2j * np.pi * rng.random())
            gains[antenna, index] = value
    return [tap[0] for tap in taps], gains


def cell_signal(case, cell, rng, total_samples, preroll):
    """Complex baseband of the four antennas, index 0 is sample -preroll."""
    signal = np.zeros((common.NUM_ANTENNAS, total_samples), dtype=np.complex128)
    noise_power = 1.0 if case["noise"] else 0.0
    nominal = np.full(common.NUM_ANTENNAS, noise_power)

    for ue in cell["ues"]:
        desc = cell["descriptors"][ue.get("desc", 0)]
        seq = common.SEQ[desc["ratio"]]
        band_fraction = seq["nzc"] * seq["spacing"] / common.SAMPLE_RATE
        snr = np.array(ue.get("snr_db", [10.0] * 4), dtype=np.float64)
        ue_power = 10.0 ** (snr / 10.0) * band_fraction
        nominal += ue_power
        cyclic_shift = ue.get("v", 0) * desc["ncs"]
        length = desc["cp_length"] + desc["repetitions"] * seq["n"]
        start = desc["start_subframe"] * common.SUBFRAME_SAMPLES + desc["sample_offset"]
        freq_offset = ue.get("freq_offset_hz", 0.0)
        delays, gains = tap_gains(ue, rng)
        for tap, tap_delay in enumerate(delays):
            arrival = start + ue.get("delay", 0.0) + tap_delay
            first, burst = ue_burst(ue, desc, seq, cyclic_shift, arrival, length, desc["band_offset_hz"])
            absolute = first + np.arange(burst.size)
            burst = burst * np.exp(2j * np.pi * freq_offset * absolute / common.SAMPLE_RATE)
            begin = first + preroll
            end = min(begin + burst.size, total_samples)
            if begin >= total_samples or end <= 0:
                continue
            clip = max(0, -begin)
            for antenna in range(common.NUM_ANTENNAS):
                amplitude = np.sqrt(ue_power[antenna]) * gains[antenna, tap]
                signal[antenna, begin + clip:end] += amplitude * burst[clip:end - begin]

    if noise_power > 0:
        shape = (common.NUM_ANTENNAS, total_samples)
        noise = rng.standard_normal(shape) + 1j * rng.standard_normal(shape)
        signal += noise * np.sqrt(noise_power / 2.0)

    scale = case["input_rms"] / np.sqrt(max(nominal.mean(), 1e-30))
    return signal * scale


def quantize(signal):
    real = np.clip(common.round_half_away(signal.real), -32768, 32767).astype(np.int64)
    imag = np.clip(common.round_half_away(signal.imag), -32768, 32767).astype(np.int64)
    return real, imag


def build_streams(case):
    """Per cell and antenna: int16 I/Q and marker flags, one entry per beat of that antenna."""
    rng = np.random.default_rng(case["seed"])
    subframes = case["subframes"]
    samples = subframes * common.SUBFRAME_SAMPLES
    skews = {}
    for cell_index in range(common.NUM_CELLS):
        skews[cell_index] = [0, 0, 0, 0]
    for cell in case["cells"]:
        skews[cell["cell"]] = [int(value) for value in cell["skew"]]
    if "skew" in case:
        for cell_index, values in enumerate(case["skew"]):
            skews[cell_index] = [int(value) for value in values]
    max_skew = max(max(values) for values in skews.values())
    beats = samples + max_skew

    streams = {}
    by_cell = {cell["cell"]: cell for cell in case["cells"]}
    for cell_index in range(common.NUM_CELLS):
        if cell_index in by_cell:
            baseband = cell_signal(case, by_cell[cell_index], rng, samples + 2 * max_skew, max_skew)
            real, imag = quantize(baseband)
        else:
            real = np.zeros((common.NUM_ANTENNAS, samples + 2 * max_skew), dtype=np.int64)
            imag = np.zeros_like(real)
        for antenna in range(common.NUM_ANTENNAS):
            skew = skews[cell_index][antenna]
            # beat j of this antenna carries sample j - skew, stored at index j - skew + max_skew
            take = np.arange(beats) - skew + max_skew
            sample_index = np.arange(beats) - skew
            marker = (sample_index >= 0) & (sample_index < samples) & (sample_index % common.SUBFRAME_SAMPLES == 0)
            streams[(cell_index, antenna)] = (real[antenna, take], imag[antenna, take], marker, skew)
    return streams, beats


def stalled_beats(case, cell, antenna, skew, beats):
    """Beats of a stream that a stall puts on the wrong lane, so that the block drops them."""
    sample_index = np.arange(beats) - skew
    dropped = np.zeros(beats, dtype=bool)
    for stall in case.get("stalls", []):
        if stall["cell"] == cell and antenna in stall["antennas"]:
            dropped |= (sample_index >= stall["from"]) & (sample_index < stall["to"])
    return dropped


def lane_words(case, streams, beats, lane):
    cell = lane // 2
    pair = 2 * (lane % 2)
    words = np.zeros(2 * beats, dtype=np.uint64)
    for member in range(2):
        antenna = pair + member
        real, imag, marker, skew = streams[(cell, antenna)]
        data = (real.astype(np.uint64) & np.uint64(0xFFFF)) | ((imag.astype(np.uint64) & np.uint64(0xFFFF)) << np.uint64(16))
        tuser = (marker.astype(np.uint64) << np.uint64(3)) | np.uint64((cell << 2) | antenna)
        # a dropped beat names the other cell
        tuser ^= stalled_beats(case, cell, antenna, skew, beats).astype(np.uint64) << np.uint64(2)
        words[member::2] = (tuser << np.uint64(32)) | data
    return words


def write_lanes(outdir, case, streams, beats):
    for lane in range(common.NUM_LANES):
        words = lane_words(case, streams, beats, lane)
        text = "\n".join(f"{int(word):09x}" for word in words)
        with open(os.path.join(outdir, f"lane{lane}.hex"), "w") as handle:
            handle.write(text + "\n")


def write_memory(outdir, case):
    lines = []
    for cell in case["cells"]:
        size = 1 << min(cell["dring_log2"], 12)
        for index, desc in enumerate(cell["descriptors"]):
            words = desc["raw_words"] if "raw_words" in desc else common.pack_descriptor(desc)
            base = cell["dring_base"] + 256 * (index % size)
            for offset, word in enumerate(words):
                lines.append(f"{base + 8 * offset:010x} {common.to_int(word) & (2**64 - 1):016x}")
    with open(os.path.join(outdir, "mem.hex"), "w") as handle:
        handle.write("\n".join(lines) + ("\n" if lines else ""))


def apb_script(case):
    lines = [f"R {common.REG_ID:03x} {common.ID_VALUE:08x} ffffffff"]
    for cell in case["cells"]:
        base = common.CELL_BASE[cell["cell"]]

        def write(name, value, base=base):
            lines.append(f"W {base + common.REG[name]:03x} {value & 0xFFFFFFFF:08x}")

        write("DRING_BASE_LO", cell["dring_base"] & 0xFFFFFF00)
        write("DRING_BASE_HI", (cell["dring_base"] >> 32) & 0xFF)
        write("DRING_LOG2", cell["dring_log2"])
        write("RRING_BASE_LO", cell["rring_base"] & 0xFFFFFFE0)
        write("RRING_BASE_HI", (cell["rring_base"] >> 32) & 0xFF)
        write("RRING_LOG2", cell["rring_log2"])
        for name in ("THRESH_A", "THRESH_B", "SIDELOBE", "PRE_THRESH", "BUDGET", "WEIGHT"):
            write(name, cell["regs"][name])
        if cell["regs"]["GUARD"] != common.REG_RESET["GUARD"]:
            write("GUARD", cell["regs"]["GUARD"])
        if "IRQ_ENABLE" in cell["regs"]:
            write("IRQ_ENABLE", cell["regs"]["IRQ_ENABLE"])
        write("DRING_PROD", len(cell["descriptors"]))
        if cell["enable"]:
            write("CTRL", 1)
    lines.append(f"WAIT {CONFIG_WAIT}")
    lines.append("STREAM")
    lines.extend(case.get("apb_after_stream", []))
    return lines


def write_text(path, lines):
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def random_case(seed):
    """A random one-cell occasion as the accuracy comparison draws them, as a JSON object."""
    import ykp_accuracy

    rng = np.random.default_rng(seed)
    return ykp_accuracy.random_occasion(rng, rng.random() < 0.1)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write lane, memory, host and expected files for a test case.")
    parser.add_argument("case", help="test case; with --random, the JSON file to write")
    parser.add_argument("outdir", nargs="?")
    parser.add_argument("--no-expected", action="store_true", help="skip the fixed-point model")
    parser.add_argument("--random", type=int, metavar="SEED", help="write a random test case file and stop")
    args = parser.parse_args(argv)
    if args.random is not None:
        import json

        with open(args.case, "w") as handle:
            json.dump(random_case(args.random), handle, indent=1)
        return 0
    if args.outdir is None:
        parser.error("OUTDIR is needed")

    case = common.load_case(args.case)
    os.makedirs(args.outdir, exist_ok=True)
    streams, beats = build_streams(case)
    write_lanes(args.outdir, case, streams, beats)
    write_memory(args.outdir, case)
    write_text(os.path.join(args.outdir, "apb.txt"), apb_script(case))
    lane_beats = 2 * beats
    run = [f"CYCLES {common.stream_cycles(lane_beats) + WATCHDOG_MARGIN}", f"LATENCY_BOUND {LATENCY_BOUND}"]
    # records of different occasions of a cell may interleave
    if case.get("order") == "free":
        run.append("ORDER FREE")
    run.extend(case.get("run_lines", []))
    write_text(os.path.join(args.outdir, "run.txt"), run)

    if not args.no_expected:
        import ykp_model

        # with stalls the model reads the lanes back, so that it sees the beats the block drops
        if case.get("stalls"):
            streams = common.read_lanes(args.outdir)
        records = ykp_model.run_case(case, streams)
        write_text(os.path.join(args.outdir, "expected.txt"), ykp_model.format_records(records))
    return 0


if __name__ == "__main__":
    sys.exit(main())

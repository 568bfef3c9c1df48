#!/usr/bin/env python3
"""Transaction-level fixed-point model: python3 dv/model/ykp_model.py CASE.json LANEDIR [-o expected.txt]."""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ykp_common as common  # noqa: E402
import ykp_fixed as fixed  # noqa: E402
import ykp_records as records  # noqa: E402

# time stamps, in antenna-0 input samples, of events before the lanes start
BEFORE_STREAM = -(1 << 40)
# order key for descriptor error records relative to occasion records at equal times
ORDER_ERROR = 0
ORDER_OCCASION = 1


# a marker of another antenna belongs to the antenna-0 marker within this many of its beats
MARKER_SKEW = 64


def capture_timeline(streams, cell, desc):
    """Lane positions of an occasion's start marker and capture end, and whether the capture completes.

    The capture of antenna a runs from its marker matched to the antenna-0 marker of the start subframe
    until its sample p0 + E. It is closed at its deadline, one subframe after the expected end, when a
    stream has not started or has not delivered that sample by then."""
    fe = fixed.FE[desc["ratio"]]
    s0 = desc["sample_offset"] + desc["cp_length"]
    p0 = max(s0 - fe["lead"], 0)
    span = fe["span"][desc["repetitions"]]
    markers = common.marker_positions(streams, cell, 0)
    if desc["start_subframe"] >= markers.size:
        return None
    start = int(common.beat_positions(streams, cell, 0)[markers[desc["start_subframe"]]])
    deadline = start + 2 * (p0 + span + common.SUBFRAME_SAMPLES)
    finish = start
    complete = True
    markers_used = []
    for antenna in range(common.NUM_ANTENNAS):
        positions = common.beat_positions(streams, cell, antenna)
        own = common.marker_positions(streams, cell, antenna)
        near = [index for index in own if abs(int(positions[index]) - start) <= 2 * MARKER_SKEW + 1]
        if not near or near[0] + p0 + span >= positions.size:
            complete = False
            continue
        markers_used.append(int(near[0]))
        last = int(positions[near[0] + p0 + span])
        if last > deadline:
            complete = False
        finish = max(finish, last)
    return {"start": start, "deadline": deadline, "end": finish if complete else deadline, "complete": complete,
            "markers": markers_used}


def capture_occasion(streams, cell, desc):
    """Front end and forward FFT of every antenna and repetition: spectra, exponents, peaks."""
    log2m = desc["fft_log2"]
    reps = desc["repetitions"]
    spectra = [[None] * common.NUM_ANTENNAS for _ in range(reps)]
    exponents = [[0] * common.NUM_ANTENNAS for _ in range(reps)]
    peaks = [[0] * common.NUM_ANTENNAS for _ in range(reps)]
    timeline = capture_timeline(streams, cell, desc)
    if timeline is None or not timeline["complete"]:
        return None
    for antenna, start in enumerate(timeline["markers"]):
        real, imag, _, _ = streams[(cell, antenna)]
        blocks = fixed.front_end_capture(real, imag, start, desc)
        if blocks is None:
            return None
        for rep, (block_real, block_imag, peak) in enumerate(blocks):
            s_re, s_im, exponent = fixed.fft_forward(block_real, block_imag, peak, log2m)
            spectra[rep][antenna] = (s_re, s_im)
            exponents[rep][antenna] = exponent
            peaks[rep][antenna] = peak
    return spectra, exponents, peaks


def fft_saturations(streams, cell, desc):
    """Antenna blocks of a captured occasion whose forward transform saturates a value."""
    timeline = capture_timeline(streams, cell, desc)
    if timeline is None or not timeline["complete"]:
        return 0
    count = 0
    for antenna, start in enumerate(timeline["markers"]):
        real, imag, _, _ = streams[(cell, antenna)]
        for block_real, block_imag, peak in fixed.front_end_capture(real, imag, start, desc):
            count += int(bool(fixed.fft_block(block_real, block_imag, desc["fft_log2"], peak)["saturated"]))
    return count


def process_occasion(streams, cell, desc, regs, trace=None):
    """Records of one captured occasion as (rec_type, payload words) in production order."""
    captured = capture_occasion(streams, cell, desc)
    if captured is None:
        # the stream ended before the capture: closed at its deadline
        return [records.summary(common.STATUS_INCOMPLETE, 0, 0, 0, 0)]
    spectra, exponents, peaks = captured
    nzc = 839 if desc["fft_log2"] == 10 else 139
    roots = desc["roots"][:desc.get("root_count", len(desc["roots"]))]
    out = []
    detections = 0
    largest_noise = 0
    last_exponent = 0
    for position, root in enumerate(roots):
        root = root & 0x3FF
        pdp, total, e_max = fixed.correlate_root(spectra, exponents, root, desc["fft_log2"])
        noise, found = fixed.detect_root(pdp, total, e_max, position, nzc, desc["ncs"], regs)
        if trace is not None:
            trace.append({"root": root, "pdp": pdp, "total": total, "e_max": e_max, "noise": noise,
                          "found": found, "exponents": exponents, "peaks": peaks})
        for hit in found:
            out.append(records.detection(hit["preamble"], position, root, hit["ta"], hit["peak"], e_max, noise))
        detections += len(found)
        largest_noise = max(largest_noise, noise)
        last_exponent = e_max
    out.append(records.summary(common.STATUS_OK, len(roots), detections, largest_noise, last_exponent))
    return out


def processing_samples(desc):
    """Input samples from the capture end to the occasion's records, with the other cell idle: the first
    transform, every IFFT of the occasion and the detection of each root."""
    seq = common.SEQ[desc["ratio"]]
    roots = desc.get("root_count", len(desc["roots"]))
    cycles = 5200 + roots * common.NUM_ANTENNAS * desc["repetitions"] * seq["m"] // 2 + 700 * roots
    return cycles * common.SAMPLE_RATE / 80e6


def occasion_end_time(desc):
    """Input-sample time at which the occasion's records appear, for ordering against error records."""
    seq = common.SEQ[desc["ratio"]]
    capture_end = desc["start_subframe"] * common.SUBFRAME_SAMPLES + desc["sample_offset"] + desc["cp_length"] + \
        desc["repetitions"] * seq["n"]
    return capture_end + processing_samples(desc)


def cell_aborts(case, cell):
    """Aborts of the cell as (lane position, descriptors fetched before it), in time order.

    An abort is given by the bench cycle, counted from the start of the lanes, at which its write is
    made, and by the number of descriptors that software had handed to the cell by then."""
    found = []
    for abort in case.get("aborts", []):
        if abort["cell"] == cell["cell"]:
            found.append((abort["cycle"] * 96 / 125, abort["fetched"]))
    return sorted(found)


def cell_records(case, cell, streams, trace=None):
    """Records of one cell as (time, order, subframe, tag, rec_type, payload) before numbering.

    An occasion whose start marker arrives while the previous capture of the cell is still open is not
    captured, and its incomplete summary comes at its own deadline. The cell times two such occasions at
    a time, and one refused while both are timed is reported at its start marker. An abort ends every
    occasion that was armed and not yet reported with an aborted summary, and drops a descriptor not yet
    armed.
    Times are in input samples."""
    events = []
    previous_start = None
    armed_start_time = BEFORE_STREAM
    fetch_time = BEFORE_STREAM
    open_until = BEFORE_STREAM
    armed_at = BEFORE_STREAM
    timed_until = []
    aborts = cell_aborts(case, cell)
    for index, desc in enumerate(cell["descriptors"]):
        words = desc["raw_words"] if "raw_words" in desc else common.pack_descriptor(desc)
        word0 = common.to_int(words[0])
        word1 = common.to_int(words[1])
        subframe = word0 & 0xFFFF
        tag = (word1 >> 56) & 0xFF
        abort = next((entry for entry in aborts if index < entry[1]), None)
        earlier = [entry for entry in aborts if entry[1] == index]
        if earlier:
            # the cell is enabled again after the abort and arms its next descriptor at once, against the
            # subframe count of that time
            armed_at = earlier[-1][0]
            count_then = int(earlier[-1][0] / 2) // common.SUBFRAME_SAMPLES
            previous_start = count_then if previous_start is None else max(previous_start, count_then)
        if "raw_words" in desc or not common.descriptor_valid(desc):
            events.append((fetch_time, ORDER_ERROR, index, subframe, tag, records.desc_error(1, index, word0, word1)))
            continue
        if abort is not None and armed_at > abort[0]:
            continue
        # assumption: a valid descriptor is taken for capture when the previous occasion starts its capture
        taken_at = armed_start_time
        count = 0xFFFF if previous_start is None else previous_start
        lead = (subframe - count) & 0xFFFF
        if lead == 0 or lead >= 0x8000:
            events.append((taken_at, ORDER_ERROR, index, subframe, tag, records.desc_error(2, index, word0, word1)))
            fetch_time = taken_at
            continue
        fetch_time = taken_at
        timeline = capture_timeline(streams, cell["cell"], desc)
        if abort is not None and (timeline is None or timeline["start"] > abort[0]):
            # armed, never started; the descriptor behind it stays in the shadow and is dropped
            events.append((abort[0] / 2, ORDER_OCCASION, index, subframe, tag,
                           records.summary(common.STATUS_ABORTED, 0, 0, 0, 0)))
            armed_at = float("inf")
            continue
        previous_start = subframe
        armed_start_time = subframe * common.SUBFRAME_SAMPLES
        if timeline is not None:
            armed_at = max(armed_at, timeline["start"])
        if timeline is not None and timeline["start"] < open_until:
            refused_end = timeline["deadline"]
            if sum(1 for until in timed_until if until > timeline["start"]) >= 2:
                refused_end = timeline["start"]
            if abort is not None and refused_end > abort[0]:
                refused_end = abort[0]
                summary = records.summary(common.STATUS_ABORTED, 0, 0, 0, 0)
            else:
                summary = records.summary(common.STATUS_INCOMPLETE, 0, 0, 0, 0)
            if refused_end > timeline["start"]:
                timed_until.append(refused_end)
            events.append((refused_end / 2, ORDER_OCCASION, index, subframe, tag, summary))
            continue
        if timeline is None:
            end = occasion_end_time(desc)
            capture_end = None
        elif timeline["complete"]:
            capture_end = timeline["end"]
            end = timeline["end"] / 2 + processing_samples(desc)
        else:
            capture_end = timeline["deadline"]
            end = timeline["deadline"] / 2
        if abort is not None and end > abort[0] / 2:
            if capture_end is not None:
                open_until = min(capture_end, abort[0])
            events.append((abort[0] / 2, ORDER_OCCASION, index, subframe, tag,
                           records.summary(common.STATUS_ABORTED, 0, 0, 0, 0)))
            continue
        if capture_end is not None:
            open_until = capture_end
        produced = process_occasion(streams, cell["cell"], desc, cell["regs"], trace)
        for rec_type, payload in produced:
            events.append((end, ORDER_OCCASION, index, subframe, tag, (rec_type, payload)))
    events.sort(key=lambda event: (event[0], event[1], event[2]))
    return events


def run_case(case, streams, trace=None):
    """Expected records of every cell, in the order each cell writes them."""
    out = []
    for cell in case["cells"]:
        if not cell["enable"]:
            continue
        ring_size = 1 << min(cell["rring_log2"], 12)
        sequence = 0
        overflow = 0
        kept = 0
        for _, _, _, subframe, tag, (rec_type, payload) in cell_records(case, cell, streams, trace):
            if kept >= ring_size and not cell.get("ring_drained", False):
                # unless the case says that software drains the ring, records past its size are dropped
                overflow = 1
                sequence += 1
                continue
            header = records.word0(rec_type, cell["cell"], sequence, subframe, tag, overflow)
            words = [header] + list(payload)
            out.append({"cell": cell["cell"], "words": words, "mask": records.mask_for(rec_type)})
            sequence += 1
            overflow = 0
            kept += 1
    return out


def format_records(found):
    return records.format_records(found)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Expected records of a test case from its lane files.")
    parser.add_argument("case")
    parser.add_argument("lanes", help="folder with laneL.hex")
    parser.add_argument("-o", "--output", help="expected.txt to write (default: standard output)")
    args = parser.parse_args(argv)
    case = common.load_case(args.case)
    streams = common.read_lanes(args.lanes)
    lines = format_records(run_case(case, streams))
    if args.output:
        with open(args.output, "w") as handle:
            handle.write("\n".join(lines) + "\n")
    else:
        print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())

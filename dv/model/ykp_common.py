"""Shared definitions of the generator and the models: sizes, case files, roots, registers."""

import json
import math

import numpy as np

SAMPLE_RATE = 30.72e6
SUBFRAME_SAMPLES = 30720
PHASE_BITS = 32
NUM_CELLS = 2
NUM_ANTENNAS = 4
NUM_LANES = 4
MAX_SKEW = 64

# sequence sizes by decimation ratio
SEQ = {
    24: {"nzc": 839, "m": 1024, "fft_log2": 10, "n": 24576, "spacing": 1250.0},
    16: {"nzc": 139, "m": 256, "fft_log2": 8, "n": 4096, "spacing": 7500.0},
}

# register map
REG_ID = 0x000
REG_LANE_ERRORS = 0x010
CELL_BASE = (0x100, 0x200)
REG = {
    "CTRL": 0x00,
    "STATUS": 0x04,
    "IRQ_STATUS": 0x08,
    "IRQ_ENABLE": 0x0C,
    "DRING_BASE_LO": 0x10,
    "DRING_BASE_HI": 0x14,
    "DRING_LOG2": 0x18,
    "DRING_PROD": 0x1C,
    "DRING_CONS": 0x20,
    "RRING_BASE_LO": 0x24,
    "RRING_BASE_HI": 0x28,
    "RRING_LOG2": 0x2C,
    "RRING_WR": 0x30,
    "RRING_RD": 0x34,
    "THRESH_A": 0x38,
    "THRESH_B": 0x3C,
    "SIDELOBE": 0x40,
    "PRE_THRESH": 0x44,
    "BUDGET": 0x48,
    "WEIGHT": 0x4C,
    "SUBFRAME": 0x50,
    "CNT_DROPPED": 0x54,
    "CNT_OVERRUN": 0x58,
    "CNT_DESC_ERROR": 0x5C,
    "CNT_RPT_ERROR": 0x60,
    "CNT_STREAM_ERROR": 0x64,
    "CNT_EXPIRED": 0x68,
    "GUARD": 0x6C,
    "CNT_FFT_SAT": 0x70,
}
REG_RESET = {
    "THRESH_A": 0x0A00,
    "THRESH_B": 0,
    "SIDELOBE": 0x0A00,
    "PRE_THRESH": 0x0200,
    "BUDGET": 80000,
    "WEIGHT": 1,
    "GUARD": 2,
}
ID_VALUE = 0x594B5001

REC_DETECTION = 1
REC_SUMMARY = 2
REC_DESC_ERROR = 3

STATUS_OK = 0
STATUS_EXPIRED = 1
STATUS_ABORTED = 2
STATUS_INCOMPLETE = 3
STATUS_OVERRUN = 4


def to_int(value):
    if isinstance(value, str):
        return int(value, 0)
    return int(value)


def load_case(path):
    with open(path) as handle:
        return normalize_case(json.load(handle))


def normalize_case(case):
    """Fill the defaults of a test case given as a JSON object."""
    case.setdefault("seed", 1)
    case.setdefault("input_rms", 2000.0)
    case.setdefault("noise", True)
    cells = []
    for entry in case.get("cells", []):
        cell = dict(entry)
        cell.setdefault("regs", {})
        cell.setdefault("descriptors", [])
        cell.setdefault("ues", [])
        cell.setdefault("skew", [0, 0, 0, 0])
        cell.setdefault("enable", True)
        cell["dring_base"] = to_int(cell.get("dring_base", 0x10_0000 + 0x10_0000 * cell["cell"]))
        cell["dring_log2"] = to_int(cell.get("dring_log2", 4))
        cell["rring_base"] = to_int(cell.get("rring_base", 0x80_0000 + 0x10_0000 * cell["cell"]))
        cell["rring_log2"] = to_int(cell.get("rring_log2", 8))
        regs = dict(REG_RESET)
        for name, value in cell["regs"].items():
            regs[name] = to_int(value)
        cell["regs"] = regs
        for desc in cell["descriptors"]:
            desc.setdefault("sample_offset", 0)
            desc.setdefault("ratio", 24)
            seq = SEQ.get(desc["ratio"], SEQ[24])
            desc.setdefault("cp_length", 3168 if desc["ratio"] == 24 else 448)
            desc.setdefault("fft_log2", seq["fft_log2"])
            desc.setdefault("repetitions", 1)
            desc.setdefault("ncs", 13)
            desc.setdefault("tag", 0)
            desc.setdefault("band_offset_hz", 0.0)
            if "freq_shift" not in desc:
                desc["freq_shift"] = freq_shift_for_offset(desc["band_offset_hz"])
            desc["freq_shift"] = to_int(desc["freq_shift"]) & 0xFFFFFFFF
        cells.append(cell)
    case["cells"] = cells
    case.setdefault("subframes", default_subframes(case))
    return case


def default_subframes(case):
    last = 0
    for cell in case["cells"]:
        for desc in cell["descriptors"]:
            last = max(last, desc["start_subframe"] + 2 * desc.get("repetitions", 1))
    return max(last, 2)


def freq_shift_for_offset(band_offset_hz):
    # the nco multiplies by exp(+j*2*pi*phase/2^32), so a band centred at +f needs a negative increment
    increment = -band_offset_hz / SAMPLE_RATE * 2.0**PHASE_BITS
    return int(round(increment)) & 0xFFFFFFFF


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value & 0x80000000 else value


def mod_inverse(u, nzc):
    return pow(int(u), -1, int(nzc))


def zc_root(u, nzc):
    n = np.arange(nzc, dtype=np.int64)
    phase = (u * n * (n + 1)) % (2 * nzc)
    return np.exp(-1j * np.pi * phase / nzc)


def zc_shifted(u, nzc, cyclic_shift):
    return np.roll(zc_root(u, nzc), -cyclic_shift)


def root_phase_params(u, nzc):
    inverse = mod_inverse(u, nzc)
    a = (u * inverse * inverse) % (2 * nzc)
    b = (u * inverse) % (2 * nzc)
    return inverse, a, b


def round_half_away(values):
    values = np.asarray(values, dtype=np.float64)
    return np.sign(values) * np.floor(np.abs(values) + 0.5)


def root_spectrum_fixed(u, nzc):
    """Generated bins G[k] per the root spectrum formula, as integer (I, Q) arrays."""
    _, a, b = root_phase_params(u, nzc)
    k = np.arange(nzc, dtype=np.int64)
    phi = (a * k * k + b * k) % (2 * nzc)
    angle = np.pi * phi / nzc
    real = round_half_away(32767.0 * np.cos(angle)).astype(np.int64)
    imag = round_half_away(32767.0 * np.sin(angle)).astype(np.int64)
    return real, imag


def root_spectrum_float(u, nzc):
    spectrum = np.fft.fft(zc_root(u, nzc))
    return spectrum / spectrum[0]


def subcarrier_bins(nzc, m):
    return (np.arange(nzc) - (nzc - 1) // 2) % m


def shifts_per_root(nzc, ncs):
    return 1 if ncs == 0 else nzc // ncs


def pack_descriptor(desc):
    roots = list(desc.get("roots", []))
    root_count = desc.get("root_count", len(roots))
    word0 = (desc["start_subframe"] & 0xFFFF)
    word0 |= (desc["sample_offset"] & 0xFFFFF) << 16
    word0 |= (desc["cp_length"] & 0xFFFF) << 36
    word0 |= (desc["ncs"] & 0x3FF) << 52
    word1 = desc["freq_shift"] & 0xFFFFFFFF
    word1 |= (desc["ratio"] & 0xFF) << 32
    word1 |= (desc["fft_log2"] & 0xF) << 40
    word1 |= (desc["repetitions"] & 0xF) << 44
    word1 |= (root_count & 0x7F) << 48
    word1 |= (desc["tag"] & 0xFF) << 56
    words = [word0, word1] + [0] * 16
    for position, root in enumerate(roots[:64]):
        words[2 + position // 4] |= (root & 0xFFFF) << (16 * (position % 4))
    return words


def descriptor_valid(desc):
    ratio = desc["ratio"]
    if ratio == 24 and desc["fft_log2"] == 10 and desc["repetitions"] in (1, 2):
        nzc = 839
    elif ratio == 16 and desc["fft_log2"] == 8 and desc["repetitions"] == 1:
        nzc = 139
    else:
        return False
    if desc["ncs"] >= nzc:
        return False
    roots = list(desc.get("roots", []))
    root_count = desc.get("root_count", len(roots))
    if root_count < 1 or root_count > 64 or root_count > len(roots):
        return False
    return all(1 <= (root & 0x3FF) <= nzc - 1 for root in roots[:root_count])


def stream_cycles(beats):
    return (125 * beats + 95) // 96


def log2_ceil(value):
    return max(0, math.ceil(math.log2(value)))


def read_lanes(directory):
    """Per (cell, antenna): I, Q and marker arrays in the order the antenna's beats arrive."""
    streams = {}
    for lane in range(NUM_LANES):
        with open(f"{directory}/lane{lane}.hex") as handle:
            words = np.array([int(line, 16) for line in handle if line.strip()], dtype=np.uint64)
        tuser = (words >> np.uint64(32)).astype(np.int64)
        data = (words & np.uint64(0xFFFFFFFF)).astype(np.int64)
        real = data & 0xFFFF
        imag = (data >> 16) & 0xFFFF
        real = np.where(real >= 0x8000, real - 0x10000, real)
        imag = np.where(imag >= 0x8000, imag - 0x10000, imag)
        cell = (tuser >> 2) & 1
        antenna = tuser & 3
        marker = (tuser >> 3) & 1
        for key_antenna in sorted(set(antenna.tolist())):
            pick = (antenna == key_antenna) & (cell == lane // 2)
            # beats on the wrong lane are dropped; the rest keep their lane position as a time stamp
            streams[(lane // 2, int(key_antenna))] = (real[pick], imag[pick], marker[pick].astype(bool),
                                                      np.flatnonzero(pick))
    return streams


def beat_positions(streams, cell, antenna):
    """Lane position of every beat of a stream; a lane carries its two antennas beat by beat."""
    stamp = streams[(cell, antenna)][3]
    if isinstance(stamp, np.ndarray):
        return stamp
    return 2 * np.arange(streams[(cell, antenna)][0].size, dtype=np.int64) + antenna % 2


def marker_positions(streams, cell, antenna):
    return np.flatnonzero(streams[(cell, antenna)][2])


def capture_start(streams, cell, antenna, desc):
    """Beat index of the antenna's first sequence sample, or None when its subframe never arrives."""
    markers = marker_positions(streams, cell, antenna)
    subframe = desc["start_subframe"]
    if subframe >= markers.size:
        return None
    return int(markers[subframe]) + desc["sample_offset"] + desc["cp_length"]


def stream_complex(streams, cell, antenna):
    real, imag, _, _ = streams[(cell, antenna)]
    return real.astype(np.float64) + 1j * imag.astype(np.float64)


def correlation_response(x, nzc, m):
    """Relative power R(x) of the interpolated correlation x points from its true peak."""
    x = np.asarray(x, dtype=np.float64)
    numerator = np.sin(np.pi * nzc * x / m)
    denominator = nzc * np.sin(np.pi * x / m)
    at_peak = np.abs(denominator) < 1e-12
    ratio = numerator / np.where(at_peak, 1.0, denominator)
    return np.where(at_peak, 1.0, ratio * ratio)


def sidelobe_envelope(nzc, m):
    """L(d) for d = 0 to M/2: the largest response at distance d over the response at the peak point."""
    offset = -0.5 + np.arange(65) / 64.0
    distance = np.arange(m // 2 + 1)[:, None]
    return np.max(correlation_response(distance - offset, nzc, m) / correlation_response(offset, nzc, m), axis=1)


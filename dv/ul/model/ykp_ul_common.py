"""Shared definitions of the uplink generator and models: sizes, symbol layout, base sequences, case files."""

import json

import numpy as np

NUM_CELLS = 2
NUM_ANTENNAS = 4
MAX_LAYERS = 4
MAX_ALLOCS = 16
MAX_RB = 100
RB_SUBCARRIERS = 12
GRID_SUBCARRIERS = MAX_RB * RB_SUBCARRIERS
CHUNK_SUBCARRIERS = 48
PHASE_LIST_LEN = 24
SUBCARRIER_SPACING = 15e3
BEAT_BYTES = 16
PAGE_BYTES = 4096
MIN_STRIDE = 19200
SPACINGS = (1, 2, 3, 4, 6)

CP_NORMAL = 0
CP_EXTENDED = 1


def to_int(value):
    if isinstance(value, str):
        return int(value, 0)
    return int(value)


def symbols_per_subframe(ext_cp):
    return 12 if ext_cp else 14


def dmrs_symbol(ext_cp, slot):
    if ext_cp:
        return 8 if slot else 2
    return 10 if slot else 3


def data_symbol_count(ext_cp, shortened, slot):
    count = 5 if ext_cp else 6
    if shortened and slot:
        count -= 1
    return count


def data_symbol(ext_cp, slot, index):
    base = (6 if slot else 0) if ext_cp else (7 if slot else 0)
    limit = 2 if ext_cp else 3
    return base + (index + 1 if index >= limit else index)


def output_symbol_base(ext_cp, slot):
    if not slot:
        return 0
    return 5 if ext_cp else 6


def output_rows(ext_cp, shortened):
    return output_symbol_base(ext_cp, 1) + data_symbol_count(ext_cp, shortened, 1)


def chunk_length(num_rb, chunk):
    left = num_rb - 4 * chunk
    return CHUNK_SUBCARRIERS if left >= 4 else RB_SUBCARRIERS * left


# base sequences, TS 36.211 section 5.5.1

def is_prime(value):
    if value < 2:
        return False
    factor = 2
    while factor * factor <= value:
        if value % factor == 0:
            return False
        factor += 1
    return True


def zc_length(num_rb):
    """Largest prime below M."""
    m = RB_SUBCARRIERS * num_rb
    nzc = m - 1
    while not is_prime(nzc):
        nzc -= 1
    return nzc


def zc_root(num_rb, group, base_index=0):
    """Root q of sequence group u and base sequence number v, TS 36.211 section 5.5.1.1."""
    nzc = zc_length(num_rb)
    q_bar = nzc * (group + 1) / 31.0
    return int(np.floor(q_bar + 0.5)) + base_index * (-1) ** int(np.floor(2 * q_bar)), nzc


def base_sequence(num_rb, root=None, nzc=None, phase_list=None):
    """r(k), k = 0..M-1, as complex floats of unit modulus."""
    m = RB_SUBCARRIERS * num_rb
    k = np.arange(m, dtype=np.int64)
    if num_rb >= 3:
        index = k % nzc
        phase = (root * index * (index + 1)) % (2 * nzc)
        return np.exp(-1j * np.pi * phase / nzc)
    codes = np.asarray(phase_list[:m], dtype=np.int64)
    return np.exp(1j * (2 * codes - 3) * np.pi / 4)


def layer_dmrs(base, shift, occ_sign):
    k = np.arange(base.size)
    return occ_sign * base * np.exp(1j * 2 * np.pi * shift * k / 12.0)


# case files

ALLOC_DEFAULTS = {"layers": 1, "spacing": 1, "smooth": 3, "shortened": False, "occ": [0, 0, 0, 0]}
UE_DEFAULTS = {"channel": "flat", "fading": "rayleigh", "delay_us": 0.0, "power_db": 0.0, "modulation": "qpsk",
               "transmit": True}


def load_case(path):
    with open(path) as handle:
        return normalize_case(json.load(handle))


def normalize_case(case):
    """Fill the defaults of a case given as a JSON object."""
    case.setdefault("seed", 1)
    case.setdefault("level", 1024.0)
    case.setdefault("placement", "aligned")
    case.setdefault("full_grid", False)
    for cell in case.setdefault("cells", []):
        cell.setdefault("regs", {})
        cell.setdefault("enable", True)
        cell.setdefault("descriptors", [])
        for desc in cell["descriptors"]:
            desc.setdefault("tag", 0)
            desc.setdefault("cp", "normal")
            desc.setdefault("snr_db", None)
            desc.setdefault("stride", MIN_STRIDE)
            for alloc in desc.setdefault("allocations", []):
                normalize_alloc(alloc)
    return case


def normalize_alloc(alloc):
    for name, value in ALLOC_DEFAULTS.items():
        alloc.setdefault(name, value if not isinstance(value, list) else list(value))
    alloc["occ"] = (list(alloc["occ"]) + [0, 0, 0, 0])[:4]
    num_rb = alloc["num_rb"]
    slots = alloc.setdefault("slots", [{}, {}])
    if len(slots) == 1:
        slots.append(dict(slots[0]))
    for slot in slots:
        slot.setdefault("first_rb", 0)
        slot["shift"] = (list(slot.get("shift", [0, 6, 3, 9])) + [0, 0, 0, 0])[:4]
        if num_rb >= 3 and "root" not in slot and "raw" not in alloc:
            root, nzc = zc_root(num_rb, slot.get("group", 0), slot.get("base_index", 0))
            slot["root"] = root
            slot["nzc"] = nzc
        slot.setdefault("root", 0)
        slot.setdefault("nzc", 0)
        slot["phase_list"] = (list(slot.get("phase_list", [])) + [0] * PHASE_LIST_LEN)[:PHASE_LIST_LEN]
    ues = alloc.setdefault("ues", [])
    for ue in ues:
        for name, value in UE_DEFAULTS.items():
            ue.setdefault(name, value)
        ue.setdefault("layers", 1)
    return alloc


def ue_of_layers(alloc):
    """UE index of every layer, or -1 for a layer that no UE sends."""
    owners = [-1] * alloc["layers"]
    layer = 0
    for index, ue in enumerate(alloc["ues"]):
        for _ in range(ue["layers"]):
            if layer < alloc["layers"]:
                owners[layer] = index
            layer += 1
    return owners


def items_of_desc(desc):
    """(allocation index, slot) of every item of a descriptor, in processing order."""
    return [(index, slot) for index in range(len(desc["allocations"])) for slot in (0, 1)]


def item_params(desc, alloc_index, slot):
    """The fields of one item as the models need them."""
    alloc = desc["allocations"][alloc_index]
    slot_fields = alloc["slots"][slot]
    ext_cp = desc["cp"] == "extended"
    return {
        "alloc": alloc_index,
        "slot": slot,
        "ext_cp": ext_cp,
        "shortened": bool(alloc["shortened"]),
        "first_rb": slot_fields["first_rb"],
        "num_rb": alloc["num_rb"],
        "layers": alloc["layers"],
        "spacing": alloc["spacing"],
        "smooth": alloc["smooth"],
        "occ_neg": [int(bool(alloc["occ"][layer])) if slot else 0 for layer in range(4)],
        "shift": list(slot_fields["shift"]),
        "root": slot_fields["root"],
        "nzc": slot_fields["nzc"],
        "phase_list": list(slot_fields["phase_list"]),
    }


def item_base_sequence(item):
    return base_sequence(item["num_rb"], item["root"], item["nzc"], item["phase_list"])


def separable(shifts, spacing):
    """Every cyclic-shift difference is a non-zero multiple of 12/G."""
    step = 12 // spacing
    for first in range(len(shifts)):
        for second in range(first + 1, len(shifts)):
            difference = (shifts[first] - shifts[second]) % 12
            if difference == 0 or difference % step:
                return False
    return True

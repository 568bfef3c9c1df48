"""Radio side of the uplink cases: delay profiles, per-UE channels, DMRS and data on the grid."""

import numpy as np

import ykp_ul_common as common

# delay profiles in (ns, dB), 3GPP TS 36.104 "Base Station (BS) radio transmission and reception", Annex B.2
PROFILES = {
    "flat": [(0, 0.0)],
    "epa": [(0, 0.0), (30, -1.0), (70, -2.0), (90, -3.0), (110, -8.0), (190, -17.2), (410, -20.8)],
    "eva": [(0, 0.0), (30, -1.5), (150, -1.4), (310, -3.6), (370, -0.6), (710, -9.1), (1090, -7.0), (1730, -12.0),
            (2510, -16.9)],
    "etu": [(0, -1.0), (50, -1.0), (120, -1.0), (200, 0.0), (230, 0.0), (500, 0.0), (1600, -3.0), (2300, -5.0),
            (5000, -7.0)],
}

MODULATION_BITS = {"qpsk": 2, "16qam": 4, "64qam": 6}


def subcarrier_frequency(index):
    """Baseband frequency of grid subcarrier `index` (0..1199), with the uplink half-subcarrier shift."""
    return (np.asarray(index, dtype=np.float64) - common.GRID_SUBCARRIERS / 2 + 0.5) * common.SUBCARRIER_SPACING


def tap_gains(ue, layers, rng):
    """Gains [antenna, layer, tap], normalized to unit total power per antenna and layer."""
    profile = PROFILES[ue["channel"]]
    powers = np.array([10.0 ** (tap[1] / 10.0) for tap in profile])
    powers = powers / powers.sum()
    shape = (common.NUM_ANTENNAS, layers, len(profile))
    if ue["fading"] == "static":
        gains = np.sqrt(powers) * np.exp(2j * np.pi * rng.random(shape))
    else:
        gains = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) * np.sqrt(powers / 2.0)
    return gains


def ue_response(ue, layers, rng):
    """Frequency response [antenna, layer, 1200] of one UE's layers, timing offset included."""
    profile = PROFILES[ue["channel"]]
    delays = np.array([tap[0] * 1e-9 for tap in profile]) + ue["delay_us"] * 1e-6
    gains = tap_gains(ue, layers, rng)
    frequency = subcarrier_frequency(np.arange(common.GRID_SUBCARRIERS))
    phase = np.exp(-2j * np.pi * np.outer(delays, frequency))
    amplitude = 10.0 ** (ue["power_db"] / 20.0)
    return amplitude * np.einsum("alt,tk->alk", gains, phase)


def qam(bits_per_symbol, count, rng):
    """Gray-mapped square QAM of unit average power, TS 36.211 section 7.1 levels."""
    if bits_per_symbol == 2:
        levels = np.array([1.0, -1.0]) / np.sqrt(2.0)
    elif bits_per_symbol == 4:
        levels = np.array([1.0, 3.0, -1.0, -3.0]) / np.sqrt(10.0)
    else:
        levels = np.array([3.0, 1.0, 5.0, 7.0, -3.0, -1.0, -5.0, -7.0]) / np.sqrt(42.0)
    half = levels.size
    real = levels[rng.integers(0, half, count)]
    imag = levels[rng.integers(0, half, count)]
    return real + 1j * imag


def data_symbols(modulation, count, m, rng):
    """QAM symbols [count, M] and their transform-precoded subcarrier values (unit average power)."""
    symbols = qam(MODULATION_BITS[modulation], count * m, rng).reshape(count, m)
    precoded = np.fft.fft(symbols, axis=1) / np.sqrt(m)
    return symbols, precoded


def fits(alloc):
    """An allocation that can be placed on the grid at all, valid or not."""
    if not 1 <= alloc["num_rb"] <= common.MAX_RB or not 1 <= alloc["layers"] <= common.MAX_LAYERS:
        return False
    return all(slot["first_rb"] + alloc["num_rb"] <= common.MAX_RB for slot in alloc["slots"])


def build_subframe(desc, level, rng):
    """Complex grid [symbol, 1200, antenna] in LSB before rounding, and the truth of every item."""
    ext_cp = desc["cp"] == "extended"
    symbols = common.symbols_per_subframe(ext_cp)
    grid = np.zeros((symbols, common.GRID_SUBCARRIERS, common.NUM_ANTENNAS), dtype=np.complex128)
    truth = {}

    for alloc_index, alloc in enumerate(desc["allocations"]):
        if not fits(alloc):
            continue
        layers = alloc["layers"]
        m = alloc["num_rb"] * common.RB_SUBCARRIERS
        owners = common.ue_of_layers(alloc)
        response = np.zeros((common.NUM_ANTENNAS, layers, common.GRID_SUBCARRIERS), dtype=np.complex128)
        sending = np.zeros(layers, dtype=bool)
        for ue_index, ue in enumerate(alloc["ues"]):
            own = [layer for layer in range(layers) if owners[layer] == ue_index]
            if not own:
                continue
            values = ue_response(ue, len(own), rng)
            if ue["transmit"]:
                response[:, own, :] = values
                sending[own] = True
        response *= level

        for slot in (0, 1):
            item = common.item_params(desc, alloc_index, slot)
            first = item["first_rb"] * common.RB_SUBCARRIERS
            band = slice(first, first + m)
            channel = response[:, :, band]
            base = common.item_base_sequence(item)
            occ = [(-1.0 if item["occ_neg"][layer] else 1.0) for layer in range(layers)]
            pilots = np.array([common.layer_dmrs(base, item["shift"][layer], occ[layer]) for layer in range(layers)])
            pilots[~sending] = 0
            grid[common.dmrs_symbol(ext_cp, slot), band, :] += np.einsum("alk,lk->ka", channel, pilots)

            count = common.data_symbol_count(ext_cp, item["shortened"], slot)
            sent = np.zeros((layers, count, m), dtype=np.complex128)
            qam_symbols = np.zeros((layers, count, m), dtype=np.complex128)
            for layer in range(layers):
                ue = alloc["ues"][owners[layer]] if owners[layer] >= 0 else dict(common.UE_DEFAULTS)
                qam_symbols[layer], sent[layer] = data_symbols(ue["modulation"], count, m, rng)
            sent[~sending] = 0
            for index in range(count):
                symbol = common.data_symbol(ext_cp, slot, index)
                grid[symbol, band, :] += np.einsum("alk,lk->ka", channel, sent[:, index, :])

            truth[(alloc_index, slot)] = {"channel": np.transpose(channel, (1, 0, 2)), "sent": sent,
                                          "qam": qam_symbols, "sending": sending, "pilots": pilots}
    return grid, truth


def add_noise(grid, desc, level, rng):
    if desc["snr_db"] is None:
        return 0.0
    variance = level * level * 10.0 ** (-desc["snr_db"] / 10.0)
    noise = rng.standard_normal(grid.shape) + 1j * rng.standard_normal(grid.shape)
    grid += noise * np.sqrt(variance / 2.0)
    return variance


def round_half_away(values):
    return np.sign(values) * np.floor(np.abs(values) + 0.5)


def quantize(grid):
    """16-bit I and Q, saturated; also the count of saturated components."""
    real = round_half_away(grid.real)
    imag = round_half_away(grid.imag)
    clipped = int(np.count_nonzero((real > 32767) | (real < -32768)))
    clipped += int(np.count_nonzero((imag > 32767) | (imag < -32768)))
    real = np.clip(real, -32768, 32767).astype(np.int64)
    imag = np.clip(imag, -32768, 32767).astype(np.int64)
    return real, imag, clipped

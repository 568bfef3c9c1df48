"""Floating-point model of the uplink estimation and equalization method, and the accuracy measurements."""

import numpy as np

import ykp_ul_common as common


def group_centre_offset(spacing):
    """c0, the subcarrier at the centre of group 0."""
    return (spacing - 1) // 2


def despread_matrix(m, spacing):
    """T [groups, M]: the despreading weights of every group over the allocation's subcarriers."""
    groups = m // spacing
    c0 = group_centre_offset(spacing)
    taps = np.array([(spacing - abs(j)) / spacing**2 for j in range(-(spacing - 1), spacing)])
    matrix = np.zeros((groups, m))
    for group in range(groups):
        centre = c0 + group * spacing
        low, high = centre - (spacing - 1), centre + (spacing - 1)
        if low < 0 or high > m - 1:
            matrix[group, group * spacing:(group + 1) * spacing] = 1.0 / spacing
        else:
            matrix[group, low:high + 1] = taps
    return matrix


def smoothing_matrix(groups, smooth):
    """A [groups, groups]: mean over the groups g - h to g + h that lie inside the allocation."""
    half = (smooth - 1) // 2
    matrix = np.zeros((groups, groups))
    for group in range(groups):
        low, high = max(0, group - half), min(groups - 1, group + half)
        matrix[group, low:high + 1] = 1.0 / (high - low + 1)
    return matrix


def noise_correction(m, spacing, smooth):
    """Expected sum over groups of |despread - smoothed|^2 per unit noise variance, as the method states it:
    neighbouring groups correlated by rho_G, fallback groups treated as inner ones."""
    groups = m // spacing
    half = (smooth - 1) // 2
    tau = (2.0 * spacing**2 + 1) / (3.0 * spacing**3)
    rho = (spacing**2 - 1.0) / (2.0 * (2.0 * spacing**2 + 1))
    total = 0.0
    for group in range(groups):
        count = min(groups - 1, group + half) - max(0, group - half) + 1
        neighbours = int(group >= 1) + int(group <= groups - 2)
        total += tau * (1 - 1.0 / count - 2 * neighbours * rho / count + 2 * (count - 1) * rho / count**2)
    return total


def estimate(item, dmrs, noise_floor=0.0):
    """Channel estimation of one item from the DMRS samples y[M, antenna] (input LSB)."""
    m = common.RB_SUBCARRIERS * item["num_rb"]
    spacing, smooth, layers = item["spacing"], item["smooth"], item["layers"]
    groups = m // spacing
    base = common.item_base_sequence(item)
    ls = dmrs * np.conj(base)[:, None]
    k = np.arange(m)
    despread = despread_matrix(m, spacing)
    d = np.zeros((layers, common.NUM_ANTENNAS, groups), dtype=np.complex128)
    for layer in range(layers):
        sign = -1.0 if item["occ_neg"][layer] else 1.0
        turn = np.exp(-1j * 2 * np.pi * item["shift"][layer] * k / 12.0)
        d[layer] = sign * (despread @ (ls * turn[:, None])).T

    correlation = np.sum(d[:, :, 1:] * np.conj(d[:, :, :-1]), axis=(1, 2))
    theta = np.angle(correlation)
    flat = d * np.exp(-1j * np.outer(theta, np.arange(groups)))[:, None, :]
    smoother = smoothing_matrix(groups, smooth)
    smoothed = np.einsum("hg,lag->lah", smoother, flat)

    residual = np.sum(np.abs(flat - smoothed) ** 2)
    noise_raw = residual / (layers * common.NUM_ANTENNAS * noise_correction(m, spacing, smooth))
    noise = max(noise_raw, noise_floor)
    power = np.mean(np.abs(smoothed) ** 2, axis=(1, 2))
    c0 = group_centre_offset(spacing)
    return {"ls": ls, "despread": d, "theta": theta, "flat": flat, "smoothed": smoothed, "noise_raw": noise_raw,
            "noise": noise, "power": power, "offset_turns": -theta / (2 * np.pi * spacing), "c0": c0}


def weights(channel, noise):
    """MMSE weights W [group, layer, antenna] and gains g [group, layer] from H [layer, antenna, group]."""
    h = np.transpose(channel, (2, 1, 0))
    layers = h.shape[2]
    gram = np.conj(np.transpose(h, (0, 2, 1))) @ h + noise * np.eye(layers)
    inverse = np.linalg.inv(gram)
    weight = inverse @ np.conj(np.transpose(h, (0, 2, 1)))
    gain = 1.0 - noise * np.real(np.diagonal(inverse, axis1=1, axis2=2))
    return weight, gain


def equalize(item, est, weight, data, reverse_slope=False):
    """Outputs x[layer, symbol, k] from data y[symbol, M, antenna], each layer turned by -theta·(k - c0)/G to
    undo the slope; reverse_slope turns it the other way, for comparisons."""
    sign = 1 if reverse_slope else -1
    m = data.shape[1]
    spacing = item["spacing"]
    k = np.arange(m)
    group = k // spacing
    per_subcarrier = weight[group]
    out = np.einsum("kla,jka->ljk", per_subcarrier, data)
    turn = np.exp(1j * sign * np.outer(est["theta"], (k - est["c0"]) / spacing))
    return out * turn[:, None, :]


def run_item(item, dmrs, data, noise_floor=0.0, reverse_slope=False):
    est = estimate(item, dmrs, noise_floor)
    weight, gain = weights(est["smoothed"], est["noise"])
    out = equalize(item, est, weight, data, reverse_slope)
    return {"est": est, "weight": weight, "gain_group": gain, "gain": gain.mean(axis=0), "out": out}


def channel_per_subcarrier(item, est):
    """The estimate the equalizer uses at each subcarrier: H [layer, antenna, k] with the slope put back."""
    m = common.RB_SUBCARRIERS * item["num_rb"]
    spacing = item["spacing"]
    k = np.arange(m)
    turn = np.exp(1j * np.outer(est["theta"], (k - est["c0"]) / spacing))
    return est["smoothed"][:, :, k // spacing] * turn[:, None, :]


# measurements

def estimate_error_db(item, est, true_channel):
    """Per layer: mean |H_est - H|^2 over the allocation and antennas, relative to the layer's mean |H|^2."""
    estimated = channel_per_subcarrier(item, est)
    error = np.mean(np.abs(estimated - true_channel) ** 2, axis=(1, 2))
    power = np.mean(np.abs(true_channel) ** 2, axis=(1, 2))
    return 10 * np.log10(error / power)


def sinr_db(out, sent):
    """Post-equalization SINR per layer against the transmitted values, after removing the mean bias."""
    result = []
    for layer in range(out.shape[0]):
        x = out[layer].ravel()
        s = sent[layer].ravel()
        if not np.any(s):
            # a layer that nobody sends has no SINR
            result.append(np.nan)
            continue
        bias = np.vdot(s, x) / np.vdot(s, s)
        error = x - bias * s
        result.append(10 * np.log10(np.abs(bias) ** 2 * np.mean(np.abs(s) ** 2) / np.mean(np.abs(error) ** 2)))
    return np.array(result)


def evm_db(out, qam, gain):
    """EVM per layer of the de-precoded symbols, scaled by 1/g as software does."""
    result = []
    m = out.shape[2]
    for layer in range(out.shape[0]):
        symbols = np.fft.ifft(out[layer], axis=1) * np.sqrt(m) / gain[layer]
        error = np.mean(np.abs(symbols - qam[layer]) ** 2) / np.mean(np.abs(qam[layer]) ** 2)
        result.append(10 * np.log10(error))
    return np.array(result)

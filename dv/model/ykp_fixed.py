"""Bit-exact arithmetic of the datapath units, written from the datapath specification."""

import numpy as np

import ykp_common as common

# front end constants per decimation ratio
FE = {
    24: {"lead": 275, "first_kept": 22, "span": {1: 25080, 2: 49656}},
    16: {"lead": 107, "first_kept": 13, "span": {1: 4288}},
}

HALFBAND_1 = [-4132, 0, 36899, 65536]
HALFBAND_2 = [-4240, 0, 37005, 65536]
HALFBAND_3 = [969, 0, -6948, 0, 38749, 65536]
FINAL_LONG = [21, 130, 146, 85, -173, -292, -210, 276, 555, 441, -396, -960, -821, 526, 1564, 1426, -656, -2479,
              -2409, 775, 3975, 4170, -870, -6990, -8308, 931, 18156, 35714, 42739]
FINAL_SHORT = [92, -167, -835, 566, 3314, -1173, -10122, 1745, 40303, 63555]

# (coefficients up to the centre, ratio, shift, output bits)
STAGES_COMMON = [(HALFBAND_1, 2, 15, 18), (HALFBAND_2, 2, 17, 18), (HALFBAND_3, 2, 17, 18)]
STAGE_FINAL = {24: (FINAL_LONG, 3, 19, 16), 16: (FINAL_SHORT, 2, 19, 16)}


def symmetric(half):
    return np.array(list(half) + list(half[-2::-1]), dtype=np.int64)


def round_half_away_int(value):
    return int(common.round_half_away(value))


def sat(values, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    return np.clip(values, low, high)


def shift_round_up(values, shift):
    """(x + 2^(s-1)) >> s with the arithmetic shift, that is rounding half up."""
    if shift == 0:
        return values
    return (values + (1 << (shift - 1))) >> shift


def shift_round_away(values, shift):
    """Division by 2^s rounded to nearest, ties away from zero."""
    half = 1 << (shift - 1)
    return np.where(values >= 0, (values + half) >> shift, (values + half - 1) >> shift)


def halve_away(values):
    return np.where(values >= 0, (values + 1) >> 1, values >> 1)


# nco

NCO_TABLE = np.array([round_half_away_int(32767.0 * np.sin(2.0 * np.pi * (j + 0.5) / 2048.0)) for j in range(512)],
                     dtype=np.int64)


def nco_cos_sin(phase):
    index = (phase >> 21) & 0x7FF
    quadrant = index >> 9
    j = index & 0x1FF
    direct = NCO_TABLE[j]
    mirror = NCO_TABLE[511 - j]
    cos = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [mirror, -direct, -mirror], direct)
    sin = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [direct, mirror, -direct], -mirror)
    return cos, sin


def mix(real, imag, increment):
    """NCO mixer over one run: the first sample uses phase 0."""
    count = real.size
    phase = (np.arange(count, dtype=np.uint64) * np.uint64(increment & 0xFFFFFFFF)) & np.uint64(0xFFFFFFFF)
    cos, sin = nco_cos_sin(phase.astype(np.int64))
    out_real = sat(shift_round_up(real * cos - imag * sin, 15), 16)
    out_imag = sat(shift_round_up(real * sin + imag * cos, 15), 16)
    return out_real, out_imag


# decimator

def fir_stage(values, half, ratio, shift, bits):
    taps = symmetric(half)
    full = np.convolve(values, taps)[:values.size]
    picked = full[::ratio]
    return sat(shift_round_up(picked, shift), bits)


def decimate(real, imag, ratio):
    """Decimator outputs y[0], y[1], ... of one run (input index 0 is the first filtered sample)."""
    stages = STAGES_COMMON + [STAGE_FINAL[ratio]]
    for half, stage_ratio, shift, bits in stages:
        real = fir_stage(real, half, stage_ratio, shift, bits)
        imag = fir_stage(imag, half, stage_ratio, shift, bits)
    return real, imag


def magnitude(values):
    return np.where(values >= 0, values, -values - 1)


def block_peak(real, imag):
    return int(max(magnitude(real).max(), magnitude(imag).max()))


def front_end_capture(stream_real, stream_imag, start, desc):
    """Kept samples of one antenna stream whose start marker is at index `start`.

    Returns a list per repetition of (I, Q, peak), or None when the stream ends too early."""
    ratio = desc["ratio"]
    seq = common.SEQ[ratio]
    params = FE[ratio]
    reps = desc["repetitions"]
    s0 = desc["sample_offset"] + desc["cp_length"]
    p0 = max(s0 - params["lead"], 0)
    span = params["span"][reps]
    first = start + p0
    last = first + span
    if last >= stream_real.size:
        return None
    real = stream_real[first:last + 1].astype(np.int64)
    imag = stream_imag[first:last + 1].astype(np.int64)
    real, imag = mix(real, imag, desc["freq_shift"])
    real, imag = decimate(real, imag, ratio)
    m = seq["m"]
    kept_real = real[params["first_kept"]:params["first_kept"] + reps * m]
    kept_imag = imag[params["first_kept"]:params["first_kept"] + reps * m]
    assert kept_real.size == reps * m
    blocks = []
    for rep in range(reps):
        block_real = kept_real[rep * m:(rep + 1) * m]
        block_imag = kept_imag[rep * m:(rep + 1) * m]
        blocks.append((block_real, block_imag, block_peak(block_real, block_imag)))
    return blocks


# forward fft

def fft_twiddle(q):
    angle = 2.0 * np.pi * q / 1024.0
    return (common.round_half_away(32768.0 * np.cos(angle)).astype(np.int64),
            common.round_half_away(-32768.0 * np.sin(angle)).astype(np.int64))


def normalize_shift(peak):
    length = int(peak).bit_length()
    return 14 - length


def normalize(values, shift):
    if shift >= 0:
        return values << shift
    return shift_round_away(values, 1)


def bit_reverse(values, bits):
    values = np.asarray(values, dtype=np.int64)
    result = np.zeros_like(values)
    for bit in range(bits):
        result |= ((values >> bit) & 1) << (bits - 1 - bit)
    return result


def fft_core(real, imag, log2m, shift):
    """Radix-2^2 decimation in frequency with halving butterflies; returns bins in natural order."""
    m = 1 << log2m
    re = normalize(np.asarray(real, dtype=np.int64), shift)
    im = normalize(np.asarray(imag, dtype=np.int64), shift)
    span = m
    while span >= 4:
        re = re.reshape(-1, span).copy()
        im = im.reshape(-1, span).copy()
        half = span // 2
        quarter = span // 4

        # first butterfly
        a_re, b_re = re[:, :half].copy(), re[:, half:].copy()
        a_im, b_im = im[:, :half].copy(), im[:, half:].copy()
        re[:, :half] = halve_away(a_re + b_re)
        im[:, :half] = halve_away(a_im + b_im)
        re[:, half:] = halve_away(a_re - b_re)
        im[:, half:] = halve_away(a_im - b_im)

        # -j on the last quarter
        last_re = re[:, 3 * quarter:].copy()
        last_im = im[:, 3 * quarter:].copy()
        re[:, 3 * quarter:] = last_im
        im[:, 3 * quarter:] = -last_re

        # second butterfly within each half
        for offset in (0, half):
            a_re = re[:, offset:offset + quarter].copy()
            b_re = re[:, offset + quarter:offset + half].copy()
            a_im = im[:, offset:offset + quarter].copy()
            b_im = im[:, offset + quarter:offset + half].copy()
            re[:, offset:offset + quarter] = halve_away(a_re + b_re)
            im[:, offset:offset + quarter] = halve_away(a_im + b_im)
            re[:, offset + quarter:offset + half] = halve_away(a_re - b_re)
            im[:, offset + quarter:offset + half] = halve_away(a_im - b_im)

        # twiddles of the pair
        position = np.arange(span)
        k1 = (position >> (span.bit_length() - 2)) & 1
        k2 = (position >> (span.bit_length() - 3)) & 1
        n = position % quarter
        q = n * (k1 + 2 * k2) * (1024 // span)
        w_re, w_im = fft_twiddle(q)
        apply = q != 0
        prod_re = re * w_re - im * w_im
        prod_im = re * w_im + im * w_re
        re = np.where(apply, shift_round_away(prod_re, 15), re)
        im = np.where(apply, shift_round_away(prod_im, 15), im)

        re = re.reshape(-1)
        im = im.reshape(-1)
        span //= 4
    # position p holds bin rev(p)
    bins = bit_reverse(np.arange(m), log2m)
    out_re = np.zeros(m, dtype=np.int64)
    out_im = np.zeros(m, dtype=np.int64)
    out_re[bins] = re
    out_im[bins] = im
    return out_re, out_im


# core inputs read with the first sample of a frame, in the order the unit testbench passes them
FFT_CORE_CONTROLS = ("shift",)


def fft_block(real, imag, log2m):
    """One frame through the core: bins in natural order, exponent, core inputs and saturation flag."""
    shift = normalize_shift(block_peak(real, imag))
    re, im = fft_core(real, imag, log2m, shift)
    return {"re": re, "im": im, "exponent": log2m - shift, "controls": {"shift": shift}, "saturated": False}


def fft_forward(real, imag, peak, log2m):
    """Stored spectrum of one antenna block: bins in natural order (unoccupied zero) and exponent."""
    shift = normalize_shift(peak)
    re, im = fft_core(real, imag, log2m, shift)
    m = 1 << log2m
    nzc = 839 if log2m == 10 else 139
    keep = np.zeros(m, dtype=bool)
    keep[common.subcarrier_bins(nzc, m)] = True
    return np.where(keep, re, 0), np.where(keep, im, 0), log2m - shift


# correlator

IFFT_COS = np.array([round_half_away_int(32767.0 * np.cos(2.0 * np.pi * j / 1024.0)) for j in range(257)],
                    dtype=np.int64)


def ifft_twiddle(values_re, values_im, k):
    k = np.asarray(k, dtype=np.int64)
    r = k % 256
    q = k // 256
    c = IFFT_COS[r]
    s = IFFT_COS[256 - r]
    w_re = np.select([q == 0, q == 1, q == 2], [c, -s, -c], s)
    w_im = np.select([q == 0, q == 1, q == 2], [s, c, -s], -c)
    out_re = shift_round_up(values_re * w_re - values_im * w_im, 15)
    out_im = shift_round_up(values_re * w_im + values_im * w_re, 15)
    return out_re, out_im


# (distance, second of pair, scaled at M = 1024, scaled at M = 256); None entries are twiddles
IFFT_STEPS = [
    ("bf", 256, False, False, None), ("bf", 128, True, False, None), ("tw", 256, None, None, None),
    ("bf", 64, False, True, False), ("bf", 32, True, True, False), ("tw", 64, None, None, None),
    ("bf", 16, False, True, True), ("bf", 8, True, True, True), ("tw", 16, None, None, None),
    ("bf", 4, False, True, True), ("bf", 2, True, True, True), ("tw", 4, None, None, None),
    ("bf", 1, False, True, True),
]


def ifft_half(re, im, log2m):
    """One path of the two-path IFFT on N = M/2 points in stream order; returns stream order."""
    n = re.size
    re = re.copy()
    im = im.copy()
    for step in IFFT_STEPS:
        kind, distance = step[0], step[1]
        if distance * 2 > n:
            continue
        p = np.arange(n)
        if kind == "bf":
            _, _, second, scaled_long, scaled_short = step
            scaled = scaled_long if log2m == 10 else scaled_short
            blocks_re = re.reshape(-1, 2 * distance)
            blocks_im = im.reshape(-1, 2 * distance)
            u_re = blocks_re[:, :distance].copy()
            u_im = blocks_im[:, :distance].copy()
            v_re = blocks_re[:, distance:].copy()
            v_im = blocks_im[:, distance:].copy()
            if second:
                odd = (np.arange(blocks_re.shape[0]) % 2 == 1)[:, None]
                v_re, v_im = np.where(odd, -v_im, v_re), np.where(odd, v_re, v_im)
            sum_re, sum_im = u_re + v_re, u_im + v_im
            diff_re, diff_im = u_re - v_re, u_im - v_im
            if scaled:
                sum_re, sum_im = shift_round_up(sum_re, 1), shift_round_up(sum_im, 1)
                diff_re, diff_im = shift_round_up(diff_re, 1), shift_round_up(diff_im, 1)
            re = np.concatenate([sum_re, diff_re], axis=1).reshape(-1)
            im = np.concatenate([sum_im, diff_im], axis=1).reshape(-1)
        else:
            first = distance
            bits = first.bit_length() - 1
            b1 = (p >> bits) & 1
            b2 = (p >> (bits - 1)) & 1
            e = (p % (first // 2)) * (b1 + 2 * b2)
            re, im = ifft_twiddle(re, im, e * (512 // first))
    return re, im


def ifft2(p_re, p_im, log2m):
    """z[n] for n = 0..M-1 from products P[f] in natural bin order."""
    m = 1 << log2m
    half = m // 2
    low_re, low_im = p_re[:half], p_im[:half]
    high_re, high_im = p_re[half:], p_im[half:]
    a_re, a_im = low_re + high_re, low_im + high_im
    b_re, b_im = ifft_twiddle(low_re - high_re, low_im - high_im, (1024 // m) * np.arange(half))
    even_re, even_im = ifft_half(a_re, a_im, log2m)
    odd_re, odd_im = ifft_half(b_re, b_im, log2m)
    rev = bit_reverse(np.arange(half), log2m - 1)
    z_re = np.zeros(m, dtype=np.int64)
    z_im = np.zeros(m, dtype=np.int64)
    z_re[2 * rev] = even_re
    z_im[2 * rev] = even_im
    z_re[2 * rev + 1] = odd_re
    z_im[2 * rev + 1] = odd_im
    return z_re, z_im, (even_re, even_im, odd_re, odd_im)


def ifft_scale(log2m):
    return 7 if log2m == 10 else 5


def align(values, shift):
    shift = min(int(shift), 17)
    if shift == 0:
        return values
    return (values + (1 << (shift - 1))) >> shift


def conj_multiply(s_re, s_im, g_re, g_im):
    p_re = shift_round_up(s_re * g_re + s_im * g_im, 15)
    p_im = shift_round_up(s_im * g_re - s_re * g_im, 15)
    return p_re, p_im


def root_bins(root, nzc, m):
    """Generated root bins in natural FFT bin order, zero where no subcarrier sits."""
    g_re, g_im = common.root_spectrum_fixed(root, nzc)
    out_re = np.zeros(m, dtype=np.int64)
    out_im = np.zeros(m, dtype=np.int64)
    bins = common.subcarrier_bins(nzc, m)
    out_re[bins] = g_re
    out_im[bins] = g_im
    return out_re, out_im


PDP_MAX = (1 << 32) - 1
TA_MAX = (1 << 14) - 1


def correlate_root(spectra, exponents, root, log2m):
    """PDP points of one root over every antenna and repetition, in the scheduler's item order.

    spectra[rep][antenna] = (S_re, S_im) in natural bin order, exponents[rep][antenna] = e."""
    m = 1 << log2m
    nzc = 839 if log2m == 10 else 139
    e_max = max(max(row) for row in exponents)
    g_re, g_im = root_bins(root, nzc, m)
    pdp = None
    for antenna in range(common.NUM_ANTENNAS):
        for rep in range(len(spectra)):
            s_re, s_im = spectra[rep][antenna]
            shift = e_max - exponents[rep][antenna]
            p_re, p_im = conj_multiply(align(s_re, shift), align(s_im, shift), g_re, g_im)
            z_re, z_im, _ = ifft2(p_re, p_im, log2m)
            point = np.minimum(z_re * z_re + z_im * z_im, PDP_MAX)
            pdp = point if pdp is None else np.minimum(pdp + point, PDP_MAX)
    return pdp, int(pdp.sum()), e_max


# detector

# points by which every window starts ahead of its shift position
WINDOW_GUARD = 2


def window_constant(nzc, m):
    return round_half_away_int(65536.0 * m / nzc)


def scaled_position(x, nzc, m):
    return (x * window_constant(nzc, m) + 2048) // 4096


def first_point(x, nzc, m):
    return (scaled_position(x, nzc, m) + 15) // 16


def windows(nzc, m, ncs, root_pos):
    """Tracked windows as (v, first point, last point + 1, start in sixteenths) and shifts per root."""
    shifts = 1 if ncs == 0 else nzc // ncs
    if root_pos * shifts >= 64:
        return shifts, []
    count = min(shifts, 64 - root_pos * shifts)
    if ncs == 0:
        return shifts, [(0, 0, m, 0)]
    result = [(0, 0, first_point(ncs, nzc, m), 0)]
    for v in range(1, count):
        x_v = nzc - v * ncs
        x_prev = nzc - (v - 1) * ncs
        result.append((v, first_point(x_v, nzc, m), first_point(x_prev, nzc, m), scaled_position(x_v, nzc, m)))
    return shifts, result


def noise_terms(pdp, total, pre_thresh):
    m = pdp.size
    below = pdp.astype(object) * (m * 256) < pre_thresh * total
    noise_sum = int(pdp[below].astype(object).sum()) if below.any() else 0
    count = int(below.sum())
    return noise_sum, count


def reaches_group(value, noise_sum, count, thresh_a):
    return 256 * int(value) * count >= thresh_a * noise_sum


def reaches_absolute(value, exponent, thresh_b):
    if exponent >= 0:
        return int(value) >= -(-thresh_b // (1 << exponent))
    return int(value) >= thresh_b * (1 << (-exponent))


def interpolation(left, peak, right):
    left, peak, right = int(left), int(peak), int(right)
    curvature = 2 * peak - left - right
    delta = right - left
    if delta == 0:
        return 0
    sign = 1 if delta > 0 else -1
    if curvature <= 0:
        return 8 * sign
    return sign * min(8, (16 * abs(delta) + curvature) // (2 * curvature))


def detect_root(pdp, total, exponent, root_pos, nzc, ncs, regs):
    """Noise and detections (preamble v index, point, peak, timing advance in sixteenths) of one root.

    The windows, peaks, neighbours and timing advance work on the rotated profile, whose point m is
    physical point m - WINDOW_GUARD; the reported point is the physical one."""
    m = pdp.size
    noise_sum, count = noise_terms(pdp, total, regs["PRE_THRESH"])
    noise = noise_sum // count if count else 0
    thresh_a = regs["THRESH_A"]
    if not reaches_group(pdp.max(), noise_sum, count, thresh_a):
        return noise, []
    shifts, table = windows(nzc, m, ncs, root_pos)
    if not table:
        return noise, []
    rotated = np.roll(pdp, WINDOW_GUARD)
    peaks = []
    for v, first, stop, start16 in table:
        segment = rotated[first:stop]
        point = first + int(np.argmax(segment))
        peaks.append((v, point, int(rotated[point]), start16))
    count_windows = len(peaks)
    limit = scaled_position(ncs, nzc, m)
    found = []
    for v, point, peak, start16 in peaks:
        if not reaches_group(peak, noise_sum, count, thresh_a):
            continue
        if not reaches_absolute(peak, exponent, regs["THRESH_B"]):
            continue
        rejected = False
        if ncs != 0:
            for other in {(v - 1) % count_windows, (v + 1) % count_windows}:
                _, other_point, other_peak, _ = peaks[other]
                distance = abs(point - other_point)
                distance = min(distance, m - distance)
                if other_peak > peak and 256 * other_peak > regs["SIDELOBE"] * peak and 16 * distance <= limit:
                    rejected = True
        if rejected:
            continue
        correction = interpolation(rotated[(point - 1) % m], peak, rotated[(point + 1) % m])
        advance = 16 * point - start16 + correction - 16 * WINDOW_GUARD
        advance = min(max(advance, 0), TA_MAX)
        found.append({"v": v, "preamble": root_pos * shifts + v, "point": (point - WINDOW_GUARD) % m, "peak": peak,
                      "ta": advance})
    return noise, found

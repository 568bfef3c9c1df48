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

SAMPLE_MIN = -(1 << 15)
SAMPLE_MAX = (1 << 15) - 1


def fft_twiddle(q):
    angle = 2.0 * np.pi * q / 1024.0
    return (common.round_half_away(32768.0 * np.cos(angle)).astype(np.int64),
            common.round_half_away(-32768.0 * np.sin(angle)).astype(np.int64))


def shift_round_even(values, shift):
    """Division by 2^s rounded to nearest, ties to even."""
    values = np.asarray(values, dtype=np.int64)
    floor = values >> shift
    rest = values & ((1 << shift) - 1)
    half = 1 << (shift - 1)
    return floor + ((rest > half) | ((rest == half) & ((floor & 1) == 1)))


def block_energy(real, imag):
    real = np.asarray(real, dtype=np.int64)
    imag = np.asarray(imag, dtype=np.int64)
    return int(np.sum(real * real + imag * imag))


def energy_length(real, imag):
    return block_energy(real, imag).bit_length()


def normalize_shift(peak):
    return 14 - int(peak).bit_length()


def halving_count(energy_len, shift, log2m):
    excess = energy_len + 2 * shift - 22
    if excess < 0:
        return 0
    return min(log2m, excess >> 1)


def halving_stages(halvings, log2m):
    """Flags of stages 1 to L in pipeline order: the first h stages halve."""
    return [stage < halvings for stage in range(log2m)]


def normalize(values, shift):
    if shift >= 0:
        return values << shift
    return shift_round_even(values, -shift)


def bit_reverse(values, bits):
    values = np.asarray(values, dtype=np.int64)
    result = np.zeros_like(values)
    for bit in range(bits):
        result |= ((values >> bit) & 1) << (bits - 1 - bit)
    return result


class Saturation:
    def __init__(self):
        self.hit = False
        self.largest = 0

    def clamp(self, values):
        if values.size:
            self.largest = max(self.largest, int(np.max(np.abs(values))))
        if np.any(values < SAMPLE_MIN) or np.any(values > SAMPLE_MAX):
            self.hit = True
        return np.clip(values, SAMPLE_MIN, SAMPLE_MAX)


def fft_core(real, imag, log2m, shift, halvings):
    """Radix-2^2 decimation in frequency with the block's halving stages.

    Returns bins in natural order and whether any butterfly or twiddle output saturated."""
    m = 1 << log2m
    halving = halving_stages(halvings, log2m)
    saturation = Saturation()
    re = normalize(np.asarray(real, dtype=np.int64), shift)
    im = normalize(np.asarray(imag, dtype=np.int64), shift)
    stage = 0

    def butterfly(a_re, a_im, b_re, b_im, halve):
        out = [a_re + b_re, a_im + b_im, a_re - b_re, a_im - b_im]
        if halve:
            out = [shift_round_even(value, 1) for value in out]
        return [saturation.clamp(value) for value in out]

    span = m
    while span >= 4:
        re = re.reshape(-1, span).copy()
        im = im.reshape(-1, span).copy()
        half = span // 2
        quarter = span // 4

        # first stage of the pair
        sum_re, sum_im, diff_re, diff_im = butterfly(re[:, :half], im[:, :half], re[:, half:], im[:, half:],
                                                     halving[stage])
        re = np.concatenate([sum_re, diff_re], axis=1)
        im = np.concatenate([sum_im, diff_im], axis=1)
        stage += 1

        # -j on the last quarter, exact
        last_re = re[:, 3 * quarter:].copy()
        last_im = im[:, 3 * quarter:].copy()
        re[:, 3 * quarter:] = last_im
        im[:, 3 * quarter:] = -last_re

        # second stage within each half
        parts_re = []
        parts_im = []
        for offset in (0, half):
            sum_re, sum_im, diff_re, diff_im = butterfly(
                re[:, offset:offset + quarter], im[:, offset:offset + quarter],
                re[:, offset + quarter:offset + half], im[:, offset + quarter:offset + half], halving[stage])
            parts_re += [sum_re, diff_re]
            parts_im += [sum_im, diff_im]
        re = np.concatenate(parts_re, axis=1)
        im = np.concatenate(parts_im, axis=1)
        stage += 1

        # twiddles of the pair
        if span > 4:
            position = np.arange(span)
            k1 = (position >> (span.bit_length() - 2)) & 1
            k2 = (position >> (span.bit_length() - 3)) & 1
            n = position % quarter
            q = n * (k1 + 2 * k2) * (1024 // span)
            w_re, w_im = fft_twiddle(q)
            apply = np.broadcast_to(q != 0, re.shape)
            prod_re = shift_round_even(re * w_re - im * w_im, 15)
            prod_im = shift_round_even(re * w_im + im * w_re, 15)
            re = np.where(apply, saturation.clamp(np.where(apply, prod_re, 0)), re)
            im = np.where(apply, saturation.clamp(np.where(apply, prod_im, 0)), im)

        re = re.reshape(-1)
        im = im.reshape(-1)
        span //= 4
    # position p holds bin rev(p)
    bins = bit_reverse(np.arange(m), log2m)
    out_re = np.zeros(m, dtype=np.int64)
    out_im = np.zeros(m, dtype=np.int64)
    out_re[bins] = re
    out_im[bins] = im
    return out_re, out_im, saturation.hit


# core inputs read with the first sample of a frame, in the order the unit testbench passes them
FFT_CORE_CONTROLS = ("shift", "halvings")


def fft_block(real, imag, log2m, peak=None, energy_len=None):
    """One antenna block through the core: bins in natural order, exponent, core inputs, saturation."""
    if peak is None:
        peak = block_peak(real, imag)
    if energy_len is None:
        energy_len = energy_length(real, imag)
    shift = normalize_shift(peak)
    halvings = halving_count(energy_len, shift, log2m)
    re, im, saturated = fft_core(real, imag, log2m, shift, halvings)
    return {"re": re, "im": im, "exponent": halvings - shift, "saturated": saturated,
            "controls": {"shift": shift, "halvings": halvings}}


def fft_forward(real, imag, peak, log2m, energy_len=None):
    """Stored spectrum of one antenna block: bins in natural order (unoccupied zero) and exponent."""
    block = fft_block(real, imag, log2m, peak, energy_len)
    m = 1 << log2m
    nzc = 839 if log2m == 10 else 139
    keep = np.zeros(m, dtype=bool)
    keep[common.subcarrier_bins(nzc, m)] = True
    return np.where(keep, block["re"], 0), np.where(keep, block["im"], 0), block["exponent"]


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

# reset value of the window guard, in points
WINDOW_GUARD = 2
SIDELOBE_ONE = 1 << 20
TOLERANCE_MAX = (1 << 16) - 1


def sidelobe_table(nzc, m):
    """E(d), the sidelobe envelope as unsigned 0.20 integers, d = 0 to M/2."""
    envelope = common.sidelobe_envelope(nzc, m)
    return [min(SIDELOBE_ONE - 1, int(np.floor(SIDELOBE_ONE * value + 0.5))) for value in envelope]


SIDELOBE_TABLE = {(839, 1024): sidelobe_table(839, 1024), (139, 256): sidelobe_table(139, 256)}


def sidelobe_tolerance(sidelobe):
    return min(TOLERANCE_MAX, SIDELOBE_ONE // sidelobe)


def window_guard(regs, nzc, m, ncs):
    """GUARD, cut so that every window keeps at least one point of delay range."""
    guard = regs.get("GUARD", WINDOW_GUARD)
    if ncs >= 1:
        guard = min(guard, max(0, scaled_position(ncs, nzc, m) // 16 - 1))
    return guard


def sidelobe_rivals(peaks, v):
    """Windows that window v is tested against: its two neighbours and the strongest other window.

    peaks[w][2] is the peak of window w; of equal peaks the lower window counts as the stronger."""
    count = len(peaks)
    others = [w for w in range(count) if w != v]
    strongest = min(others, key=lambda w: (-peaks[w][2], w))
    return {(v - 1) % count, (v + 1) % count, strongest}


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
    physical point m - G; the reported point is the physical one."""
    m = pdp.size
    guard = window_guard(regs, nzc, m, ncs)
    noise_sum, count = noise_terms(pdp, total, regs["PRE_THRESH"])
    noise = noise_sum // count if count else 0
    thresh_a = regs["THRESH_A"]
    # no point below the pre-threshold gives no noise estimate and so no detection
    if count == 0 or not reaches_group(pdp.max(), noise_sum, count, thresh_a):
        return noise, []
    shifts, table = windows(nzc, m, ncs, root_pos)
    if not table:
        return noise, []
    rotated = np.roll(pdp, guard)
    peaks = []
    for v, first, stop, start16 in table:
        segment = rotated[first:stop]
        point = first + int(np.argmax(segment))
        peaks.append((v, point, int(rotated[point]), start16))
    count_windows = len(peaks)
    envelope = SIDELOBE_TABLE[(nzc, m)]
    sidelobe = regs["SIDELOBE"]
    tolerance = sidelobe_tolerance(sidelobe) if sidelobe else 0
    found = []
    for v, point, peak, start16 in peaks:
        if peak == 0:
            continue
        if not reaches_group(peak, noise_sum, count, thresh_a):
            continue
        if not reaches_absolute(peak, exponent, regs["THRESH_B"]):
            continue
        rejected = False
        if sidelobe != 0 and count_windows > 1:
            for other in sidelobe_rivals(peaks, v):
                _, other_point, other_peak, _ = peaks[other]
                distance = abs(point - other_point)
                distance = min(distance, m - distance)
                stronger = other_peak > peak or (other_peak == peak and other < v)
                if stronger and 256 * tolerance * peak < envelope[distance] * other_peak:
                    rejected = True
        if rejected:
            continue
        correction = interpolation(rotated[(point - 1) % m], peak, rotated[(point + 1) % m])
        advance = 16 * point - start16 + correction - 16 * guard
        advance = min(max(advance, 0), TA_MAX)
        found.append({"v": v, "preamble": root_pos * shifts + v, "point": (point - guard) % m, "peak": peak,
                      "ta": advance})
    return noise, found

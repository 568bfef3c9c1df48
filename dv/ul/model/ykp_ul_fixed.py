"""Bit-exact model of the uplink block: datapath arithmetic per item, and the records and memory of a run."""

import numpy as np

import ykp_ul_common as common
import ykp_ul_records as records

FULL = (1 << 128) - 1


# integer operators

def as_int(values):
    return np.asarray(values, dtype=np.int64)


def rnd(values, shift):
    """Rounding to nearest, ties up, by an arithmetic right shift of `shift`; a left shift for shift <= 0."""
    values = as_int(values)
    shift = as_int(shift)
    right = np.maximum(shift, 0)
    left = np.maximum(-shift, 0)
    return ((values + ((np.int64(1) << right) >> 1)) >> right) << left


def bits(values):
    values = as_int(values)
    magnitude = np.where(values >= 0, values, -values - 1)
    count = np.zeros(magnitude.shape, dtype=np.int64)
    for position in range(63):
        count += (magnitude >> position) > 0
    return count


def floor_shift(values, shift):
    """floor(x / 2^shift), an exact left shift for shift < 0."""
    values = as_int(values)
    shift = as_int(shift)
    return (values >> np.maximum(shift, 0)) << np.maximum(-shift, 0)


class WidthError(ValueError):
    pass


def fits(values, width, name):
    """Raise when a value that the documents state fits a signed width does not, since the hardware would wrap."""
    values = as_int(values)
    if values.size and (values.min() < -(1 << (width - 1)) or values.max() >= 1 << (width - 1)):
        raise WidthError(f"{name} outside {width} bits signed: {values.min()} to {values.max()}")
    return values


def sat(values, width):
    return np.clip(as_int(values), -(1 << (width - 1)), (1 << (width - 1)) - 1)


def cmul(first, second):
    """Exact complex product of (re, im) pairs."""
    return first[0] * second[0] - first[1] * second[1], first[0] * second[1] + first[1] * second[0]


def conj(value):
    return value[0], -value[1]


def cadd(first, second):
    return first[0] + second[0], first[1] + second[1]


def csub(first, second):
    return first[0] - second[0], first[1] - second[1]


def cmap(function, value, *args):
    return function(value[0], *args), function(value[1], *args)


def round_half_away(values):
    values = np.asarray(values, dtype=np.float64)
    return (np.sign(values) * np.floor(np.abs(values) + 0.5)).astype(np.int64)


# reference generator

REF_TABLE = round_half_away(16384.0 * np.sin(np.pi * np.arange(1025) / 2048.0))


def fold(table, index):
    """Quarter-wave table folded onto a sine of 4,096 steps per turn."""
    index = as_int(index) % 4096
    quadrant = index // 1024
    offset = index % 1024
    direct = table[offset]
    mirror = table[1024 - offset]
    return np.select([quadrant == 0, quadrant == 1, quadrant == 2], [direct, mirror, -direct], -mirror)


def reference(item):
    """r(k) of an item as (I, Q) int arrays, 1.0 = 16384."""
    m = common.RB_SUBCARRIERS * item["num_rb"]
    k = np.arange(m, dtype=np.int64)
    if item["num_rb"] >= 3:
        nzc, root = item["nzc"], item["root"]
        index = k % nzc
        residue = (root * index * (index + 1) // 2) % nzc
        reciprocal = (1 << 28) // nzc
        fraction = (residue * reciprocal) >> 12
        j = (4096 - ((fraction + 8) >> 4)) % 4096
    else:
        codes = np.array(item["phase_list"][:m], dtype=np.int64)
        j = (512 * (2 * codes - 3)) % 4096
    return fold(REF_TABLE, j + 1024), fold(REF_TABLE, j)


# channel estimator

# (c0, s_G, kappa_G) per spacing
SPACING = {1: (0, 0, 1.0), 2: (0, 2, 1.0), 3: (1, 3, 9.0 / 8.0), 4: (1, 4, 1.0), 6: (2, 5, 9.0 / 8.0)}
SQRT3 = 56756
CORDIC_STEPS = 22


def table_round(value):
    return int(np.sign(value) * np.floor(abs(value) + 0.5))


def cordic_tables(spacing):
    half = table_round(2.0**27 / spacing)
    angles = [table_round(2.0**28 * np.arctan(2.0**-index) / (2 * np.pi * spacing)) for index in range(CORDIC_STEPS)]
    return half, angles


def smoothing_reciprocals(spacing):
    kappa = SPACING[spacing][2]
    second = [0] + [table_round(2.0**15 / count) for count in range(1, 16)]
    third = [0] + [table_round(2.0**15 / (kappa * count)) for count in range(1, 16)]
    return np.array(second, dtype=np.int64), np.array(third, dtype=np.int64)


def window_correction(spacing, count, neighbours):
    kappa = SPACING[spacing][2]
    tau = (2.0 * spacing**2 + 1) / (3.0 * spacing**3)
    rho = (spacing**2 - 1.0) / (2.0 * (2.0 * spacing**2 + 1))
    q = 1 - 1.0 / count - 2 * neighbours * rho / count + 2 * (count - 1) * rho / count**2
    return table_round(2.0**12 * 16 * kappa**2 * tau * q)


def times_sqrt3(values):
    return rnd(values * SQRT3, 15)


def shift_rotate(x, y, m):
    """z·exp(-j·pi·m/6) in quarter LSB, from the estimator's table."""
    hx, hy = times_sqrt3(x), times_sqrt3(y)
    table = [
        (2 * x, 2 * y), (hx + y, hy - x), (x + hy, y - hx), (2 * y, -2 * x), (-x + hy, -y - hx), (-hx + y, -hy - x),
        (-2 * x, -2 * y), (-hx - y, -hy + x), (-x - hy, -y + hx), (-2 * y, 2 * x), (x - hy, y + hx), (hx - y, hy + x),
    ]
    real = np.zeros_like(x)
    imag = np.zeros_like(x)
    for index, (first, second) in enumerate(table):
        chosen = m == index
        real = np.where(chosen, first, real)
        imag = np.where(chosen, second, imag)
    return real, imag


def cordic_step(correlation, spacing):
    """Slope per subcarrier in 2^-24 turn, as a signed 24-bit value, from the pass 1 correlation."""
    real, imag = int(correlation[0]), int(correlation[1])
    shift = 0
    while not (-(1 << 22) <= (real >> shift) < (1 << 22) and -(1 << 22) <= (imag >> shift) < (1 << 22)):
        shift += 1
    x, y = real >> shift, imag >> shift
    if x == 0 and y == 0:
        return 0
    half, angles = cordic_tables(spacing)
    angle = 0
    if x < 0:
        angle = half if y >= 0 else -half
        x, y = -x, -y
    for index in range(CORDIC_STEPS):
        if y >= 0:
            x, y, angle = x + (y >> index), y - (x >> index), angle + angles[index]
        else:
            x, y, angle = x - (y >> index), y + (x >> index), angle - angles[index]
    return signed24(int(rnd(angle, 4)))


def signed24(value):
    value &= (1 << 24) - 1
    return value - (1 << 24) if value & (1 << 23) else value


def despread(item, v_re, v_im):
    """P [group] of one layer and antenna from v [M]."""
    m = v_re.size
    spacing = item["spacing"]
    c0, s_g, _ = SPACING[spacing]
    groups = m // spacing
    centre = np.arange(groups) * spacing + c0
    inner = (centre >= spacing - 1) & (centre + spacing - 1 <= m - 1)
    total_re = np.zeros(groups, dtype=np.int64)
    total_im = np.zeros(groups, dtype=np.int64)
    for offset in range(-(spacing - 1), spacing):
        index = np.clip(centre + offset, 0, m - 1)
        weight = spacing - abs(offset)
        total_re += np.where(inner, weight * v_re[index], 0)
        total_im += np.where(inner, weight * v_im[index], 0)
    own_re = spacing * v_re.reshape(groups, spacing).sum(axis=1)
    own_im = spacing * v_im.reshape(groups, spacing).sum(axis=1)
    total_re = np.where(inner, total_re, own_re)
    total_im = np.where(inner, total_im, own_im)
    fits(total_re, 24, "despread sum T")
    fits(total_im, 24, "despread sum T")
    return fits(rnd(total_re, s_g + 1), 18, "despread value P"), fits(rnd(total_im, s_g + 1), 18, "despread value P")


def estimate(item, dmrs, noise_floor):
    """Estimator of one item: slope, record figures, chan, sigma and scale, with the intermediate values."""
    layers, spacing, smooth = item["layers"], item["spacing"], item["smooth"]
    c0, _, kappa = SPACING[spacing]
    y_re, y_im = (as_int(part) for part in dmrs)
    m = y_re.shape[0]
    groups = m // spacing
    half = (smooth - 1) // 2
    r_re, r_im = reference(item)

    # least squares
    z_re = fits(rnd(y_re * r_re[:, None] + y_im * r_im[:, None], 13), 18, "least squares z")
    z_im = fits(rnd(y_im * r_re[:, None] - y_re * r_im[:, None], 13), 18, "least squares z")

    # cyclic shift, occ and despreading
    k = np.arange(m, dtype=np.int64)
    p_re = np.zeros((layers, common.NUM_ANTENNAS, groups), dtype=np.int64)
    p_im = np.zeros_like(p_re)
    for l in range(layers):
        sign = -1 if item["occ_neg"][l] else 1
        turn = (item["shift"][l] * k) % 12
        for a in range(common.NUM_ANTENNAS):
            u_re, u_im = shift_rotate(z_re[:, a], z_im[:, a], turn)
            fits(u_re, 19, "rotated value v")
            fits(u_im, 19, "rotated value v")
            p_re[l, a], p_im[l, a] = despread(item, sign * u_re, sign * u_im)

    # pass 1: slope
    steps, starts, thetas, offsets = [], [], [], []
    for l in range(layers):
        product = cmul((p_re[l, :, 1:], p_im[l, :, 1:]), conj((p_re[l, :, :-1], p_im[l, :, :-1])))
        correlation = (int(product[0].sum()), int(product[1].sum()))
        fits(np.array(correlation), 48, "correlation C")
        angle = cordic_step(correlation, spacing)
        thetas.append(signed24(spacing * angle))
        offsets.append(int(sat(-rnd(angle, 8), 16)))

        # the equalizer turns by +(start + k·step), so the beat carries the negated slope to undo it
        step = signed24(-angle)
        steps.append(step)
        starts.append(signed24(-c0 * step))

    # passes 2 and 3: slope removal and smoothing
    g = np.arange(groups, dtype=np.int64)
    low = np.maximum(0, g - half)
    high = np.minimum(groups - 1, g + half)
    count = high - low + 1
    second, third = smoothing_reciprocals(spacing)
    x_re = np.zeros_like(p_re)
    x_im = np.zeros_like(p_re)
    for l in range(layers):
        phase = (-g * thetas[l]) % (1 << 24)
        index = ((phase + (1 << 11)) >> 12) % 4096
        e_re, e_im = fold(REF_TABLE, index + 1024), fold(REF_TABLE, index)
        x_re[l] = fits(rnd(p_re[l] * e_re - p_im[l] * e_im, 14), 18, "slope-free value X")
        x_im[l] = fits(rnd(p_re[l] * e_im + p_im[l] * e_re, 14), 18, "slope-free value X")
    running_re = np.concatenate([np.zeros(x_re.shape[:2] + (1,), dtype=np.int64), np.cumsum(x_re, axis=2)], axis=2)
    running_im = np.concatenate([np.zeros(x_im.shape[:2] + (1,), dtype=np.int64), np.cumsum(x_im, axis=2)], axis=2)
    sum_re = running_re[:, :, high + 1] - running_re[:, :, low]
    sum_im = running_im[:, :, high + 1] - running_im[:, :, low]
    fits(sum_re, 22, "smoothing sum")
    fits(sum_im, 22, "smoothing sum")
    y2 = tuple(fits(rnd(part * second[count], 15), 18, "smoothed Y") for part in (sum_re, sum_im))
    y3 = tuple(fits(rnd(part * third[count], 15), 18, "smoothed Y'") for part in (sum_re, sum_im))

    # pass 2: noise and power
    residual = np.sum((x_re - y2[0]) ** 2 + (x_im - y2[1]) ** 2)
    powers_sum = [int(np.sum(y2[0][l] ** 2 + y2[1][l] ** 2)) for l in range(layers)]
    fits(np.array([int(residual)] + powers_sum), 56, "noise and power sums")
    neighbours = (g >= 1).astype(np.int64) + (g <= groups - 2).astype(np.int64)
    correction = sum(window_correction(spacing, int(c), int(b)) for c, b in zip(count, neighbours))
    limit = (1 << 40) - 1
    mu = {1.0: 64, 9.0 / 8.0: 81}[kappa]
    noise40 = min(((1 << 20) * int(residual)) // (layers * correction), limit) if correction else limit
    power40 = [min(((1 << 10) * total) // (mu * groups), limit) for total in powers_sum]
    noise = max(noise40, int(noise_floor))

    # scale and sigma
    largest = max([noise] + power40)
    scale = (largest.bit_length() - 31) >> 1
    exponent = 8 + 2 * scale
    sigma = min(int(rnd(noise, exponent)), (1 << 24) - 1) if exponent >= 1 else min(noise << -exponent, (1 << 24) - 1)

    # pass 3: channel
    shift = 1 + scale
    chan_re = np.zeros((groups, common.NUM_ANTENNAS, common.MAX_LAYERS), dtype=np.int64)
    chan_im = np.zeros_like(chan_re)
    for l in range(layers):
        if shift >= 1:
            chan_re[:, :, l] = sat(rnd(y3[0][l], shift), 16).T
            chan_im[:, :, l] = sat(rnd(y3[1][l], shift), 16).T
        else:
            chan_re[:, :, l] = sat(y3[0][l] << -shift, 16).T
            chan_im[:, :, l] = sat(y3[1][l] << -shift, 16).T

    return {"z": (z_re, z_im), "p": (p_re, p_im), "x": (x_re, x_im), "y2": y2, "y3": y3, "step": steps,
            "start": starts, "theta": thetas, "offset": offsets, "noise40": noise40, "noise": min(noise, (1 << 32) - 1),
            "power": [min(value, (1 << 32) - 1) for value in power40], "scale": scale, "sigma": sigma,
            "chan": (chan_re, chan_im)}


# weight unit

def seed_table():
    return np.array([((1 << 29) + (129 + 2 * index) // 2) // (129 + 2 * index) for index in range(64)], dtype=np.int64)


SEED = seed_table()


def recip(d):
    """y close to 2^43 / d for d in [2^21, 2^22)."""
    d = as_int(d)
    y = SEED[(d >> 15) & 63]
    for _ in range(2):
        t = rnd(d * y, 21)
        y = rnd(y * ((1 << 23) - t), 22)
    return y


def mmse(chan, sigma, scale, layers):
    """Weights, exponents and gains of every group.

    chan: (re, im) int arrays [group, antenna, layer]. Returns weight (re, im) [group, layer, antenna], exponent
    [group], g [group, layer] in Q22 and the item's mean gain per layer (1.0 = 32768)."""
    groups = chan[0].shape[0]
    h = [[(chan[0][:, a, l], chan[1][:, a, l]) for l in range(layers)] for a in range(common.NUM_ANTENNAS)]
    antennas = range(common.NUM_ANTENNAS)

    # gram matrix
    gram = {}
    for i in range(layers):
        for j in range(i + 1):
            total = (np.zeros(groups, dtype=np.int64), np.zeros(groups, dtype=np.int64))
            for a in antennas:
                total = cadd(total, cmul(conj(h[a][i]), h[a][j]))
            if i == j:
                total = (total[0] + sigma, total[1])
            gram[(i, j)] = total

    # column exponents
    exponent = [(bits(gram[(l, l)][0]) - 21) // 2 for l in range(layers)]
    scaled = {}
    for (i, j), value in gram.items():
        scaled[(i, j)] = cmap(floor_shift, value, exponent[i] + exponent[j])
    hp = [[cmap(lambda part, l=l: part << (11 - exponent[l]), h[a][l]) for l in range(layers)] for a in antennas]

    # factorization
    pivot, shift, inverse = [], [], []
    lower, partial = {}, {}
    for j in range(layers):
        total = np.zeros(groups, dtype=np.int64)
        for k in range(j):
            total = total + cmul(partial[(j, k)], conj(lower[(j, k)]))[0]
        d = np.clip(scaled[(j, j)][0] - rnd(total, 16), 1, (1 << 22) - 1)
        c = 22 - bits(d)
        pivot.append(d)
        shift.append(c)
        inverse.append(recip(d << c))
        for i in range(j + 1, layers):
            total = (np.zeros(groups, dtype=np.int64), np.zeros(groups, dtype=np.int64))
            for k in range(j):
                total = cadd(total, cmul(partial[(i, k)], conj(lower[(j, k)])))
            partial[(i, j)] = cmap(sat, csub(scaled[(i, j)], cmap(rnd, total, 16)), 24)
            product = (partial[(i, j)][0] * inverse[j], partial[(i, j)][1] * inverse[j])
            lower[(i, j)] = cmap(sat, cmap(rnd, product, 27 - c), 24)

    # substitution
    c_max = np.max(np.array(shift), axis=0)
    z = (c_max + 1) // 2
    v = {}
    for a in antennas:
        forward = []
        for i in range(layers):
            total = (np.zeros(groups, dtype=np.int64), np.zeros(groups, dtype=np.int64))
            for k in range(i):
                total = cadd(total, cmul(lower[(i, k)], forward[k]))
            forward.append(cmap(sat, csub(conj(hp[a][i]), cmap(rnd, total, 16)), 24))
        middle = [cmap(sat, cmap(rnd, (forward[i][0] * inverse[i], forward[i][1] * inverse[i]), 22 + z - shift[i]), 24)
                  for i in range(layers)]
        for i in reversed(range(layers)):
            total = (np.zeros(groups, dtype=np.int64), np.zeros(groups, dtype=np.int64))
            for k in range(i + 1, layers):
                total = cadd(total, cmul(v[(k, a)], conj(lower[(k, i)])))
            v[(i, a)] = cmap(sat, csub(middle[i], cmap(rnd, total, 16)), 24)

    # gains
    gain = np.zeros((groups, layers), dtype=np.int64)
    for l in range(layers):
        total = np.zeros(groups, dtype=np.int64)
        for a in antennas:
            total = total + cmul(v[(l, a)], hp[a][l])[0]
        gain[:, l] = np.clip(rnd(total, 21 - z), 0, 1 << 22)

    # group exponent and weights
    rho = [z - 32 - exponent[l] - scale for l in range(layers)]
    widest = []
    for l in range(layers):
        parts = [bits(v[(l, a)][part]) for a in antennas for part in (0, 1)]
        widest.append(np.max(np.array(parts), axis=0) + rho[l])
    group_exponent = np.clip(np.max(np.array(widest), axis=0) - 15, -32, 31)
    weight_re = np.zeros((groups, common.MAX_LAYERS, common.NUM_ANTENNAS), dtype=np.int64)
    weight_im = np.zeros_like(weight_re)
    for l in range(layers):
        amount = np.clip(group_exponent - rho[l], -16, 25)
        for a in antennas:
            weight_re[:, l, a] = sat(rnd(v[(l, a)][0], amount), 16)
            weight_im[:, l, a] = sat(rnd(v[(l, a)][1], amount), 16)

    # mean gain
    width = int(bits(groups))
    y = int(recip(groups << (22 - width)))
    mean = np.zeros(common.MAX_LAYERS, dtype=np.int64)
    for l in range(layers):
        mean[l] = min(int(rnd(int(gain[:, l].sum()) * y, 28 + width)), 32768)
    return {"weight": (weight_re, weight_im), "exponent": group_exponent, "g": gain, "gain": mean,
            "lower": lower, "pivot": pivot}


# equalizer

EQ_TABLE = round_half_away(32767.0 * np.sin(np.pi * np.arange(1025) / 2048.0))


def rotation(phase):
    """Cosine and sine (Q15) of a phase in 2^-24 turn."""
    step = ((as_int(phase) + (1 << 11)) >> 12) % 4096
    return fold(EQ_TABLE, step + 1024), fold(EQ_TABLE, step)


def equalize(item, weights, start, step, data):
    """Outputs (I, Q) [layer, symbol, M] of the data samples (I, Q) [symbol, M, antenna]."""
    layers, spacing = item["layers"], item["spacing"]
    real, imag = (as_int(part) for part in data)
    symbols, m = real.shape[0], real.shape[1]
    group = np.arange(m) // spacing
    weight_re = weights["weight"][0][group]
    weight_im = weights["weight"][1][group]
    exponent = weights["exponent"][group]
    out_re = np.zeros((layers, symbols, m), dtype=np.int64)
    out_im = np.zeros_like(out_re)
    k = np.arange(m, dtype=np.int64)
    for l in range(layers):
        x = (np.zeros((symbols, m), dtype=np.int64), np.zeros((symbols, m), dtype=np.int64))
        for a in range(common.NUM_ANTENNAS):
            x = cadd(x, cmul((weight_re[:, l, a], weight_im[:, l, a]), (real[:, :, a], imag[:, :, a])))
        fits(x[0], 35, "equalizer sum x")
        fits(x[1], 35, "equalizer sum x")
        amount = np.clip(-exponent - 14, -18, 36)
        v = cmap(sat, cmap(rnd, x, amount), 18)
        cosine, sine = rotation((start[l] + k * step[l]) % (1 << 24))
        out_re[l] = sat(rnd(v[0] * cosine - v[1] * sine, 17), 16)
        out_im[l] = sat(rnd(v[0] * sine + v[1] * cosine, 17), 16)
    return out_re, out_im


# datapath

def run_item(item, dmrs, data, noise_floor, reverse_slope=False):
    """Figures and outputs of one item.

    dmrs: (I, Q) int arrays [M, antenna]; data: (I, Q) int arrays [symbol, M, antenna]; noise_floor in units
    of 2^-8 LSB^2. Returns noise, power[l], offset[l], gain[l] as the record holds them and out (I, Q) as
    int arrays [layer, symbol, M], with the intermediate values of every unit. reverse_slope negates the slope
    beat, for comparisons with the opposite rotation."""
    layers = item["layers"]
    est = estimate(item, dmrs, noise_floor)
    chan = (est["chan"][0][:, :, :layers], est["chan"][1][:, :, :layers])
    weights = mmse(chan, est["sigma"], est["scale"], layers)
    sign = -1 if reverse_slope else 1
    start = [signed24(sign * value) for value in est["start"]]
    step = [signed24(sign * value) for value in est["step"]]
    out = equalize(item, weights, start, step, data)
    return {"noise": est["noise"], "power": est["power"], "offset": [value & 0xFFFF for value in est["offset"]],
            "gain": [int(value) for value in weights["gain"][:layers]], "out": out, "est": est, "weights": weights}


# a run

def pack_outputs(real, imag):
    """128-bit words of four consecutive subcarriers from I and Q arrays of a multiple of four values."""
    values = (real.astype(np.int64) & 0xFFFF) | ((imag.astype(np.int64) & 0xFFFF) << 16)
    words = []
    for start in range(0, values.size, 4):
        word = 0
        for index in range(4):
            word |= int(values[start + index]) << (32 * index)
        words.append(word)
    return words


def item_output_words(desc, alloc, item, result):
    """{address: word} of the outputs of one item."""
    m = common.RB_SUBCARRIERS * alloc["num_rb"]
    base = common.output_symbol_base(item["ext_cp"], item["slot"])
    real, imag = result["out"]
    words = {}
    for layer in range(alloc["layers"]):
        for symbol in range(real.shape[1]):
            address = alloc["out_addr"][layer] + 4 * (base + symbol) * m
            for offset, word in enumerate(pack_outputs(real[layer, symbol], imag[layer, symbol])):
                words[address + 16 * offset] = word
    return words


def error_plan(case):
    """Outcomes that follow from the error responses a case asks of the memory (its axi_errors list)."""
    plans = {}
    for entry in case.get("axi_errors", []):
        plan = plans.setdefault(entry["cell"], {"items": {}, "masked": [], "lost": set()})
        kind = entry["kind"]
        if kind == "grid_read":
            plan["items"][(entry["desc"], entry["alloc"], entry["slot"])] = records.STATUS_READ_ERROR
        elif kind == "output_write":
            key = (entry["desc"], entry["alloc"], entry["slot"])
            plan["items"][key] = plan["items"].get(key, 0) | records.STATUS_WRITE_ERROR
            plan["masked"].append(error_address(case, entry))
        elif kind == "record_write":
            plan["lost"].add(entry["record"])
        elif kind in ("descriptor_read", "table_read"):
            plan["consumed"] = min(plan.get("consumed", entry["desc"]), entry["desc"])
            plan["fetch_error"] = True
        else:
            raise ValueError(f"unknown axi error kind '{kind}'")
    return plans


def error_address(case, entry):
    """(byte address, bytes) of the transfer that an axi_errors entry makes fail."""
    cell = next(value for value in case["cells"] if value["cell"] == entry["cell"])
    kind = entry["kind"]
    if kind == "record_write":
        return cell["rring_base"] + 64 * (entry["record"] % (1 << cell["rring_log2"])), 64
    if kind == "descriptor_read":
        return cell["dring_base"] + 16 * (entry["desc"] % (1 << cell["dring_log2"])), 16
    desc = cell["descriptors"][entry["desc"]]
    if kind == "table_read":
        return desc["table_addr"], 64
    alloc = desc["allocations"][entry["alloc"]]
    ext_cp = desc["cp"] == "extended"
    if kind == "grid_read":
        first = common.RB_SUBCARRIERS * alloc["slots"][entry["slot"]]["first_rb"]
        return desc["grid_addr"] + common.dmrs_symbol(ext_cp, entry["slot"]) * desc["stride"] + 16 * first, 16
    m = common.RB_SUBCARRIERS * alloc["num_rb"]
    row = common.output_symbol_base(ext_cp, entry["slot"])
    return alloc["out_addr"][entry["layer"]] + 4 * row * m, 4 * common.chunk_length(alloc["num_rb"], 0)


def run_case(case, built, memory, outcomes=None):
    """Expected records, memory words and final register reads of a run of a case.

    Without outcomes every descriptor is consumed and every item of a valid allocation completes, apart from
    what the case's axi_errors decide. For runs whose outcome depends on timing (expiry, abort, dropped
    records), outcomes[cell] gives "items" {(descriptor, allocation, slot): outcome as in
    ykp_ul_records.descriptor_records}, "aborted" (descriptors that end with an aborted summary), "consumed"
    (descriptors consumed, from the first), "dropped" and "lost" (sequence numbers of dropped and lost
    records), and "masked" ((address, bytes) of outputs not compared)."""
    import ykp_ul_gen as gen

    plans = error_plan(case)
    for cell_index, plan in (outcomes or {}).items():
        plans[cell_index] = dict(plans.get(cell_index, {}), **plan, timing=True)
    expected_memory = {}
    by_cell = {}
    apb_end = []
    counts = {}
    for cell in case["cells"]:
        regs = gen.cell_regs(cell)
        plan = plans.get(cell["cell"], {})
        consumed = plan.get("consumed", len(cell["descriptors"]))
        produced = []
        for number, desc in enumerate(cell["descriptors"]):
            for region in gen.output_regions(cell, desc, number):
                first, last = region["base"] - gen.GUARD_BYTES, region["base"] + region["bytes"] + gen.GUARD_BYTES
                for address in range(first, last, 16):
                    expected_memory[address] = (memory.get(address, 0), FULL)
            if number >= consumed:
                continue
            item_outcomes = {(alloc, slot): outcome for (index, alloc, slot), outcome in plan.get("items", {}).items()
                             if index == number}
            results = {}
            if records.descriptor_valid(desc):
                grid = built[(cell["cell"], number)]
                for alloc_index, slot in common.items_of_desc(desc):
                    alloc = desc["allocations"][alloc_index]
                    outcome = item_outcomes.get((alloc_index, slot), records.DONE)
                    if not records.allocation_valid(alloc) or outcome in (records.EXPIRED, records.DROPPED):
                        continue
                    item = common.item_params(desc, alloc_index, slot)
                    dmrs, data = gen.item_samples(grid, item, complex_values=False)
                    result = run_item(item, dmrs, data, regs["NOISE_FLOOR"])
                    results[(alloc_index, slot)] = result

                    # outputs of an aborted item, or of an item whose failing write is not known, may be partly
                    # written, and those of a failed grid read are undefined
                    defined = outcome == records.DONE or (outcome == records.STATUS_WRITE_ERROR and plan.get("masked")
                                                          and not plan.get("timing"))
                    for address, word in item_output_words(desc, alloc, item, result).items():
                        expected_memory[address] = (word, FULL) if defined else (word, 0)
            produced.extend(records.descriptor_records(desc, number, results, item_outcomes,
                                                       number in plan.get("aborted", ())))
        for address, size in plan.get("masked", []):
            for word in range(address - address % 16, address + size, 16):
                if word in expected_memory:
                    expected_memory[word] = (expected_memory[word][0], 0)
        dropped, lost = set(plan.get("dropped", ())), set(plan.get("lost", ()))
        numbered = records.number(produced, dropped=dropped, lost=lost, limit=plan.get("ring_limit"))
        by_cell[cell["cell"]] = numbered
        counts[cell["cell"]] = len(numbered)
        if not plan.get("timing"):
            apb_end.extend(final_reads(cell, produced, numbered, plan))

    memory_lines = [f"{address:010x} {value:032x} {mask:032x}"
                    for address, (value, mask) in sorted(expected_memory.items())]
    return {"memory_lines": memory_lines, "record_lines": records.format_records(by_cell), "record_counts": counts,
            "apb_end": apb_end, "records": by_cell}


def outcomes_from_records(case, observed, ring_sizes=None):
    """Outcomes of a run read back from the item and summary records that the block wrote.

    observed: {cell: [record words]} in sequence order. An item without a record under an aborted summary was
    dropped before issue, and a descriptor with no record at all was not consumed, unless the records filled
    the ring (ring_sizes by cell): then software never read it, and the block dropped every later record
    while it went on with the work."""
    errors = records.STATUS_READ_ERROR | records.STATUS_WRITE_ERROR
    outcomes = {}
    for cell in case["cells"]:
        plan = {"items": {}, "aborted": set(), "consumed": 0, "dropped": set()}
        seen = {}
        summaries = {}
        for words in observed.get(cell["cell"], []):
            word0 = words[0]
            kind, tag, status = (word0 >> 16) & 0xFF, (word0 >> 32) & 0xFFFF, (word0 >> 56) & 0xFF
            if kind == records.REC_ITEM:
                seen[(tag, (word0 >> 48) & 0xF, (word0 >> 52) & 1)] = status
            elif kind in (records.REC_SUMMARY, records.REC_DESC_ERROR):
                summaries[(word0 >> 96) & 0xFFFF] = status
        for number, desc in enumerate(cell["descriptors"]):
            if number not in summaries:
                continue
            plan["consumed"] = number + 1
            if summaries[number] & records.STATUS_ABORTED:
                plan["aborted"].add(number)
            for alloc, slot in common.items_of_desc(desc):
                status = seen.get((desc["tag"], alloc, slot))
                if status is None:
                    if summaries[number] & records.STATUS_ABORTED:
                        plan["items"][(number, alloc, slot)] = records.DROPPED
                elif status & records.STATUS_ABORTED:
                    plan["items"][(number, alloc, slot)] = records.ABORTED
                elif status & records.STATUS_EXPIRED:
                    plan["items"][(number, alloc, slot)] = records.EXPIRED
                elif status & errors:
                    plan["items"][(number, alloc, slot)] = status & errors
        size = (ring_sizes or {}).get(cell["cell"])
        if size is not None and len(observed.get(cell["cell"], [])) >= size:
            plan["ring_limit"] = size
            plan["consumed"] = len(cell["descriptors"])
        # a gap before a record with the overflow flag was dropped, any other gap was lost to a write error
        plan["lost"] = set()
        expected_next = 0
        for words in sorted(observed.get(cell["cell"], []), key=lambda value: value[0] & 0xFFFF):
            sequence = words[0] & 0xFFFF
            gap = set(range(expected_next, sequence))
            if (words[0] >> 24) & 1:
                plan["dropped"] |= gap
            else:
                plan["lost"] |= gap
            expected_next = sequence + 1
        outcomes[cell["cell"]] = plan
    return outcomes


def final_reads(cell, produced, numbered, plan):
    """Register reads after the run: indices, counters, status and interrupt status."""
    import ykp_ul_gen as gen

    base = gen.CELL_BASE[cell["cell"]]
    dropped, lost = plan.get("dropped", ()), plan.get("lost", ())
    fetch_error = plan.get("fetch_error", False)
    lines = []

    def read(name, value, mask=0xFFFFFFFF):
        lines.append(f"R {base + gen.REG[name]:03x} {value & 0xFFFFFFFF:08x} {mask:08x}")

    read("DRING_CONS", plan.get("consumed", len(cell["descriptors"])), 0xFFFF)
    read("RRING_WR", len(numbered), 0xFFFF)
    for name, value in records.cell_counters(produced, dropped, lost).items():
        read(name, value, 0xFFFF)
    enabled = cell["enable"] and not fetch_error
    read("STATUS", (1 if enabled else 0) | (4 if fetch_error else 0) | (8 if lost else 0), 0x3F)
    summary = any(record["kind"] == "summary" for record in numbered)
    status = (1 if summary else 0) | (2 if records.error_produced(produced) else 0) | (4 if fetch_error else 0)
    status |= (8 if lost else 0) | (16 if dropped else 0)
    read("IRQ_STATUS", status, 0x3F)
    return lines

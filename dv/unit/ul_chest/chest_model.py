"""Bit-exact model of the uplink channel estimator, written from its datapath specification."""

import math

SPACING_CONSTANTS = {
    # G: (c0, s_G, kappa wide, mu)
    1: (0, 0, False, 64),
    2: (0, 2, False, 64),
    3: (1, 3, True, 81),
    4: (1, 4, False, 64),
    6: (2, 5, True, 81),
}


def round_half_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


SINE = [round_half_away(16384 * math.sin(math.pi * i / 2048)) for i in range(1025)]


def fold(index):
    if index < 1024:
        return SINE[index]
    if index < 2048:
        return SINE[2048 - index]
    if index < 3072:
        return -SINE[index - 2048]
    return -SINE[4096 - index]


def table_value(index):
    return (fold((index + 1024) % 4096), fold(index))


def reference(num_rb, root, nzc, phase_list):
    """Reference values r(k) as (I, Q) with the reference generator's arithmetic."""
    size = 12 * num_rb
    values = []
    if num_rb <= 2:
        for k in range(size):
            code = (phase_list >> (2 * k)) & 3
            values.append(table_value((512 * (2 * code - 3)) % 4096))
        return values
    recip = (1 << 28) // nzc
    for k in range(size):
        m = k % nzc
        p = (root * m * (m + 1) // 2) % nzc
        fraction = (p * recip) >> 12
        index = (4096 - ((fraction + 8) >> 4)) % 4096
        values.append(table_value(index))
    return values


def rotate_shift(x, y, m):
    hx = rnd(56756 * x, 15)
    hy = rnd(56756 * y, 15)
    table = {
        0: (2 * x, 2 * y),
        1: (hx + y, hy - x),
        2: (x + hy, y - hx),
        3: (2 * y, -2 * x),
        4: (-x + hy, -y - hx),
        5: (-hx + y, -hy - x),
        6: (-2 * x, -2 * y),
        7: (-hx - y, -hy + x),
        8: (-x - hy, -y + hx),
        9: (-2 * y, 2 * x),
        10: (x - hy, y + hx),
        11: (hx - y, hy + x),
    }
    return table[m]


def cordic_step(spacing, iteration):
    return round_half_away(2**28 * math.atan(2.0**-iteration) / (2 * math.pi * spacing))


def slope_step(corr_i, corr_q, spacing):
    if corr_i == 0 and corr_q == 0:
        return 0
    shift = 0
    while not (-(1 << 22) <= (corr_i >> shift) < (1 << 22) and -(1 << 22) <= (corr_q >> shift) < (1 << 22)):
        shift += 1
    x = corr_i >> shift
    y = corr_q >> shift
    acc = 0
    if x < 0:
        half = round_half_away(2**27 / spacing)
        acc = half if corr_q >= 0 else -half
        x, y = -x, -y
    for i in range(22):
        angle = cordic_step(spacing, i)
        if y >= 0:
            x, y, acc = x + (y >> i), y - (x >> i), acc + angle
        else:
            x, y, acc = x - (y >> i), y + (x >> i), acc - angle
    return wrap(rnd(acc, 4), 24)


def noise_weight(spacing, count, neighbours):
    wide = SPACING_CONSTANTS[spacing][2]
    kappa = 1.125 if wide else 1.0
    tau = (2 * spacing**2 + 1) / (3 * spacing**3)
    rho = (spacing**2 - 1) / (2 * (2 * spacing**2 + 1))
    q = 1 - 1 / count - 2 * neighbours * rho / count + 2 * (count - 1) * rho / count**2
    return round_half_away(2**12 * 16 * kappa**2 * tau * q)


def divide(numerator, denominator):
    if denominator == 0:
        return (1 << 40) - 1
    return min(numerator // denominator, (1 << 40) - 1)


def estimate(item, dmrs, ref):
    """dmrs[k][a] = (I, Q) samples, ref[k] = (I, Q); returns slope, est and chan beats."""
    num_rb = item["num_rb"]
    layers = item["layers"]
    spacing = item["spacing"]
    smooth = item["smooth"]
    shifts = item["shift"]
    signs = [-1 if (item["occ_neg"] >> l) & 1 else 1 for l in range(4)]
    centre, s_g, wide, mu = SPACING_CONSTANTS[spacing]
    size = 12 * num_rb
    groups = size // spacing
    half = (smooth - 1) // 2

    # least squares
    z = []
    for k in range(size):
        r_i, r_q = ref[k]
        row = []
        for a in range(4):
            y_i, y_q = dmrs[k][a]
            row.append((rnd(y_i * r_i + y_q * r_q, 13), rnd(y_q * r_i - y_i * r_q, 13)))
        z.append(row)

    # cyclic shift and OCC
    v = [[[None] * size for _ in range(4)] for _ in range(layers)]
    for l in range(layers):
        for k in range(size):
            m = (shifts[l] * k) % 12
            for a in range(4):
                u_i, u_q = rotate_shift(z[k][a][0], z[k][a][1], m)
                v[l][a][k] = (signs[l] * u_i, signs[l] * u_q)

    # despreading
    p = [[[None] * groups for _ in range(4)] for _ in range(layers)]
    for g in range(groups):
        k_g = g * spacing + centre
        inner = k_g >= spacing - 1 and k_g + spacing - 1 <= size - 1
        for l in range(layers):
            for a in range(4):
                total_i = total_q = 0
                if inner:
                    for j in range(-(spacing - 1), spacing):
                        weight = spacing - abs(j)
                        total_i += weight * v[l][a][k_g + j][0]
                        total_q += weight * v[l][a][k_g + j][1]
                else:
                    for i in range(spacing):
                        total_i += spacing * v[l][a][g * spacing + i][0]
                        total_q += spacing * v[l][a][g * spacing + i][1]
                assert -(1 << 23) <= total_i < (1 << 23) and -(1 << 23) <= total_q < (1 << 23)
                p[l][a][g] = (rnd(total_i, s_g + 1), rnd(total_q, s_g + 1))

    # pass 1
    steps = [0, 0, 0, 0]
    for l in range(layers):
        c_i = c_q = 0
        for g in range(1, groups):
            for a in range(4):
                a_i, a_q = p[l][a][g]
                b_i, b_q = p[l][a][g - 1]
                c_i += a_i * b_i + a_q * b_q
                c_q += a_q * b_i - a_i * b_q
        steps[l] = slope_step(c_i, c_q, spacing)
    thetas = [wrap(spacing * s, 24) for s in steps]
    starts = [wrap(-centre * s, 24) for s in steps]
    offsets = [sat(-rnd(steps[l], 8), 16) if l < layers else 0 for l in range(4)]

    # passes 2 and 3
    x = [[[None] * groups for _ in range(4)] for _ in range(layers)]
    for l in range(layers):
        for g in range(groups):
            phase = (-g * thetas[l]) % (1 << 24)
            index = ((phase + (1 << 11)) >> 12) % 4096
            e_i, e_q = table_value(index)
            for a in range(4):
                p_i, p_q = p[l][a][g]
                x[l][a][g] = (rnd(p_i * e_i - p_q * e_q, 14), rnd(p_i * e_q + p_q * e_i, 14))

    def window(g):
        low = max(0, g - half)
        high = min(groups - 1, g + half)
        return low, high, high - low + 1

    def smoothed(l, a, g, recip):
        low, high, count = window(g)
        s_i = sum(x[l][a][i][0] for i in range(low, high + 1))
        s_q = sum(x[l][a][i][1] for i in range(low, high + 1))
        factor = recip(count)
        return rnd(s_i * factor, 15), rnd(s_q * factor, 15)

    def recip_plain(count):
        return round_half_away(2**15 / count)

    def recip_scaled(count):
        return round_half_away(2**15 / ((1.125 if wide else 1.0) * count))

    noise_sum = 0
    power_sums = [0, 0, 0, 0]
    weight_sum = 0
    for g in range(groups):
        count = window(g)[2]
        neighbours = (1 if g >= 1 else 0) + (1 if g <= groups - 2 else 0)
        weight_sum += noise_weight(spacing, count, neighbours)
        for l in range(layers):
            for a in range(4):
                y_i, y_q = smoothed(l, a, g, recip_plain)
                e_i = x[l][a][g][0] - y_i
                e_q = x[l][a][g][1] - y_q
                noise_sum += e_i * e_i + e_q * e_q
                power_sums[l] += y_i * y_i + y_q * y_q
    noise40 = divide(noise_sum << 20, layers * weight_sum)
    powers40 = [divide(power_sums[l] << 10, mu * groups) if l < layers else 0 for l in range(4)]
    noise_f = max(noise40, item["noise_floor"])
    length = max([noise_f] + powers40).bit_length()
    scale = (length - 31) >> 1
    exponent = 8 + 2 * scale
    if exponent >= 1:
        sigma = min(rnd(noise_f, exponent), (1 << 24) - 1)
    else:
        sigma = min(noise_f << (-exponent), (1 << 24) - 1)
    est = {
        "noise": min(noise_f, (1 << 32) - 1),
        "power": [min(pw, (1 << 32) - 1) for pw in powers40],
        "offset": offsets,
    }

    shift = 1 + scale
    chan = []
    for g in range(groups):
        beat = [[(0, 0)] * 4 for _ in range(4)]
        for l in range(layers):
            for a in range(4):
                values = []
                for y in smoothed(l, a, g, recip_scaled):
                    values.append(sat(rnd(y, shift) if shift >= 1 else y << (-shift), 16))
                beat[a][l] = tuple(values)
        chan.append({"chan": beat, "first": g == 0, "last": g == groups - 1})
    # the slope beat carries the turn that takes the slope off the equalized data
    slope = {"start": [wrap(-starts[l], 24) if l < layers else 0 for l in range(4)],
             "step": [wrap(-steps[l], 24) if l < layers else 0 for l in range(4)]}
    return {"slope": slope, "est": est, "chan": chan, "sigma": sigma, "scale": scale}

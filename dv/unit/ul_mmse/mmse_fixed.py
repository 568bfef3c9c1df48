"""Fixed-point weight unit arithmetic, written from the weight unit specification."""

import math

FRAC = 22
LFRAC = 16
SEED_BITS = 6


def rnd(value, shift):
    if shift <= 0:
        return value << -shift
    return (value + (1 << (shift - 1))) >> shift


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def csat(value, bits):
    return (sat(value[0], bits), sat(value[1], bits))


def bitlen(value):
    return value.bit_length() if value >= 0 else (~value).bit_length()


def seed_table():
    return [(2 ** 29 + (129 + 2 * i) // 2) // (129 + 2 * i) for i in range(1 << SEED_BITS)]


SEEDS = seed_table()


def recip(d):
    """y in Q21 close to 2^43 / d for d in [2^21, 2^22)."""
    assert (1 << 21) <= d < (1 << 22)
    y = SEEDS[(d >> 15) & 63]
    for _ in range(2):
        t = rnd(d * y, 21)
        y = rnd(y * ((1 << 23) - t), 22)
    return y


def cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def cmulc(a, b):
    """a times conj(b)"""
    return (a[0] * b[0] + a[1] * b[1], a[1] * b[0] - a[0] * b[1])


def weights(chan, sigma, scale, layers):
    """chan[a][l] as (i, q) ints; returns (weight[l][a], exponent, gain[l] in Q22, internals)."""
    nl = layers
    gram = {}
    for i in range(nl):
        for j in range(i, nl):
            re = im = 0
            for a in range(4):
                p = cmulc(chan[a][i], chan[a][j])
                re += p[0]
                im += p[1]
            gram[(j, i)] = (re, im)
    for i in range(nl):
        gram[(i, i)] = (gram[(i, i)][0] + sigma, 0)

    # column exponents
    e = [(gram[(l, l)][0].bit_length() - 21) >> 1 for l in range(nl)]
    anorm = {}
    for (i, j), v in gram.items():
        s = e[i] + e[j]
        anorm[(i, j)] = (v[0] >> s, v[1] >> s) if s >= 0 else (v[0] << -s, v[1] << -s)
    hn = [[(chan[a][l][0] << (11 - e[l]), chan[a][l][1] << (11 - e[l])) for a in range(4)]
          for l in range(nl)]

    # factorization
    num = {}
    lower = {}
    dia = [0] * nl
    shift = [0] * nl
    rec = [0] * nl
    for j in range(nl):
        acc = 0
        for k in range(j):
            acc += cmulc(num[(j, k)], lower[(j, k)])[0]
        d = anorm[(j, j)][0] - rnd(acc, LFRAC)
        d = max(1, min((1 << 22) - 1, d))
        dia[j] = d
        shift[j] = 22 - d.bit_length()
        rec[j] = recip(d << shift[j])
        for i in range(j + 1, nl):
            re = im = 0
            for k in range(j):
                p = cmulc(num[(i, k)], lower[(j, k)])
                re += p[0]
                im += p[1]
            n = csat((anorm[(i, j)][0] - rnd(re, LFRAC), anorm[(i, j)][1] - rnd(im, LFRAC)), 24)
            num[(i, j)] = n
            lower[(i, j)] = csat((rnd(n[0] * rec[j], 27 - shift[j]), rnd(n[1] * rec[j], 27 - shift[j])), 24)

    # forward substitution
    fwd = [[None] * 4 for _ in range(nl)]
    for i in range(nl):
        for a in range(4):
            re = im = 0
            for k in range(i):
                p = cmul(lower[(i, k)], fwd[k][a])
                re += p[0]
                im += p[1]
            h = hn[i][a]
            fwd[i][a] = csat((h[0] - rnd(re, LFRAC), -h[1] - rnd(im, LFRAC)), 24)

    # diagonal
    cmax = max(shift)
    z = (cmax + 1) >> 1
    mid = [[csat((rnd(fwd[i][a][0] * rec[i], 22 + z - shift[i]),
                  rnd(fwd[i][a][1] * rec[i], 22 + z - shift[i])), 24) for a in range(4)] for i in range(nl)]

    # back substitution
    wn = [[None] * 4 for _ in range(nl)]
    for i in reversed(range(nl)):
        for a in range(4):
            re = im = 0
            for k in range(i + 1, nl):
                p = cmulc(wn[k][a], lower[(k, i)])
                re += p[0]
                im += p[1]
            wn[i][a] = csat((mid[i][a][0] - rnd(re, LFRAC), mid[i][a][1] - rnd(im, LFRAC)), 24)

    # gains
    gain = []
    for i in range(nl):
        acc = 0
        for a in range(4):
            acc += cmul(wn[i][a], hn[i][a])[0]
        gain.append(max(0, min(1 << 22, rnd(acc, 21 - z))))

    # exponent and rounding
    rho = [z - 32 - e[l] - scale for l in range(nl)]
    top = max(max(bitlen(c) for a in range(4) for c in wn[l][a]) + rho[l] for l in range(nl)) - 15
    exponent = max(-32, min(31, top))
    weight = [[(0, 0)] * 4 for _ in range(4)]
    for l in range(nl):
        n = max(-16, min(25, exponent - rho[l]))
        weight[l] = [csat((rnd(c[0], n), rnd(c[1], n)), 16) for c in wn[l]]
    inner = dict(e=e, dia=dia, shift=shift, rec=rec, z=z, wn=wn, lower=lower)
    return weight, exponent, gain, inner


def mean_gain(total, count):
    """total: sum of Q22 gains over count groups; result 1.0 = 32768."""
    b = count.bit_length()
    y = recip(count << (22 - b))
    return max(0, min(32768, rnd(total * y, 28 + b)))

# ============================================================================
# xf_model.py : fixed-point model of the transform engine
# ============================================================================

import numpy as np

N_POINTS = 3780
COEF_FRAC = 14
TWIDDLE_QUARTER = N_POINTS // 4
PEAK_MARGIN = 8
DRY_MARGIN = 14


def quantize(value):
    return int(np.floor(value * (1 << COEF_FRAC) + 0.5))


# Kernel and twiddle constants
KERNEL_COS = {n: [quantize(np.cos(2 * np.pi * m / n)) for m in range(n)] for n in (3, 9)}
KERNEL_SIN = {n: [quantize(np.sin(2 * np.pi * m / n)) for m in range(n)] for n in (3, 9)}
TWIDDLE_TABLE = [quantize(np.cos(2 * np.pi * i / N_POINTS)) for i in range(TWIDDLE_QUARTER + 1)]


def round_coef(product):
    return (product + (1 << (COEF_FRAC - 1))) >> COEF_FRAC


# Kernels on lists of (re, im) integer pairs
def dft_odd(x):
    n = len(x)
    half = (n - 1) // 2
    sums = [(x[i][0] + x[n - i][0], x[i][1] + x[n - i][1]) for i in range(1, half + 1)]
    diffs = [(x[i][0] - x[n - i][0], x[i][1] - x[n - i][1]) for i in range(1, half + 1)]
    out = [None] * n
    out[0] = (x[0][0] + sum(s[0] for s in sums), x[0][1] + sum(s[1] for s in sums))
    for k in range(1, half + 1):
        u_re, u_im = x[0]
        v_re = v_im = 0
        for i in range(1, half + 1):
            c = KERNEL_COS[n][(i * k) % n]
            s = KERNEL_SIN[n][(i * k) % n]
            u_re += round_coef(sums[i - 1][0] * c)
            u_im += round_coef(sums[i - 1][1] * c)
            v_re += round_coef(diffs[i - 1][0] * s)
            v_im += round_coef(diffs[i - 1][1] * s)
        out[k] = (u_re + v_im, u_im - v_re)
        out[n - k] = (u_re - v_im, u_im + v_re)
    return out


W5_A = quantize((np.cos(2 * np.pi / 5) + np.cos(4 * np.pi / 5)) / 2)
W5_B = quantize((np.cos(2 * np.pi / 5) - np.cos(4 * np.pi / 5)) / 2)
W5_SD = quantize(np.sin(2 * np.pi / 5) - np.sin(4 * np.pi / 5))
W5_S2 = quantize(np.sin(4 * np.pi / 5))
W5_SS = quantize(np.sin(2 * np.pi / 5) + np.sin(4 * np.pi / 5))


def rc_pair(v, c):
    return (round_coef(v[0] * c), round_coef(v[1] * c))


def add(a, b):
    return (a[0] + b[0], a[1] + b[1])


def sub(a, b):
    return (a[0] - b[0], a[1] - b[1])


def dft5(x):
    """Winograd form: five constant products."""
    s1, s2 = add(x[1], x[4]), add(x[2], x[3])
    d1, d2 = sub(x[1], x[4]), sub(x[2], x[3])
    t5, t6, dsum = add(s1, s2), sub(s1, s2), add(d1, d2)
    common = add(x[0], rc_pair(t5, W5_A))
    half = rc_pair(t6, W5_B)
    shared = rc_pair(dsum, W5_S2)
    u1, u2 = add(common, half), sub(common, half)
    v1 = add(rc_pair(d1, W5_SD), shared)
    v2 = sub(shared, rc_pair(d2, W5_SS))
    return [add(x[0], t5),
            (u1[0] + v1[1], u1[1] - v1[0]),
            (u2[0] + v2[1], u2[1] - v2[0]),
            (u2[0] - v2[1], u2[1] + v2[0]),
            (u1[0] - v1[1], u1[1] + v1[0])]


SEVENTH = 2 * np.pi / 7
W7_C0 = quantize((np.cos(SEVENTH) + np.cos(2 * SEVENTH) + np.cos(3 * SEVENTH)) / 3)
W7_C1 = quantize(np.cos(SEVENTH) - np.cos(2 * SEVENTH))
W7_C2 = quantize(np.cos(3 * SEVENTH) - np.cos(2 * SEVENTH))
W7_C3 = quantize((np.cos(SEVENTH) + np.cos(3 * SEVENTH) - 2 * np.cos(2 * SEVENTH)) / 3)
W7_S0 = quantize((np.sin(SEVENTH) - np.sin(3 * SEVENTH) + np.sin(2 * SEVENTH)) / 3)
W7_S1 = quantize((np.sin(SEVENTH) - np.sin(2 * SEVENTH)) / 3)
W7_S2 = quantize(-(np.sin(3 * SEVENTH) + np.sin(2 * SEVENTH)) / 3)
W7_S3 = quantize((np.sin(SEVENTH) + np.sin(3 * SEVENTH)) / 3)


def scale2(v):
    return (2 * v[0], 2 * v[1])


def dft7(x):
    """Winograd form: two length-3 convolutions of four constant products each."""
    s1, s2, s3 = add(x[1], x[6]), add(x[2], x[5]), add(x[3], x[4])
    d1, d2, d3 = sub(x[1], x[6]), sub(x[2], x[5]), sub(x[3], x[4])
    c_a = rc_pair(add(add(s1, s2), s3), W7_C0)
    c_b = rc_pair(sub(s1, s3), W7_C1)
    c_c = rc_pair(sub(s2, s3), W7_C2)
    c_d = rc_pair(sub(add(s1, s2), scale2(s3)), W7_C3)
    s_a = rc_pair(sub(add(d1, d2), d3), W7_S0)
    s_b = rc_pair(add(d1, d3), W7_S1)
    s_c = rc_pair(add(d2, d3), W7_S2)
    s_d = rc_pair(sub(d1, d2), W7_S3)
    base = add(x[0], c_a)
    even = {1: add(base, sub(c_b, c_d)),
            3: add(base, sub(sub(scale2(c_d), c_b), c_c)),
            2: add(base, sub(c_c, c_d))}
    odd = {1: add(sub(add(s_a, s_b), scale2(s_c)), s_d),
           3: sub(sub(sub(scale2(s_d), s_a), s_b), s_c),
           2: add(sub(add(s_a, s_c), scale2(s_b)), s_d)}
    out = [None] * 7
    out[0] = add(add(add(x[0], s1), s2), s3)
    for k in (1, 2, 3):
        u, v = even[k], odd[k]
        out[k] = (u[0] + v[1], u[1] - v[0])
        out[7 - k] = (u[0] - v[1], u[1] + v[0])
    return out


def rotate9(v, m):
    """v times exp(-j 2 pi m / 9), one rounding per component."""
    c, s = KERNEL_COS[9][m], KERNEL_SIN[9][m]
    return (round_coef(v[0] * c + v[1] * s), round_coef(v[1] * c - v[0] * s))


def dft9(x):
    """Three 3-point kernels, internal twiddles, three 3-point kernels."""
    inner = [dft_odd([x[3 * n1 + n2] for n1 in range(3)]) for n2 in range(3)]
    out = [None] * 9
    for k1 in range(3):
        column = [inner[n2][k1] if n2 * k1 == 0 else rotate9(inner[n2][k1], n2 * k1)
                  for n2 in range(3)]
        row = dft_odd(column)
        for k2 in range(3):
            out[k1 + 3 * k2] = row[k2]
    return out


def dft4(x):
    s02 = (x[0][0] + x[2][0], x[0][1] + x[2][1])
    d02 = (x[0][0] - x[2][0], x[0][1] - x[2][1])
    s13 = (x[1][0] + x[3][0], x[1][1] + x[3][1])
    d13 = (x[1][0] - x[3][0], x[1][1] - x[3][1])
    return [
        (s02[0] + s13[0], s02[1] + s13[1]),
        (d02[0] + d13[1], d02[1] - d13[0]),
        (s02[0] - s13[0], s02[1] - s13[1]),
        (d02[0] - d13[1], d02[1] + d13[0]),
    ]


def dft15(x):
    inner = [[None] * 5 for _ in range(3)]
    for d in range(5):
        column = dft_odd([x[(5 * c + 3 * d) % 15] for c in range(3)])
        for kc in range(3):
            inner[kc][d] = column[kc]
    out = [None] * 15
    for kc in range(3):
        row = dft5(inner[kc])
        for kd in range(5):
            out[(10 * kc + 6 * kd) % 15] = row[kd]
    return out


# Pass geometry: (P, Q, first kernel, second kernel, alpha, beta)
PASS_A = (7, 9, dft7, dft9, 36, 28)
PASS_B = (4, 15, dft4, dft15, 45, 16)


def swap(v):
    return (v[1], v[0])


def peak_shift(words):
    acc = 0
    for re, im in words:
        acc |= (re ^ (re >> 15)) | (im ^ (im >> 15))
    return max(0, acc.bit_length() - PEAK_MARGIN)


def twiddle(e, inverse):
    q = TWIDDLE_QUARTER
    if e <= q:
        c, s = TWIDDLE_TABLE[e], TWIDDLE_TABLE[q - e]
    elif e <= 2 * q:
        c, s = -TWIDDLE_TABLE[2 * q - e], TWIDDLE_TABLE[e - q]
    elif e <= 3 * q:
        c, s = -TWIDDLE_TABLE[e - 2 * q], -TWIDDLE_TABLE[3 * q - e]
    else:
        c, s = TWIDDLE_TABLE[4 * q - e], -TWIDDLE_TABLE[e - 3 * q]
    return c, (-s if inverse else s)


def group(values, geometry, inverse):
    p, q, first, second, alpha, beta = geometry
    size = p * q
    if inverse:
        values = [swap(v) for v in values]
    middle = [[None] * q for _ in range(p)]
    for b in range(q):
        column = first([values[(q * a + p * b) % size] for a in range(p)])
        for ka in range(p):
            middle[ka][b] = column[ka]
    out = [None] * size
    for ka in range(p):
        row = second(middle[ka])
        for kb in range(q):
            out[(alpha * ka + beta * kb) % size] = swap(row[kb]) if inverse else row[kb]
    return out


def fold(value):
    return value if value >= 0 else -value - 1


def run_pass(buf, pass_a, inverse, with_twiddle):
    """The first pass of a job measures its own output peak in a dry run."""
    geometry = PASS_A if pass_a else PASS_B
    groups, size = (60, 63) if pass_a else (63, 60)
    outputs = []
    for g in range(groups):
        addr = [(60 * m + g) if pass_a else (60 * g + m) for m in range(size)]
        outputs.append((addr, group([buf[a] for a in addr], geometry, inverse)))
    if with_twiddle:
        acc = 0
        for _, out in outputs:
            for re, im in out:
                acc |= fold(re) | fold(im)
        shift = max(0, acc.bit_length() - DRY_MARGIN)
    else:
        shift = peak_shift(buf)
    half = (1 << (shift - 1)) if shift else 0
    new = list(buf)
    for g, (addr, out) in enumerate(outputs):
        for k in range(size):
            re = (out[k][0] + half) >> shift
            im = (out[k][1] + half) >> shift
            c, s = twiddle(g * k, inverse) if with_twiddle else (1 << COEF_FRAC, 0)
            t_re = round_coef(re * c + im * s)
            t_im = round_coef(im * c - re * s)
            assert -32768 <= t_re < 32768 and -32768 <= t_im < 32768, "overflow"
            new[addr[k]] = (t_re, t_im)
    return new, shift


def forward(buf, exp=0):
    """Natural order in, X[k1 + 63 k2] at 60 k1 + k2 out, value = word * 2^exp."""
    buf, s1 = run_pass(buf, True, False, True)
    buf, s2 = run_pass(buf, False, False, False)
    return buf, exp + s1 + s2


def inverse(buf, exp=0):
    """Forward output order in, unnormalized inverse in natural order out."""
    buf, s1 = run_pass(buf, False, True, True)
    buf, s2 = run_pass(buf, True, True, False)
    return buf, exp + s1 + s2


def output_index():
    """Location of transform bin k."""
    k = np.arange(N_POINTS)
    return 60 * (k % 63) + k // 63


def to_complex(buf, exp):
    return np.array([complex(r, i) for r, i in buf]) * (2.0 ** exp)


def sqnr_db(reference, measured):
    err = np.sum(np.abs(reference - measured) ** 2)
    return 10 * np.log10(np.sum(np.abs(reference) ** 2) / max(err, 1e-30))

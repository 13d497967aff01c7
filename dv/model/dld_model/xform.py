# ============================================================================
# xform.py : transform engine data order and reference passes
# ============================================================================
"""The engine computes a 3,780-point DFT as 60 x 63 by Cooley-Tukey, with
n = 60 n1 + n2 on input and X[k1 + 63 k2] left at location 60 k1 + k2. The
inverse takes that order and returns natural order. The fixed-point jobs at
the end of this file are bit-exact to the transform engine specification,
sections 4 and 5."""

import numpy as np

N      = 3780
N1     = 63     # inner transform of pass A, stride 60
N2     = 60     # inner transform of pass B, contiguous


def output_location(k):
    """Buffer location that holds carrier k after a forward transform."""
    k = np.asarray(k)
    return 60 * (k % 63) + k // 63


def location_carrier(location):
    location = np.asarray(location)
    return location // 60 + 63 * (location % 60)


def forward_order(x):
    """Forward DFT left in the engine's output order."""
    spectrum = np.fft.fft(x)
    out = np.empty(N, dtype=complex)
    out[output_location(np.arange(N))] = spectrum
    return out


def inverse_from_order(buffer):
    """Inverse DFT of a buffer in output order, natural order out, with the
    engine's convention of no 1/N factor."""
    spectrum = np.asarray(buffer)[output_location(np.arange(N))]
    return np.fft.ifft(spectrum) * N


def forward_passes(x):
    """Pass A (63 points at stride 60, twiddles) then pass B (60 contiguous
    points), float, in place in one buffer."""
    buffer = np.asarray(x, dtype=complex).copy()
    n2 = np.arange(N2)
    k1 = np.arange(N1)

    # Pass A: group n2 holds x[60 n1 + n2], written back at 60 k1 + n2
    groups = buffer.reshape(N1, N2)
    inner = np.fft.fft(groups, axis=0)
    inner *= np.exp(-2j * np.pi * np.outer(k1, n2) / N)
    buffer = inner.reshape(-1)

    # Pass B: contiguous group k1 of 60 points, X[k1 + 63 k2] at 60 k1 + k2
    groups = buffer.reshape(N1, N2)
    return np.fft.fft(groups, axis=1).reshape(-1)


def sqnr_db(reference, result):
    error = np.asarray(result) - np.asarray(reference)
    return 10 * np.log10(np.sum(np.abs(reference) ** 2) / np.sum(np.abs(error) ** 2))


# ============================================================================
# Fixed-point engine
# ============================================================================
def q14(value):
    return int(np.floor(2 ** 14 * value + 0.5))


KERNEL_COS = {n: [q14(np.cos(2 * np.pi * m / n)) for m in range(n)] for n in (3, 9)}
KERNEL_SIN = {n: [q14(np.sin(2 * np.pi * m / n)) for m in range(n)] for n in (3, 9)}
TWIDDLE = [q14(np.cos(2 * np.pi * i / N)) for i in range(946)]

U5 = 2 * np.pi / 5
W5_A = q14((np.cos(U5) + np.cos(2 * U5)) / 2)
W5_B = q14((np.cos(U5) - np.cos(2 * U5)) / 2)
W5_SD = q14(np.sin(U5) - np.sin(2 * U5))
W5_S2 = q14(np.sin(2 * U5))
W5_SS = q14(np.sin(U5) + np.sin(2 * U5))

U7 = 2 * np.pi / 7
C7 = [np.cos(m * U7) for m in range(4)]
S7 = [np.sin(m * U7) for m in range(4)]
W7_C0 = q14((C7[1] + C7[2] + C7[3]) / 3)
W7_C1 = q14(C7[1] - C7[2])
W7_C2 = q14(C7[3] - C7[2])
W7_C3 = q14((C7[1] + C7[3] - 2 * C7[2]) / 3)
W7_S0 = q14((S7[1] - S7[3] + S7[2]) / 3)
W7_S1 = q14((S7[1] - S7[2]) / 3)
W7_S2 = q14(-(S7[3] + S7[2]) / 3)
W7_S3 = q14((S7[1] + S7[3]) / 3)


def rc(values, constant):
    """Constant product with rounding, per component of integer arrays."""
    return (values * constant + (1 << 13)) >> 14


def twiddle(t):
    if t <= 945:
        return TWIDDLE[t], TWIDDLE[945 - t]
    if t <= 1890:
        return -TWIDDLE[1890 - t], TWIDDLE[t - 945]
    if t <= 2835:
        return -TWIDDLE[t - 1890], -TWIDDLE[2835 - t]
    return TWIDDLE[3780 - t], -TWIDDLE[t - 2835]


def odd_kernel(re, im, n):
    """re, im: integer arrays with the kernel input on the last axis."""
    h = (n - 1) // 2
    s_re = [re[..., i] + re[..., n - i] for i in range(1, h + 1)]
    s_im = [im[..., i] + im[..., n - i] for i in range(1, h + 1)]
    d_re = [re[..., i] - re[..., n - i] for i in range(1, h + 1)]
    d_im = [im[..., i] - im[..., n - i] for i in range(1, h + 1)]
    out_re = [None] * n
    out_im = [None] * n
    out_re[0] = re[..., 0] + sum(s_re)
    out_im[0] = im[..., 0] + sum(s_im)
    for k in range(1, h + 1):
        u_re = re[..., 0] + sum(rc(s_re[i - 1], KERNEL_COS[n][i * k % n]) for i in range(1, h + 1))
        u_im = im[..., 0] + sum(rc(s_im[i - 1], KERNEL_COS[n][i * k % n]) for i in range(1, h + 1))
        v_re = sum(rc(d_re[i - 1], KERNEL_SIN[n][i * k % n]) for i in range(1, h + 1))
        v_im = sum(rc(d_im[i - 1], KERNEL_SIN[n][i * k % n]) for i in range(1, h + 1))
        out_re[k], out_im[k] = u_re + v_im, u_im - v_re
        out_re[n - k], out_im[n - k] = u_re - v_im, u_im + v_re
    return np.stack(out_re, axis=-1), np.stack(out_im, axis=-1)


def _pair_outputs(x0, u, v):
    """X[k] and X[N-k] of the pair-symmetric form from complex U_k and V_k."""
    return ((u[0] + v[1], u[1] - v[0]), (u[0] - v[1], u[1] + v[0]))


def kernel5(re, im):
    """Winograd's 5-point kernel, five constant products."""
    x = [(re[..., i], im[..., i]) for i in range(5)]
    s1 = (x[1][0] + x[4][0], x[1][1] + x[4][1])
    s2 = (x[2][0] + x[3][0], x[2][1] + x[3][1])
    d1 = (x[1][0] - x[4][0], x[1][1] - x[4][1])
    d2 = (x[2][0] - x[3][0], x[2][1] - x[3][1])
    e = [x[0][c] + rc(s1[c] + s2[c], W5_A) for c in (0, 1)]
    f = [rc(s1[c] - s2[c], W5_B) for c in (0, 1)]
    g = [rc(d1[c] + d2[c], W5_S2) for c in (0, 1)]
    u1 = [e[c] + f[c] for c in (0, 1)]
    u2 = [e[c] - f[c] for c in (0, 1)]
    v1 = [rc(d1[c], W5_SD) + g[c] for c in (0, 1)]
    v2 = [g[c] - rc(d2[c], W5_SS) for c in (0, 1)]
    out = [None] * 5
    out[0] = (x[0][0] + s1[0] + s2[0], x[0][1] + s1[1] + s2[1])
    out[1], out[4] = _pair_outputs(x[0], u1, v1)
    out[2], out[3] = _pair_outputs(x[0], u2, v2)
    return (np.stack([o[0] for o in out], axis=-1), np.stack([o[1] for o in out], axis=-1))


def kernel7(re, im):
    """Winograd's 7-point kernel, two length-3 convolutions of four products."""
    x = [(re[..., i], im[..., i]) for i in range(7)]
    s = [None] + [tuple(x[i][c] + x[7 - i][c] for c in (0, 1)) for i in (1, 2, 3)]
    d = [None] + [tuple(x[i][c] - x[7 - i][c] for c in (0, 1)) for i in (1, 2, 3)]
    ca = [rc(s[1][c] + s[2][c] + s[3][c], W7_C0) for c in (0, 1)]
    cb = [rc(s[1][c] - s[3][c], W7_C1) for c in (0, 1)]
    cc = [rc(s[2][c] - s[3][c], W7_C2) for c in (0, 1)]
    cd = [rc(s[1][c] + s[2][c] - 2 * s[3][c], W7_C3) for c in (0, 1)]
    sa = [rc(d[1][c] + d[2][c] - d[3][c], W7_S0) for c in (0, 1)]
    sb = [rc(d[1][c] + d[3][c], W7_S1) for c in (0, 1)]
    sc = [rc(d[2][c] + d[3][c], W7_S2) for c in (0, 1)]
    sd = [rc(d[1][c] - d[2][c], W7_S3) for c in (0, 1)]
    e = [x[0][c] + ca[c] for c in (0, 1)]
    u = {1: [e[c] + (cb[c] - cd[c]) for c in (0, 1)],
         2: [e[c] + (cc[c] - cd[c]) for c in (0, 1)],
         3: [e[c] + (2 * cd[c] - cb[c] - cc[c]) for c in (0, 1)]}
    v = {1: [sa[c] + sb[c] - 2 * sc[c] + sd[c] for c in (0, 1)],
         2: [sa[c] - 2 * sb[c] + sc[c] + sd[c] for c in (0, 1)],
         3: [2 * sd[c] - sa[c] - sb[c] - sc[c] for c in (0, 1)]}
    out = [None] * 7
    out[0] = tuple(x[0][c] + s[1][c] + s[2][c] + s[3][c] for c in (0, 1))
    for k in (1, 2, 3):
        out[k], out[7 - k] = _pair_outputs(x[0], u[k], v[k])
    return (np.stack([o[0] for o in out], axis=-1), np.stack([o[1] for o in out], axis=-1))


def kernel9(re, im):
    """Three 3-point kernels, internal twiddles, three 3-point kernels."""
    y_re = np.zeros(re.shape, dtype=np.int64)
    y_im = np.zeros(im.shape, dtype=np.int64)
    for n2 in range(3):
        t_re, t_im = odd_kernel(re[..., n2::3], im[..., n2::3], 3)     # over n1
        for k1 in range(3):
            t = n2 * k1
            a_re, a_im = t_re[..., k1], t_im[..., k1]
            if t:
                c, s = KERNEL_COS[9][t], KERNEL_SIN[9][t]
                a_re, a_im = ((a_re * c + a_im * s + (1 << 13)) >> 14,
                              (a_im * c - a_re * s + (1 << 13)) >> 14)
            y_re[..., 3 * k1 + n2] = a_re
            y_im[..., 3 * k1 + n2] = a_im
    out_re = np.zeros(re.shape, dtype=np.int64)
    out_im = np.zeros(im.shape, dtype=np.int64)
    for k1 in range(3):
        z_re, z_im = odd_kernel(y_re[..., 3 * k1:3 * k1 + 3], y_im[..., 3 * k1:3 * k1 + 3], 3)
        for k2 in range(3):
            out_re[..., k1 + 3 * k2] = z_re[..., k2]
            out_im[..., k1 + 3 * k2] = z_im[..., k2]
    return out_re, out_im


def kernel4(re, im):
    s02 = (re[..., 0] + re[..., 2], im[..., 0] + im[..., 2])
    d02 = (re[..., 0] - re[..., 2], im[..., 0] - im[..., 2])
    s13 = (re[..., 1] + re[..., 3], im[..., 1] + im[..., 3])
    d13 = (re[..., 1] - re[..., 3], im[..., 1] - im[..., 3])
    # X1 = d02 - j d13, X3 = d02 + j d13
    out_re = [s02[0] + s13[0], d02[0] + d13[1], s02[0] - s13[0], d02[0] - d13[1]]
    out_im = [s02[1] + s13[1], d02[1] - d13[0], s02[1] - s13[1], d02[1] + d13[0]]
    return np.stack(out_re, axis=-1), np.stack(out_im, axis=-1)


def kernel15(re, im):
    index = np.array([[(5 * c + 3 * d) % 15 for c in range(3)] for d in range(5)])
    t_re, t_im = odd_kernel(re[..., index], im[..., index], 3)          # [..., d, kc]
    t_re = np.swapaxes(t_re, -1, -2)
    t_im = np.swapaxes(t_im, -1, -2)                                    # [..., kc, d]
    z_re, z_im = kernel5(t_re, t_im)                                    # [..., kc, kd]
    out_re = np.zeros(re.shape, dtype=np.int64)
    out_im = np.zeros(im.shape, dtype=np.int64)
    for kc in range(3):
        for kd in range(5):
            out_re[..., (10 * kc + 6 * kd) % 15] = z_re[..., kc, kd]
            out_im[..., (10 * kc + 6 * kd) % 15] = z_im[..., kc, kd]
    return out_re, out_im


PASSES = {
    # groups, P, Q, output map coefficients
    "A": (60, 7, 9, (36, 28), 63),
    "B": (63, 4, 15, (45, 16), 60),
}


def _kernel(re, im, size):
    kernels = {4: kernel4, 7: kernel7, 9: kernel9, 15: kernel15}
    return kernels[size](re, im)


def pass_outputs(buffer_re, buffer_im, name, inverse):
    """Kernel outputs Z of every group before scaling, as (re, im) arrays
    indexed [group, k], and the buffer locations they go to."""
    groups, p, q, (ca, cb), size = PASSES[name]
    g = np.arange(groups)[:, None]
    m = np.arange(size)[None, :]
    location = 60 * m + g if name == "A" else 60 * g + m
    re = buffer_re[location]
    im = buffer_im[location]
    if inverse:
        re, im = im, re

    # First kernel over a for each b, then second over b for each ka
    index = np.array([[(q * a + p * b) % size for a in range(p)] for b in range(q)])
    y_re, y_im = _kernel(re[:, index], im[:, index], p)                 # [g, b, ka]
    y_re = np.swapaxes(y_re, 1, 2)
    y_im = np.swapaxes(y_im, 1, 2)                                      # [g, ka, b]
    z_re, z_im = _kernel(y_re, y_im, q)                                 # [g, ka, kb]
    out_re = np.zeros((groups, size), dtype=np.int64)
    out_im = np.zeros((groups, size), dtype=np.int64)
    for ka in range(p):
        for kb in range(q):
            k = (ca * ka + cb * kb) % size
            out_re[:, k] = z_re[:, ka, kb]
            out_im[:, k] = z_im[:, ka, kb]
    if inverse:
        out_re, out_im = out_im, out_re
    k = np.arange(size)[None, :]
    out_location = 60 * k + g if name == "A" else 60 * g + k
    return out_re, out_im, out_location


def peak_or(*arrays):
    value = 0
    for array in arrays:
        folded = np.where(array >= 0, array, -array - 1)
        value |= int(np.bitwise_or.reduce(folded.reshape(-1)))
    return value


def run_pass(buffer_re, buffer_im, name, inverse, shift, first):
    out_re, out_im, location = pass_outputs(buffer_re, buffer_im, name, inverse)
    if shift:
        out_re = (out_re + (1 << (shift - 1))) >> shift
        out_im = (out_im + (1 << (shift - 1))) >> shift
    if first:
        groups = out_re.shape[0]
        t = np.arange(groups)[:, None] * np.arange(out_re.shape[1])[None, :]
        table = np.array([twiddle(v) for v in range(3659)])
        c = table[t, 0]
        s = table[t, 1] * (-1 if inverse else 1)
        out_re, out_im = (((out_re * c + out_im * s + (1 << 13)) >> 14),
                          ((out_im * c - out_re * s + (1 << 13)) >> 14))
    new_re = buffer_re.copy()
    new_im = buffer_im.copy()
    new_re[location.reshape(-1)] = out_re.reshape(-1)
    new_im[location.reshape(-1)] = out_im.reshape(-1)
    return new_re, new_im


def engine_job(words, exponent, inverse=False):
    """One FWD or INV job on 3,780 (re, im) words. Returns the new buffer as
    an (N, 2) integer array and the result exponent."""
    words = np.asarray(words, dtype=np.int64)
    buffer_re, buffer_im = words[:, 0].copy(), words[:, 1].copy()
    first, second = ("B", "A") if inverse else ("A", "B")

    out_re, out_im, _ = pass_outputs(buffer_re, buffer_im, first, inverse)
    shift_first = max(0, peak_or(out_re, out_im).bit_length() - 14)
    buffer_re, buffer_im = run_pass(buffer_re, buffer_im, first, inverse, shift_first, True)

    shift_second = max(0, peak_or(buffer_re, buffer_im).bit_length() - 8)
    buffer_re, buffer_im = run_pass(buffer_re, buffer_im, second, inverse, shift_second, False)
    return np.stack([buffer_re, buffer_im], axis=1), exponent + shift_first + shift_second


def forward(words, exponent=0):
    """FWD job on a list of (re, im) words: (words in output order, exponent)."""
    out, result_exp = engine_job(words, exponent)
    return [(int(re), int(im)) for re, im in out], result_exp


def inverse(words, exponent=0):
    """INV job on a list of (re, im) words in output order."""
    out, result_exp = engine_job(words, exponent, inverse=True)
    return [(int(re), int(im)) for re, im in out], result_exp


def to_complex(words, exponent):
    return np.array([complex(re, im) for re, im in words]) * (2.0 ** exponent)

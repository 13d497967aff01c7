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


KERNEL_COS = {n: [q14(np.cos(2 * np.pi * m / n)) for m in range(n)] for n in (3, 5, 7, 9)}
KERNEL_SIN = {n: [q14(np.sin(2 * np.pi * m / n)) for m in range(n)] for n in (3, 5, 7, 9)}
TWIDDLE = [q14(np.cos(2 * np.pi * i / N)) for i in range(946)]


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
    z_re, z_im = odd_kernel(t_re, t_im, 5)                              # [..., kc, kd]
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
    if size == 4:
        return kernel4(re, im)
    if size == 15:
        return kernel15(re, im)
    return odd_kernel(re, im, size)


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

# ============================================================================
# eq_model.py : bit-exact equalizer and deinterleaver reference
# ============================================================================

import numpy as np

BODY_LEN = 3780
SI_LEN = 36
H_ROUND = 4
NOISE_FRAC = 0
EXP_BIAS = 9
GAIN_NUM = 1066
POW_MAX = (1 << 24) - 1


def phys_addr(k):
    """Engine location of carrier k in the forward output order."""
    return 60 * (k % 63) + k // 63


def seed(i):
    return ((1 << 19) // (129 + 2 * i) + 1) // 2


def lead(v):
    return v.bit_length() - 1 if v > 0 else 0


def sat(v, bits):
    hi = (1 << (bits - 1)) - 1
    return max(-hi - 1, min(hi, v))


def round_h(x):
    return min((x + (1 << (H_ROUND - 1))) >> H_ROUND, 2047)


def noise_mant(noise_var, h_exp):
    shift = -NOISE_FRAC - 2 * h_exp
    if shift >= 0:
        wide = (noise_var << shift) if shift < 24 else (0 if noise_var == 0 else POW_MAX + 1)
    else:
        wide = noise_var >> (-shift)
    return min(wide, POW_MAX)


def recip(d):
    p = lead(d)
    norm = (d << (24 - p)) & ((1 << 25) - 1)
    mant = norm >> 13
    r0 = seed((norm >> 18) & 63)
    est = mant * r0
    corr = (((1 << 23) - est) & 0xFFFFFF) >> 11 & 0xFFF
    refined = (r0 * corr) & 0xFFFFFF
    return (((refined + 1024) & 0xFFFFFF) >> 11) & 0xFFF, p


def shift_sat(v, shift):
    shift = max(-31, min(18, shift))
    v = v << shift if shift >= 0 else v >> (-shift)
    return sat(v, 18)


def equalize(y, h, ey, h_exp, nm):
    """One carrier: y, h as (re, im) integer pairs. Returns (re, im, csi)."""
    yr, yi = y
    hr, hi = h
    power = hr * hr + hi * hi
    d = power + nm
    cross_re = yr * hr + yi * hi
    cross_im = yi * hr - yr * hi
    if power == 0:
        csi = 0
    elif nm == 0 or lead(power) - lead(nm) > 15:
        csi = 15
    else:
        csi = max(0, lead(power) - lead(nm))
    if d == 0:
        return 0, 0, csi
    r, p = recip(d)
    r = (r * GAIN_NUM) >> 10
    shift = (ey - h_exp + EXP_BIAS) - p
    outs = []
    for c in (cross_re, cross_im):
        scaled = shift_sat(c, shift)
        outs.append(sat((scaled * r + (1 << 13)) >> 14, 14))
    return outs[0], outs[1], csi


def si_metric(syms, bits):
    """syms: 36 (re, im) pairs; bits: 72-bit pattern integer."""
    total = 0
    for s, (re, im) in enumerate(syms):
        total += -re if (bits >> (2 * s)) & 1 else re
        total += -im if (bits >> (2 * s + 1)) & 1 else im
    return total


def si_decide(syms, patterns, mapping, thresh):
    """Best valid pattern, lowest index on a tie. Returns (found, index)."""
    best = None
    for p, bits in enumerate(patterns):
        if not mapping[p]["valid"]:
            continue
        m = si_metric(syms, bits)
        if best is None or m > best[0]:
            best = (m, p)
    if best is None:
        return False, None
    return best[0] >= 4 * thresh, best[1]


class Frame:
    """Engine contents and expected output of one OUTPUT step."""

    def __init__(self, h_store, h_exp, body, ey, noise_var, perm, lost=False):
        self.nm = noise_mant(noise_var, h_exp)
        self.syms = []
        for j in range(BODY_LEN):
            k = perm[j]
            if lost:
                self.syms.append((0, 0, 0))
            else:
                self.syms.append(equalize(body[k], h_store[k], ey, h_exp, self.nm))


def store_h(cfr):
    """cfr: list of (re, im) 16-bit integers per carrier."""
    return [(round_h(re), round_h(im)) for re, im in cfr]


def to_int16(z, exp):
    """Quantize complex array z to 16-bit mantissas with block exponent exp."""
    scaled = z / (2.0 ** exp)
    re = np.clip(np.round(scaled.real), -32768, 32767).astype(int)
    im = np.clip(np.round(scaled.imag), -32768, 32767).astype(int)
    return [(int(a), int(b)) for a, b in zip(re, im)]


def block_exp(z, bits=15):
    """Smallest exponent that fits z in signed 16 bits."""
    peak = max(np.max(np.abs(z.real)), np.max(np.abs(z.imag)))
    exp = int(np.ceil(np.log2(peak / (2 ** bits - 1))))
    return exp


QAM4_LEVEL = 2896
QAM16_STEP = 1295
QAM64_STEP = 632
REF_LOG_Q8 = 9183
DB_PER_OCTAVE = 12330


def log_frac(i):
    return round(256 * np.log2(1 + i / 32))


def axis_error(x, qam):
    m = abs(x)
    if qam == 2:
        level = 3 * QAM16_STEP if m >= 2 * QAM16_STEP else QAM16_STEP
    elif qam == 4:
        level = QAM64_STEP * (7 if m >= 6 * QAM64_STEP else 5 if m >= 4 * QAM64_STEP
                              else 3 if m >= 2 * QAM64_STEP else 1)
    else:
        level = QAM4_LEVEL
    return m - level


def mer_q8(data_syms, qam):
    """data_syms: (re, im) of one frame's data symbols. Returns mer_db_q8."""
    energy = sum(axis_error(re, qam) ** 2 + axis_error(im, qam) ** 2 for re, im in data_syms)
    p = lead(energy)
    norm = (energy << (39 - p)) & ((1 << 40) - 1)
    log_q8 = 256 * p + log_frac((norm >> 34) & 31)
    v = ((REF_LOG_Q8 - log_q8) * DB_PER_OCTAVE) >> 12
    return max(0, min(0xFFFF, v))

# ============================================================================
# eq.py : MMSE equalizer, SI decoding and MER
# ============================================================================
"""Bit-exact to the equalizer specification, sections 4 to 7. Carriers are
given in the order dld_fdi presents them."""

import math

import numpy as np

SEED = [((1 << 19) // (129 + 2 * i) + 1) // 2 for i in range(64)]
MER_LOG = [round(256 * math.log2(1 + f / 32)) for f in range(32)]


def floor_log2(value):
    return value.bit_length() - 1 if value > 0 else 0


def shift(value, amount):
    """Left shift by amount, or floor right shift when negative."""
    return value << amount if amount >= 0 else value >> -amount


def saturate(value, bits):
    limit = 1 << (bits - 1)
    return max(-limit, min(limit - 1, value))


# ============================================================================
# H store and frame constants
# ============================================================================
def h_store(cfr_words):
    """12-bit H mantissas per carrier from 3,780 engine words in carrier order."""
    return [(min((re + 8) >> 4, 2047), min((im + 8) >> 4, 2047)) for re, im in cfr_words]


def noise_mantissa(noise_var, e_h):
    power = -8 - 2 * e_h
    if noise_var and power >= 24:
        return (1 << 24) - 1
    return min(shift(noise_var, power), (1 << 24) - 1)


# ============================================================================
# One carrier
# ============================================================================
def equalize(y, h, n_m, e_y, e_h):
    """(re, im, csi) of one carrier, y and h as (re, im) integer pairs."""
    y_re, y_im = y
    h_re, h_im = h
    p_h = h_re * h_re + h_im * h_im
    d = p_h + n_m
    c_re = y_re * h_re + y_im * h_im
    c_im = y_im * h_re - y_re * h_im
    p = floor_log2(d)

    if p_h == 0:
        csi = 0
    elif n_m == 0:
        csi = 15
    else:
        diff = floor_log2(p_h) - floor_log2(n_m)
        csi = 15 if diff > 15 else 0 if diff < 0 else diff

    if d == 0:
        return 0, 0, csi

    m_full = d << (24 - p)
    m = m_full >> 13
    index = (m_full >> 18) & 0x3F
    r0 = SEED[index]
    e = ((((1 << 23) - m * r0) % (1 << 24)) >> 11) & 0xFFF
    r = (((r0 * e + 1024) % (1 << 24)) >> 11) & 0xFFF

    s = max(-31, min(18, e_y - e_h + 15 - p))
    s_re = saturate(shift(c_re, s), 18)
    s_im = saturate(shift(c_im, s), 18)
    re = saturate((s_re * r + (1 << 13)) >> 14, 14)
    im = saturate((s_im * r + (1 << 13)) >> 14, 14)
    return re, im, csi


# ============================================================================
# SI decision
# ============================================================================
def si_decide(si_symbols, patterns, mode_map, si_thresh):
    """(best pattern or None) from 36 (re, im) symbols. patterns are 72-bit
    integers and mode_map the 64 map words."""
    best = None
    best_metric = None
    for p in range(64):
        if not mode_map[p] >> 31 & 1:
            continue
        metric = 0
        for s, (re, im) in enumerate(si_symbols):
            metric += -re if patterns[p] >> (2 * s) & 1 else re
            metric += -im if patterns[p] >> (2 * s + 1) & 1 else im
        if best_metric is None or metric > best_metric:
            best, best_metric = p, metric
    if best is None or best_metric < 4 * si_thresh:
        return None
    return best


# ============================================================================
# MER
# ============================================================================
LEVELS = {1: (2896,), 2: (1295, 3885), 4: (632, 1896, 3160, 4424)}
DECISIONS = {1: (), 2: (2590,), 4: (1264, 2528, 3792)}


def slice_axis(value, qam):
    magnitude = abs(value)
    levels = LEVELS[qam]
    level = levels[0]
    for decision, outer in zip(DECISIONS[qam], levels[1:]):
        if magnitude >= decision:
            level = outer
    return level if value >= 0 else -level


def mer_db_q8(symbols, qam):
    """mer_db_q8 of a frame of data symbols (re, im), qam a dld_qam_e code
    of 4, 16 or 64QAM, None when the register keeps its value."""
    if qam not in LEVELS:
        return None
    energy = 0
    for re, im in symbols:
        energy += (re - slice_axis(re, qam)) ** 2 + (im - slice_axis(im, qam)) ** 2
    if energy == 0:
        raise ValueError("MER of an error-free frame is not specified")
    q = floor_log2(energy)
    fraction = shift(energy, 5 - q) & 0x1F
    level = 256 * q + MER_LOG[fraction]
    return max(0, min(65535, ((9183 - level) * 12330) >> 12))


def float_equalize(y, h, noise):
    """round(4,096 Y H* / (|H|^2 + N)) for the relative-error check."""
    y = np.asarray(y)
    h = np.asarray(h)
    return np.round(4096 * y * np.conj(h) / (np.abs(h) ** 2 + noise))

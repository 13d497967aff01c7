# ============================================================================
# eq.py : MMSE equalizer, SI decoding and MER
# ============================================================================
"""Bit-exact to the equalizer specification, sections 4 to 7. Carriers are
given in the order dld_fdi presents them."""

import math

import numpy as np

from . import xform

BODY_LEN  = 3780
SI_LEN    = 36
H_BITS    = 12
EXP_BIAS  = 9
GAIN_NUM  = 1066
POW_MAX   = (1 << 24) - 1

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


def phys_addr(k):
    """Engine location of carrier k after a forward transform."""
    return int(xform.output_location(k))


# ============================================================================
# H store and frame constants
# ============================================================================
def fold(value):
    return value if value >= 0 else -value - 1


def h_store(cfr_words):
    """(12-bit H mantissas per carrier, store shift) from 3,780 engine words
    in carrier order. The store exponent eH is the CFR exponent plus the
    shift, which brings the peak word to 12 bits."""
    peak = 0
    for re, im in cfr_words:
        peak |= fold(int(re)) | fold(int(im))
    store_shift = max(0, peak.bit_length() - (H_BITS - 1))
    half = (1 << store_shift) >> 1
    words = [(min((int(re) + half) >> store_shift, 2047), min((int(im) + half) >> store_shift, 2047))
             for re, im in cfr_words]
    return words, store_shift


def noise_mantissa(noise_var, e_h):
    power = -2 * e_h
    if power >= 24:
        return POW_MAX if noise_var else 0
    return min(shift(noise_var, power), POW_MAX)


# ============================================================================
# One carrier
# ============================================================================
def reciprocal(d):
    """(R, p): R is 2^11 / (D / 2^p) to about 11 bits, p the leading one."""
    p = floor_log2(d)
    m_full = d << (24 - p)
    m = m_full >> 13
    r0 = SEED[(m_full >> 18) & 0x3F]
    e = ((((1 << 23) - m * r0) % (1 << 24)) >> 11) & 0xFFF
    r = (((r0 * e + 1024) % (1 << 24)) >> 11) & 0xFFF
    return r, p


def csi_code(p_h, n_m):
    if p_h == 0:
        return 0
    if n_m == 0:
        return 15
    diff = floor_log2(p_h) - floor_log2(n_m)
    return 15 if diff > 15 else 0 if diff < 0 else diff


def equalize(y, h, n_m, e_y, e_h, out_bits=14):
    """(re, im, csi) of one carrier, y and h as (re, im) integer pairs. The
    output saturates to out_bits."""
    y_re, y_im = y
    h_re, h_im = h
    p_h = h_re * h_re + h_im * h_im
    d = p_h + n_m
    c_re = y_re * h_re + y_im * h_im
    c_im = y_im * h_re - y_re * h_im
    csi = csi_code(p_h, n_m)
    if d == 0:
        return 0, 0, csi

    r, p = reciprocal(d)
    gain = (r * GAIN_NUM) >> 10
    s = max(-31, min(18, e_y - e_h + EXP_BIAS - p))
    s_re = saturate(shift(c_re, s), 18)
    s_im = saturate(shift(c_im, s), 18)
    re = saturate((s_re * gain + (1 << 13)) >> 14, out_bits)
    im = saturate((s_im * gain + (1 << 13)) >> 14, out_bits)
    return re, im, csi


class Frame:
    """Symbols of one EQ_STEP_OUTPUT in deinterleaved order. body[k] and
    h[k] are the (re, im) body word and H store word of carrier k."""

    def __init__(self, h, e_h, body, e_y, noise_var, perm, lost=False):
        self.nm = noise_mantissa(noise_var, e_h)
        self.syms = []
        for j in range(BODY_LEN):
            k = int(perm[j])
            if lost:
                self.syms.append((0, 0, 0))
            else:
                self.syms.append(equalize(body[k], h[k], self.nm, e_y, e_h))


# ============================================================================
# Read-modify-write passes
# ============================================================================
# Each pass takes the engine buffer in address order and returns one word per
# location, with the result exponent that the pass gives the buffer.
RMW_SYMBOL_EXP = -12
MUL_H_SHIFT    = 12
EXP_MIN        = -32
EXP_MAX        = 31


def saturate16(value):
    return max(-32768, min(32767, value))


def inverse_permutation(perm):
    index = [0] * BODY_LEN
    for j, k in enumerate(perm):
        index[int(k)] = j
    return index


def rmw_slice(words, e_y, h, e_h, noise_var, perm, qam):
    """EQ_STEP_SLICE: every carrier equalized and sliced, the SI carriers
    (deinterleaved index below 36) in 4QAM and the others in qam, which is
    one constellation code or a list of one per data symbol (index j - 36).
    An undefined constellation code gives 0. Returns (words, -12)."""
    n_m = noise_mantissa(noise_var, e_h)
    position = inverse_permutation(perm)
    out = []
    for location in range(BODY_LEN):
        k = int(xform.location_carrier(location))
        re, im, _ = equalize(words[location], h[k], n_m, e_y, e_h)
        if position[k] < SI_LEN:
            constellation = 1
        elif isinstance(qam, int):
            constellation = qam
        else:
            constellation = qam[position[k] - SI_LEN]
        out.append(slice_symbol(re, im, constellation))
    return out, RMW_SYMBOL_EXP


# The single-carrier slice runs on the inverse, in time order. Each word
# passes the carrier arithmetic with H = 1, N0 = 0 and eH = 0, as in
# sc_output, and its decision returns at the scale of the word, which is the
# level times 2^12 / 1,066 at exponent -8.
RMW_DECISION_EXP = -8
TIME_GAIN_NUM    = 1 << 12


def time_level(level):
    """round(level x 4,096 / 1,066) with the sign of level."""
    magnitude = (abs(level) * 2 * TIME_GAIN_NUM + GAIN_NUM) // (2 * GAIN_NUM)
    return magnitude if level >= 0 else -magnitude


def rmw_slice_time(words, e_t, qam):
    """EQ_STEP_SLICE of a single-carrier frame: symbol n at location n, the
    SI symbols (n below 36) in 4QAM and the others as rmw_slice takes qam.
    Returns (words, -8)."""
    out = []
    for n in range(BODY_LEN):
        re, im, _ = equalize(words[n], SC_UNITY, 0, e_t, 0)
        if n < SI_LEN:
            constellation = 1
        elif isinstance(qam, int):
            constellation = qam
        else:
            constellation = qam[n - SI_LEN]
        level_re, level_im = slice_symbol(re, im, constellation)
        out.append((time_level(level_re), time_level(level_im)))
    return out, RMW_DECISION_EXP


# ============================================================================
# Constellation of each data symbol in the slice pass (DR-09)
# ============================================================================
BRANCHES       = 52
BRANCH_VISITS  = (BODY_LEN - SI_LEN) // BRANCHES
HISTORY_DEPTH  = 4
FRAME_NUM_MASK = 0xFFFF


def frame_delay(d, tdi_m):
    """Frames between the mapping of data symbol d and the frame that
    carries it. Branch d mod 52 of the interleaver delays it by
    52 x M x (d mod 52) symbols."""
    q, b = divmod(d, BRANCHES)
    return -((q - b * tdi_m) // BRANCH_VISITS)


class ModeHistory:
    """Constellation changes of decided frames as (frame number, qam), newest
    last, at most four."""

    def __init__(self):
        self.entries = []

    def decide(self, frame_num, qam):
        if not self.entries or self.entries[-1][1] != qam:
            self.entries.append((frame_num & FRAME_NUM_MASK, qam))
            del self.entries[:-HISTORY_DEPTH]

    def qam_of(self, frame):
        """qam of the newest entry at or before frame (16-bit serial order),
        else that of the oldest entry."""
        for first, qam in reversed(self.entries):
            if (frame - first) & FRAME_NUM_MASK < (FRAME_NUM_MASK + 1) // 2:
                return qam
        return self.entries[0][1]


class FrameMode:
    """Frame mode of each decided frame (section 6). qam and rate follow the
    frame's own SI, and a new M is taken only once the SI of confirm
    decided frames in a row has given it (SI_M_CONFIRM, 0 taken as 1). The
    first M found since reset or enable is taken at once. Modes are
    (qam, rate, tdi_m) tuples. The carrier is not held here, because every
    frame, an SI-failed or lost one included, takes it from its own tag."""

    def __init__(self, confirm=2):
        self.confirm = confirm
        self.active = None
        self.m_known = False
        self.candidate = None
        self.run = 0

    def decide(self, si_mode, auto, tag):
        """Mode of a frame from its SI entry (None when not found), the
        auto_mode bit and the frame's tag."""
        if not auto:
            self.m_known = False
            self.run = 0
            self.active = tag
        elif si_mode is not None:
            qam, rate, m = si_mode
            run = min(self.run + 1, 3) if self.run and m == self.candidate else 1
            if not self.m_known or m == self.active[2] or run >= max(self.confirm, 1):
                self.m_known = True
                self.run = 0
            else:
                self.candidate = m
                self.run = run
                m = self.active[2]
            self.active = (qam, rate, m)
        else:
            self.run = 0
            if self.active is None:
                self.active = tag
        return self.active

    def lost(self, auto=True, tag=None):
        """A lost frame skips SI decoding and breaks a run. Its mode is the
        active one in automatic mode, or its tag in manual mode or before any
        decision since reset."""
        self.run = 0
        return self.active if auto and self.active is not None else tag

    def disable(self):
        """rx_enable low."""
        self.m_known = False
        self.run = 0


def slice_constellations(history, frame_num, tdi_m, fallback):
    """Constellation of each data symbol of received frame frame_num: that of
    the frame it was mapped in, from the history, or fallback while the
    history is empty."""
    if not history.entries:
        return [fallback] * (BODY_LEN - SI_LEN)
    return [history.qam_of((frame_num - frame_delay(d, tdi_m)) & FRAME_NUM_MASK)
            for d in range(BODY_LEN - SI_LEN)]


def rmw_mul_h(words, e_in, h, e_h):
    """EQ_STEP_MUL_H: every word times H of its carrier, rounded by 2^12 and
    saturated to 16 bits. The result exponent e_in + eH + 12 saturates to
    the range of dld_exp_t, and the words are shifted by the difference, so
    their value stays the product. Returns (words, exponent)."""
    exact = e_in + e_h + MUL_H_SHIFT
    exponent = max(EXP_MIN, min(EXP_MAX, exact))
    amount = MUL_H_SHIFT + exponent - exact
    out = []
    for location in range(BODY_LEN):
        k = int(xform.location_carrier(location))
        w_re, w_im = words[location]
        h_re, h_im = h[k]
        re = round_shift(w_re * h_re - w_im * h_im, amount)
        im = round_shift(w_re * h_im + w_im * h_re, amount)
        out.append((saturate16(re), saturate16(im)))
    return out, exponent


def round_shift(value, amount):
    """value / 2^amount rounded half up, or value x 2^-amount for amount
    of zero or less."""
    if amount <= 0:
        return value << -amount
    return (value + (1 << (amount - 1))) >> amount


def rmw_mul_w(words, e_y, h, e_h, noise_var):
    """EQ_STEP_MUL_W: every word times W of its carrier, the equalized value
    of section 5.2 saturated to 16 bits in place of 14, because the spectrum
    of a single-carrier body is near Gaussian and often passes 2. Returns
    (words, -12)."""
    n_m = noise_mantissa(noise_var, e_h)
    out = []
    for location in range(BODY_LEN):
        k = int(xform.location_carrier(location))
        re, im, _ = equalize(words[location], h[k], n_m, e_y, e_h, out_bits=16)
        out.append((re, im))
    return out, RMW_SYMBOL_EXP


# ============================================================================
# Single-carrier output
# ============================================================================
# A share of 2^18 is a carrier with no signal at all, so the sum over the
# frame is 3,780 x 2^18 less the MMSE signal share.
SHARE_BITS    = 18
SC_SHARE_FULL = BODY_LEN << SHARE_BITS
SC_UNITY      = (1, 0)


def noise_share(h, n_m):
    """N0 / (|H|^2 + N0) of one carrier in units of 2^-18, from the
    reciprocal of section 5.2 and the noise mantissa taken to 12 bits."""
    h_re, h_im = h
    d = h_re * h_re + h_im * h_im + n_m
    if d == 0 or n_m == 0:
        return 0
    r, p = reciprocal(d)
    lead = floor_log2(n_m)
    mantissa = shift(n_m, H_BITS - 1 - lead)
    return (mantissa * r) >> (p + 22 - SHARE_BITS - lead)


def sc_csi(h, e_h, noise_var):
    """CSI of every symbol of a single-carrier frame, from the MMSE noise
    shares of all carriers of the H store: floor(log2 S) - floor(log2 A)
    clamped to 0..15, with A the sum of the shares and S = 3,780 x 2^18 - A."""
    n_m = noise_mantissa(noise_var, e_h)
    total = sum(noise_share(h[k], n_m) for k in range(BODY_LEN))
    if total == 0:
        return 15
    signal = SC_SHARE_FULL - total
    if signal <= 0:
        return 0
    return max(0, min(15, floor_log2(signal) - floor_log2(total)))


def sc_output(word, e_t, csi):
    """One time-domain word of the inverse after multiply by W, at exponent
    e_t, as an equalized symbol. It runs through the carrier arithmetic with
    H = 1, N0 = 0 and eH = 0, whose gain of 1,066 / 2^14 takes out the
    sqrt(3,780) of the inverse."""
    re, im, _ = equalize(word, SC_UNITY, 0, e_t, 0)
    return re, im, csi


class ScFrame:
    """Symbols of one single-carrier EQ_STEP_OUTPUT in time order."""

    def __init__(self, words, e_t, csi, lost=False):
        self.syms = [(0, 0, 0) if lost else sc_output(words[n], e_t, csi)
                     for n in range(BODY_LEN)]


# ============================================================================
# SI decision
# ============================================================================
def si_metric(symbols, pattern):
    total = 0
    for s, (re, im) in enumerate(symbols):
        total += -re if pattern >> (2 * s) & 1 else re
        total += -im if pattern >> (2 * s + 1) & 1 else im
    return total


def si_decide(si_symbols, patterns, valid, si_thresh):
    """(found, best) from 36 (re, im) symbols, 72-bit pattern integers and
    the valid bits of the mode map. best is None without a valid pattern,
    and the lowest index wins a tie. The best metric must reach 4 si_thresh
    and half the sum of the symbols' magnitudes."""
    best = None
    best_metric = None
    for p, pattern in enumerate(patterns):
        if not valid[p]:
            continue
        metric = si_metric(si_symbols, pattern)
        if best_metric is None or metric > best_metric:
            best, best_metric = p, metric
    if best is None:
        return False, None
    magnitude = sum(abs(re) + abs(im) for re, im in si_symbols)
    return best_metric >= 4 * si_thresh and 2 * best_metric >= magnitude, best


def map_valid(map_words):
    return [int(word) >> 31 & 1 for word in map_words]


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


# 32QAM cross: axis levels 1, 3 and 5 times 916, decisions at 2 and 4 times
CROSS_LEVELS    = (916, 2748, 4580)
CROSS_DECISIONS = (1832, 3664)
QAM_4NR, QAM_32 = 0, 3


def slice_cross(re, im):
    """Nearest 32QAM point. Where both axes pass the outer decision, the
    point (5, 3) or (3, 5) is taken, the outer level on the larger
    magnitude and on I at a tie."""
    index = []
    for value in (re, im):
        index.append(sum(1 for decision in CROSS_DECISIONS if abs(value) >= decision))
    if index == [2, 2]:
        index = [2, 1] if abs(re) >= abs(im) else [1, 2]
    levels = [CROSS_LEVELS[n] for n in index]
    return (levels[0] if re >= 0 else -levels[0], levels[1] if im >= 0 else -levels[1])


def slice_symbol(re, im, qam):
    """Decision of one equalized symbol in a slice pass. 4QAM-NR symbols are
    4QAM points, and an undefined constellation code gives 0."""
    if qam == QAM_4NR:
        qam = 1
    if qam == QAM_32:
        return slice_cross(re, im)
    if qam in LEVELS:
        return slice_axis(re, qam), slice_axis(im, qam)
    return 0, 0


def mer_db_q8(symbols, qam):
    """mer_db_q8 of a frame of data symbols (re, im), qam a dld_qam_e code
    of 4, 16 or 64QAM, None when the register keeps its value."""
    if qam not in LEVELS:
        return None
    energy = 0
    for re, im in symbols:
        energy += (re - slice_axis(re, qam)) ** 2 + (im - slice_axis(im, qam)) ** 2
    q = floor_log2(energy)
    fraction = shift(energy, 5 - q) & 0x1F
    level = 256 * q + MER_LOG[fraction] if energy else 0
    return max(0, min(65535, ((9183 - level) * 12330) >> 12))


def float_equalize(y, h, noise):
    """round(4,096 Y H* / (sqrt(3,780) (|H|^2 + N))) for the relative-error
    check, with Y and H in the same units."""
    y = np.asarray(y)
    h = np.asarray(h)
    return np.round(4096 * y * np.conj(h) / (np.sqrt(BODY_LEN) * (np.abs(h) ** 2 + noise)))

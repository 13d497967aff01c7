# ============================================================================
# demap.py : CSI-weighted max-log LLRs, NR decoding and codeword framing
# ============================================================================
"""Bit-exact to the demapper specification, sections 3 to 6, for the built
constellations 4, 16, 32 and 64QAM, and 4QAM-NR over a loaded codebook."""

import math

from .constellation import CROSS32_MAGNITUDES, points
from .ldpc_code import CODE_LEN
from .tables import QAM_4, QAM_4NR, QAM_16, QAM_32, QAM_64  # noqa: F401

CW_BITS = CODE_LEN
BITS = {QAM_4: 2, QAM_16: 4, QAM_32: 5, QAM_64: 6}
SCALE_SHIFT = {QAM_4: 10, QAM_16: 9, QAM_32: 10, QAM_64: 8}
SHIFT = SCALE_SHIFT
STRADDLING = (QAM_4NR, QAM_32)

# 32QAM: first-quadrant points by label b2 b3 b4, the energy term per unit
# of 458 (half the axis unit) and the metric limit
QAM32_POINTS = CROSS32_MAGNITUDES
QAM32_HALF_UNIT = 458
METRIC_MAX = 32767

T16_INNER = 2590
T64_OUTER = 2528
T64_INNER = 1264
LLR_MAX = 31

NR_SHIFT = 13
NR_GROUP = 8


# ============================================================================
# Constellations
# ============================================================================
def axis_levels(qam):
    """Gray-labelled levels of one axis in the symbol format, as
    {label bits (first bit first): level}."""
    if qam == QAM_4:
        a = 4096 / math.sqrt(2)
        return {(0,): a, (1,): -a}
    if qam == QAM_16:
        a = 4096 / math.sqrt(10)
        return {(0, 0): 3 * a, (0, 1): a, (1, 1): -a, (1, 0): -3 * a}
    a = 4096 / math.sqrt(42)
    labels = [(0, 0, 0), (0, 0, 1), (0, 1, 1), (0, 1, 0),
              (1, 1, 0), (1, 1, 1), (1, 0, 1), (1, 0, 0)]
    return {lab: (7 - 2 * i) * a for i, lab in enumerate(labels)}


def modulate(bits, qam):
    """bits: 2 to 6 bits, I first then Q. Returns (re, im) in the symbol format."""
    if qam == QAM_32:
        point = points(QAM_32)[sum(b << k for k, b in enumerate(bits))] * 4096 / math.sqrt(20)
        return point.real, point.imag
    n = BITS[qam] // 2
    levels = axis_levels(qam)
    return levels[tuple(bits[:n])], levels[tuple(bits[n:])]


# ============================================================================
# LLRs
# ============================================================================
def axis_metrics(x, qam):
    if qam == QAM_4:
        return [x]
    if qam == QAM_16:
        return [x, abs(x) - T16_INNER]
    u = abs(x) - T64_OUTER
    return [x, u, abs(u) - T64_INNER]


def qam32_metrics(re, im):
    """Max-log metrics b0 to b4: the best point with the bit clear less the
    best with it set, each point scored x i + y q - (i^2 + q^2) 458."""
    u, v = abs(re), abs(im)
    same = [u * i + v * q - (i * i + q * q) * QAM32_HALF_UNIT for i, q in QAM32_POINTS]
    flip_i = [-u * i + v * q - (i * i + q * q) * QAM32_HALF_UNIT for i, q in QAM32_POINTS]
    flip_q = [u * i - v * q - (i * i + q * q) * QAM32_HALF_UNIT for i, q in QAM32_POINTS]
    sign_i = max(same) - max(flip_i)
    sign_q = max(same) - max(flip_q)
    out = [-sign_i if re < 0 else sign_i, -sign_q if im < 0 else sign_q]
    for bit in (4, 2, 1):
        clear = max(m for p, m in enumerate(same) if not p & bit)
        set_ = max(m for p, m in enumerate(same) if p & bit)
        out.append(clear - set_)
    return [max(-METRIC_MAX, min(METRIC_MAX, m)) for m in out]


def metrics(re, im, qam):
    if qam == QAM_32:
        return qam32_metrics(re, im)
    return axis_metrics(re, qam) + axis_metrics(im, qam)


def llrs(re, im, csi, qam):
    shift = SCALE_SHIFT[qam]
    out = []
    for metric in metrics(re, im, qam):
        value = (metric * csi + (1 << (shift - 1))) >> shift
        out.append(max(-LLR_MAX, min(LLR_MAX, value)))
    return out


def nr_llrs(group, book):
    """group: 8 (re, im, csi) symbols. book: 256 16-bit codewords, coded bit
    i of codeword c is bit i of book[c] and information bit b is bit b of c."""
    soft = []
    for re, im, csi in group:
        soft += [re * csi, im * csi]
    best = {}
    for c, word in enumerate(book):
        metric = sum(-v if (word >> i) & 1 else v for i, v in enumerate(soft))
        for b in range(8):
            key = (b, (c >> b) & 1)
            if key not in best or metric > best[key]:
                best[key] = metric
    out = []
    for b in range(8):
        v = (best[(b, 0)] - best[(b, 1)] + (1 << (NR_SHIFT - 1))) >> NR_SHIFT
        out.append(max(-LLR_MAX, min(LLR_MAX, v)))
    return out


# ============================================================================
# Codeword framing
# ============================================================================
class Framer:
    """Codeword alignment over a symbol stream. With a codebook, 4QAM-NR is
    decoded in groups of eight symbols. Without one it is not built, as in
    the small build, and small also leaves 32QAM out. The decoder's results
    reach the phase search through decoded(), in codeword order. Setting
    switch_pending directly stands for a run of failed codewords."""

    def __init__(self, book=None, small=False, fail_count=0):
        self.book = book
        self.small = small
        self.fail_count = fail_count
        self.group = []
        self.switch_pending = False
        self.phase_switches = 0
        self.fail_run = 0
        self.due = 0
        self.stale = 0
        self.in_cw = False
        self.count = 0
        self.qam = None
        self.rate = None
        self.disc_pending = True
        self.current = None
        self.complete = []
        self.partial = []
        self.dropped = 0

    def push(self, re, im, csi, qam, rate, frame_start=False, disc=False):
        nr = qam == QAM_4NR and self.book is not None
        supported = nr or (qam in BITS and not (self.small and qam == QAM_32))
        straddling = supported and qam in STRADDLING
        midpoint = self.qam in STRADDLING and self.count == CW_BITS // 2
        phase = self.switch_pending and straddling and frame_start and midpoint
        if phase or not straddling:
            self.switch_pending = False
        realign = self.in_cw and (disc or phase or (frame_start and not midpoint)
                                  or not supported or qam != self.qam or rate != self.rate)
        if self.in_cw and phase:
            self.phase_switches += 1
            self.fail_run = 0
            self.stale = self.due
        start = supported and (not self.in_cw or realign)
        if realign:
            self.dropped += 1
            self.partial.append(self.current)
        if realign or not supported:
            self.group = []
        if start:
            self.group = []
            self.current = {"rate": rate, "disc": self.disc_pending or realign or disc,
                            "llr": []}
            self.qam, self.rate = qam, rate
            self.disc_pending = False
            self.count = 0
        elif realign or (not supported and disc):
            self.disc_pending = True
        if not supported:
            self.in_cw = False
            self.count = 0
            return
        if nr:
            self.group.append((re, im, csi))
            if len(self.group) == NR_GROUP:
                self.current["llr"] += nr_llrs(self.group, self.book)
                self.group = []
            self.count += 1
        else:
            values = llrs(re, im, csi, qam)
            split = self.count + len(values) - CW_BITS
            if split > 0:
                self.current["llr"] += values[:-split]
                self.complete.append(self.current)
                self.due += 1
                self.current = {"rate": rate, "disc": False, "llr": values[-split:]}
                self.count = split
                self.in_cw = True
                return
            self.current["llr"] += values
            self.count += BITS[qam]
        if self.count == CW_BITS:
            self.complete.append(self.current)
            self.due += 1
            self.in_cw = False
            self.count = 0
        else:
            self.in_cw = True


    def decoded(self, failed):
        """One decoder result. Results still due at a phase switch belong to
        codewords that began before it and are not counted, nor is any
        result while a switch is pending. fail_count 0 turns the search off."""
        if self.small:
            return
        if self.due:
            self.due -= 1
        if self.stale:
            self.stale -= 1
        elif self.switch_pending or not failed:
            self.fail_run = 0
        elif self.fail_count and self.fail_run + 1 >= self.fail_count:
            self.fail_run = 0
            self.switch_pending = True
        elif self.fail_run < 15:
            self.fail_run += 1


class Demapper:
    """Framer with the argument order of the chained model. Complete
    codewords are listed as (rate, disc, 7,488 LLRs)."""

    def __init__(self, book=None, fail_count=0):
        self.framer = Framer(book, fail_count=fail_count)

    def push(self, re, im, csi, frame_start, qam, rate, disc):
        self.framer.push(re, im, csi, qam, rate, bool(frame_start), bool(disc))

    @property
    def codewords(self):
        return [(word["rate"], int(word["disc"]), word["llr"]) for word in self.framer.complete]

    @property
    def dropped(self):
        return self.framer.dropped

    @property
    def open(self):
        """(qam, rate, disc, LLRs so far) of the open codeword, or None."""
        framer = self.framer
        if not framer.in_cw:
            return None
        return (framer.qam, framer.rate, framer.current["disc"], framer.current["llr"])

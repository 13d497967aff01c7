# ============================================================================
# demap.py : CSI-weighted max-log LLRs and codeword framing
# ============================================================================
"""Bit-exact to the demapper specification, sections 3 to 5, for the built
constellations 4, 16 and 64QAM."""

from .ldpc_code import CODE_LEN
from .tables import QAM_4, QAM_16, QAM_64

SCALE_SHIFT = {QAM_4: 10, QAM_16: 9, QAM_64: 8}


def axis_metrics(x, qam):
    if qam == QAM_4:
        return [x]
    if qam == QAM_16:
        return [x, abs(x) - 2590]
    u = abs(x) - 2528
    return [x, u, abs(u) - 1264]


def llrs(re, im, csi, qam):
    shift = SCALE_SHIFT[qam]
    out = []
    for metric in axis_metrics(re, qam) + axis_metrics(im, qam):
        value = (metric * csi + (1 << (shift - 1))) >> shift
        out.append(max(-31, min(31, value)))
    return out


class Demapper:
    """Symbols in, complete codewords (rate, disc, 7,488 LLRs) out."""

    def __init__(self):
        self.open = None            # (qam, rate, disc, llrs)
        self.pending_disc = True    # first codeword after reset
        self.codewords = []
        self.dropped = 0

    def push(self, re, im, csi, frame_start, qam, rate, disc):
        built = qam in SCALE_SHIFT
        if self.open is not None and (disc or frame_start or not built
                                      or (qam, rate) != self.open[:2]):
            self.dropped += 1
            self.open = None
            self.pending_disc = True
        if disc:
            self.pending_disc = True
        if not built:
            return
        if self.open is None:
            self.open = (qam, rate, self.pending_disc, [])
            self.pending_disc = False
        self.open[3].extend(llrs(re, im, csi, qam))
        if len(self.open[3]) >= CODE_LEN:
            qam_open, rate_open, disc_open, values = self.open
            self.codewords.append((rate_open, int(disc_open), values[:CODE_LEN]))
            rest = values[CODE_LEN:]
            self.open = (qam_open, rate_open, False, rest) if rest else None

# ============================================================================
# hdrrm.py : header echo synthesis and cyclic body reconstruction
# ============================================================================
"""Bit-exact to the header removal specification, section 4 for the body
load and section 5 for the iteration-2 steps."""

from . import tables

ECHO_LIMIT = (1 << 17) - 1


def clamp(value, limit):
    return max(-limit, min(limit, value))


def echo(taps, hdr_mode, header_bits=None):
    """e[n], n < L, in 1/8 LSB from (lag, re, im) taps in list order."""
    bits = header_bits if header_bits is not None else tables.header_bits(hdr_mode)
    length = len(bits)
    out = []
    for n in range(length):
        e_re = e_im = 0
        for lag, re, im in taps:
            sign = -1 if bits[(n - lag) % length] else 1
            e_re += sign * (re - im)
            e_im += sign * (re + im)
        out.append((clamp(e_re, ECHO_LIMIT), clamp(e_im, ECHO_LIMIT)))
    return out


PHASE_SHIFT = 10


def rotate(word, phase):
    """word x phase / 1,024, rounded half up and clamped to 16 bits."""
    p_re, p_im = phase
    half = 1 << (PHASE_SHIFT - 1)
    re = (word[0] * p_re - word[1] * p_im + half) >> PHASE_SHIFT
    im = (word[0] * p_im + word[1] * p_re + half) >> PHASE_SHIFT
    return clamp(re, 32767), clamp(im, 32767)


NEXT_ECHO_SHIFT = 6


def next_phase(following, e):
    """Common phase of the header k+1 region against the header echo of the
    taps, from sum(y_h[n] x conj(e[n] >> 6)) over n < L."""
    from .chest import phasor
    c_re = c_im = 0
    for (f_re, f_im), (e_re, e_im) in zip(following, e):
        e_re, e_im = e_re >> NEXT_ECHO_SHIFT, e_im >> NEXT_ECHO_SHIFT
        c_re += f_re * e_re + f_im * e_im
        c_im += f_im * e_re - f_re * e_im
    return phasor(c_re, c_im)


def turn_back(sample, phase):
    """8 x sample x conj(phase) / 1,024 in 1/8 LSB, rounded half up."""
    p_re, p_im = phase
    half = 1 << (PHASE_SHIFT - 4)
    re = (sample[0] * p_re + sample[1] * p_im + half) >> (PHASE_SHIFT - 3)
    im = (sample[1] * p_re - sample[0] * p_im + half) >> (PHASE_SHIFT - 3)
    return re, im


def body_words(body, following, taps, hdr_mode, header_bits=None, phase=None):
    """3,780 load words in 1/4 LSB (exponent -2). body[n] is y_b[n] and
    following[n] is y_h[n], both (re, im) 12-bit samples. In the first load
    of a two-iteration frame each word is turned back by the common phase."""
    e = echo(taps, hdr_mode, header_bits)
    length = len(e)
    after = next_phase(following[:length], e)
    words = []
    for n in range(3780):
        z = [8 * body[n][c] for c in (0, 1)]
        if n < length:
            tail = turn_back(following[n], after)
            z = [z[c] + tail[c] - e[n][c] for c in (0, 1)]
        word = tuple(clamp((v + 1) >> 1, 32767) for v in z)
        if phase is not None:
            word = rotate(word, (phase[0], -phase[1]))
        words.append(word)
    return words


LOAD_EXP = -2


# ============================================================================
# Iteration 2: decision buffer, window load and data echo
# ============================================================================
# Decisions are kept as 12-bit words of exponent -3, so a stored word stands
# for sqrt(N) times the decided unit-level sample.
BODY_LEN        = 3780
DEC_EXP         = -3
DEC_LIMIT       = 2047
WIN_EXP         = DEC_EXP
ECHO_SCALE      = 18481     # round(2^32 / 3780^1.5)
ECHO_SHIFT      = 32
ECHO_WORD_LIMIT = 30719     # a 12-bit sample less the echo then fits 16 bits


def scale(value, amount):
    """value x 2^amount, rounded half up when amount is negative."""
    if amount >= 0:
        return value << amount
    return (value + (1 << (-amount - 1))) >> -amount


def decision_word(word, exponent):
    """One engine word of the inverse of the sliced body, as stored."""
    return tuple(clamp(scale(v, exponent - DEC_EXP), DEC_LIMIT) for v in word)


def decision_span(hdr_mode):
    return tables.HDR_LEN[hdr_mode] - 1


def decision_read(words, exponent, hdr_mode):
    """HR_STEP_DEC_READ: (head, tail) of the body decisions, L-1 words each.
    words are the engine buffer in natural time order."""
    span = decision_span(hdr_mode)
    head = [decision_word(words[n], exponent) for n in range(span)]
    tail = [decision_word(words[BODY_LEN - span + n], exponent) for n in range(span)]
    return head, tail


def window_words(head, tail, hdr_mode, phase=None):
    """HR_STEP_WIN_LOAD: 3,780 words of exponent WIN_EXP. The previous body's
    tail, header k as zeros, the current body's head, then zeros, each turned
    by the common phase. tail is None when the previous frame left no
    decisions."""
    span = decision_span(hdr_mode)
    length = span + 1
    words = [(0, 0)] * BODY_LEN
    if tail is not None:
        words[:span] = tail
    words[span + length:2 * span + length] = head
    if phase is not None:
        words = [rotate(word, phase) for word in words]
    return words


def echo_word(word, exponent):
    """Data echo in ring LSB from a word of the inverse after multiply by H."""
    return tuple(clamp(scale(v * ECHO_SCALE, exponent - ECHO_SHIFT), ECHO_WORD_LIMIT)
                 for v in word)


def echo_read(words, exponent, ring, hdr_mode):
    """HR_STEP_ECHO_READ: the cleaned window of 2L-1 words toward chest.
    ring(m) is the received sample at offset m of header k."""
    span = decision_span(hdr_mode)
    window = []
    for m in range(2 * span + 1):
        echo = echo_word(words[span + m], exponent)
        sample = ring(m)
        window.append((sample[0] - echo[0], sample[1] - echo[1]))
    return window


class DecisionBuffer:
    """Head of the current body and tail of the previous one, with the frame
    number and header mode that they belong to."""

    def __init__(self):
        self.head = None
        self.tail = None
        self.previous = None      # (frame_num, hdr_mode, tail)
        self.current = None

    def clear(self):
        self.__init__()

    def read(self, words, exponent, hdr_mode, frame_num):
        self.head, tail = decision_read(words, exponent, hdr_mode)
        self.previous = self.current
        self.current = (frame_num & 0xFFFF, hdr_mode, tail)

    def window(self, hdr_mode, frame_num, phase=None):
        tail = None
        if self.previous is not None:
            number, mode, words = self.previous
            if number == (frame_num - 1) & 0xFFFF and mode == hdr_mode:
                tail = words
        return window_words(self.head, tail, hdr_mode, phase)

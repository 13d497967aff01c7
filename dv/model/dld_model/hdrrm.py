# ============================================================================
# hdrrm.py : header echo synthesis and cyclic body reconstruction
# ============================================================================
"""Bit-exact to the header removal specification, section 4 (iteration 1)."""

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


def body_words(body, following, taps, hdr_mode, header_bits=None):
    """3,780 load words in 1/4 LSB (exponent -2). body[n] is y_b[n] and
    following[n] is y_h[n], both (re, im) 12-bit samples."""
    e = echo(taps, hdr_mode, header_bits)
    length = len(e)
    words = []
    for n in range(3780):
        z = [8 * body[n][c] for c in (0, 1)]
        if n < length:
            z = [z[c] + 8 * following[n][c] - e[n][c] for c in (0, 1)]
        words.append(tuple(clamp((v + 1) >> 1, 32767) for v in z))
    return words


LOAD_EXP = -2

# ============================================================================
# constellation.py : QAM points and bit labels
# ============================================================================
"""Points sit on the odd-integer grid. Bit 0 of a label is the first bit of
the symbol in the codeword stream. For square QAM the first half of the bits
Gray-code I and the second half Q, the first bit of each half being the sign
(0 positive), as the demapper specification labels them. 32QAM is the cross
with b0 and b1 the signs of I and Q and b2 b3 b4 labelling the magnitudes."""

import numpy as np

from .tables import QAM_4, QAM_4NR, QAM_16, QAM_32, QAM_64

BITS = {QAM_4NR: 1, QAM_4: 2, QAM_16: 4, QAM_32: 5, QAM_64: 6}


def _gray_levels(bits):
    """Odd levels indexed by their Gray label, MSB first in the stream, from
    the most positive level down."""
    count = 1 << bits
    levels = np.zeros(count, dtype=float)
    for position in range(count):
        gray = position ^ (position >> 1)
        levels[gray] = count - 1 - 2 * position
    return levels


def _square(bits_per_axis):
    levels = _gray_levels(bits_per_axis)
    points = np.zeros(1 << (2 * bits_per_axis), dtype=complex)
    for label in range(points.size):
        stream = [(label >> i) & 1 for i in range(2 * bits_per_axis)]
        i_code = sum(b << (bits_per_axis - 1 - k) for k, b in enumerate(stream[:bits_per_axis]))
        q_code = sum(b << (bits_per_axis - 1 - k) for k, b in enumerate(stream[bits_per_axis:]))
        points[label] = levels[i_code] + 1j * levels[q_code]
    return points


# 32QAM magnitude pairs (I, Q) in axis units, indexed by the label b2 b3 b4
CROSS32_MAGNITUDES = [(1, 1), (3, 1), (5, 1), (5, 3), (1, 3), (3, 3), (1, 5), (3, 5)]


def _cross32():
    """6 x 6 grid less its corners, labelled as the demapper specification
    gives: b0 sign of I, b1 sign of Q, b2 b3 b4 the magnitude pair."""
    points = np.zeros(32, dtype=complex)
    for label in range(32):
        bits = [(label >> k) & 1 for k in range(5)]
        i, q = CROSS32_MAGNITUDES[4 * bits[2] + 2 * bits[3] + bits[4]]
        points[label] = complex(-i if bits[0] else i, -q if bits[1] else q)
    return points


def points(qam):
    if qam in (QAM_4, QAM_4NR):
        return _square(1)
    if qam == QAM_16:
        return _square(2)
    if qam == QAM_64:
        return _square(3)
    return _cross32()


def unit_points(qam):
    pts = points(qam)
    return pts / np.sqrt(np.mean(np.abs(pts) ** 2))


def map_bits(bits, qam):
    """Symbols of a bit stream, bit 0 of each label first."""
    per = 2 if qam == QAM_4NR else BITS[qam]
    bits = np.asarray(bits, dtype=np.int64).reshape(-1, per)
    labels = bits @ (1 << np.arange(per))
    return unit_points(qam)[labels]

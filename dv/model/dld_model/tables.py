# ============================================================================
# tables.py : team-made frame tables and their APB images
# ============================================================================
"""Every table is drawn from a fixed seed, so the same images come out on
every run. None of them is the broadcast standard's, and no conformance is
claimed."""

import functools

import numpy as np

from . import gf2

SEED = 0x0D1D

BODY_LEN  = 3780
SI_LEN    = 36
DATA_LEN  = 3744
SI_PATTERNS = 64

# Header mode: (pre-extension, PN degree, post-extension)
HEADERS = {
    0: (82, 8, 83),     # PN420
    1: (42, 9, 42),     # PN595
    2: (217, 9, 217),   # PN945
}
HDR_LEN = {mode: pre + (1 << deg) - 1 + post for mode, (pre, deg, post) in HEADERS.items()}
HDR_WORDS_PER_MODE = 64

QAM_4NR, QAM_4, QAM_16, QAM_32, QAM_64 = range(5)
RATE_04, RATE_06, RATE_08 = range(3)


def _rng(name):
    return np.random.default_rng([SEED, sum(ord(c) << (8 * (i % 4)) for i, c in enumerate(name))])


# ============================================================================
# PN sequences and headers
# ============================================================================
def pn_polynomials():
    rng = _rng("pn")
    return {8: gf2.pick_primitive(8, rng), 9: gf2.pick_primitive(9, rng)}


def pn_core(degree):
    return gf2.m_sequence(pn_polynomials()[degree], seed=1)


def header_bits(mode):
    """Header bits with cyclic pre- and post-extensions, 0 for +1+j."""
    pre, degree, post = HEADERS[mode]
    core = pn_core(degree)
    return np.concatenate([core[core.size - pre:], core, core[:post]])


def header_symbols(mode):
    bits = header_bits(mode)
    return (1 - 2.0 * bits) * (1 + 1j)


def header_table():
    """TBL_HDR words: mode * 64 + w, bit b is symbol 32 w + b."""
    words = np.zeros(3 * HDR_WORDS_PER_MODE, dtype=np.uint32)
    for mode in HEADERS:
        bits = header_bits(mode)
        for index, bit in enumerate(bits):
            words[mode * HDR_WORDS_PER_MODE + index // 32] |= np.uint32(int(bit) << (index % 32))
    return words


# ============================================================================
# Frequency interleaver
# ============================================================================
def permutation():
    """Body symbol j (SI first, then data) is carried on bin perm[j]."""
    return _rng("perm").permutation(BODY_LEN).astype(np.int64)


def permutation_table():
    """Four 1,024-word regions, entry j at region j / 1024, word j mod 1024."""
    words = np.zeros(4 * 1024, dtype=np.uint32)
    words[:BODY_LEN] = permutation()
    return words.reshape(4, 1024)


# ============================================================================
# System information
# ============================================================================
def _hamming(a, b):
    return int(np.count_nonzero(a != b))


def si_patterns():
    """64 patterns of 72 bits, drawn greedily for minimum distance."""
    rng = _rng("si")
    bits = 2 * SI_LEN
    target = 28
    chosen = []
    while len(chosen) < SI_PATTERNS:
        candidate = rng.integers(0, 2, bits).astype(np.uint8)
        if all(_hamming(candidate, other) >= target for other in chosen):
            chosen.append(candidate)
    return np.array(chosen)


def si_distance():
    patterns = si_patterns()
    return min(_hamming(a, b) for i, a in enumerate(patterns) for b in patterns[i + 1:])


def si_symbols(pattern):
    """36 4QAM symbols, bit 2s the sign of I and 2s+1 the sign of Q."""
    bits = si_patterns()[pattern]
    return (1 - 2.0 * bits[0::2]) + 1j * (1 - 2.0 * bits[1::2])


def mode_map(test_m=(1, 2)):
    """Pattern to data mode. Patterns 0..29 carry M = 240 and 720, 32..61
    carry the small interleaver depths of the top-level tests."""
    entries = {}
    for base, depths in ((0, (240, 720)), (32, test_m)):
        for qam in range(5):
            for rate in range(3):
                for index, m in enumerate(depths):
                    entries[base + qam * 6 + rate * 2 + index] = (qam, rate, m)
    return entries


def mode_pattern(qam, rate, m, test_m=(1, 2)):
    for pattern, mode in mode_map(test_m).items():
        if mode == (qam, rate, m):
            return pattern
    raise KeyError((qam, rate, m))


def si_table(test_m=(1, 2)):
    """TBL_SI words: patterns at 4p .. 4p+2, mode map at 256 + p."""
    words = np.zeros(1024, dtype=np.uint32)
    for pattern, bits in enumerate(si_patterns()):
        value = sum(int(b) << i for i, b in enumerate(bits))
        for part in range(3):
            words[4 * pattern + part] = (value >> (32 * part)) & 0xFFFFFFFF
    for pattern, (qam, rate, m) in mode_map(test_m).items():
        words[256 + pattern] = qam | rate << 4 | m << 16 | 1 << 31
    return words


# ============================================================================
# NR codebook
# ============================================================================
def nr_codebook():
    """256 16-bit codewords, drawn greedily for minimum distance 5 then 4."""
    return _nr_codebook().copy()


@functools.cache
def _nr_codebook():
    rng = _rng("nr")
    chosen = np.zeros(256, dtype=np.int64)
    count = 0

    # Distance of every word to the nearest chosen one, kept up to date
    words = np.arange(1 << 16)
    nearest = np.full(1 << 16, 16, dtype=np.int8)
    for target in (5, 4, 3):
        for candidate in rng.permutation(1 << 16).tolist():
            if count == 256:
                break
            if count == 0 or nearest[candidate] >= target:
                chosen[count] = candidate
                count += 1
                np.minimum(nearest, _POPCOUNT16[words ^ candidate], out=nearest)
        if count == 256:
            break
    return chosen[:count].astype(np.uint32)


_POPCOUNT16 = np.array([bin(value).count("1") for value in range(1 << 16)], dtype=np.int8)


def nr_distance():
    book = nr_codebook()
    return min(bin(int(a) ^ int(b)).count("1") for i, a in enumerate(book) for b in book[i + 1:])


# ============================================================================
# BCH and descrambler
# ============================================================================
BCH_N = 762
GF_M  = 10


@functools.cache
def field_polynomial():
    return gf2.pick_primitive(GF_M, _rng("field"))


def minimal_polynomial(power, field):
    """Minimal polynomial of alpha^power over GF(2)."""
    order = (1 << GF_M) - 1
    coset = []
    e = power % order
    while e not in coset:
        coset.append(e)
        e = 2 * e % order

    # Product of (x + alpha^e) with coefficients as field elements
    def alpha_pow(k):
        value = 1
        for _ in range(k):
            value = gf2.poly_mulmod(value, 2, field)
        return value

    poly = [1]
    for e in coset:
        root = alpha_pow(e)
        nxt = [0] * (len(poly) + 1)
        for i, c in enumerate(poly):
            nxt[i + 1] ^= c
            nxt[i] ^= gf2.poly_mulmod(c, root, field)
        poly = nxt
    assert all(c in (0, 1) for c in poly)
    return sum(c << i for i, c in enumerate(poly))


@functools.cache
def bch_generator(t):
    field = field_polynomial()
    gen = 1
    for power in range(1, 2 * t, 2):
        gen = gf2.poly_mul(gen, minimal_polynomial(power, field))
    return gen


def bch_k(t):
    return BCH_N - GF_M * t


SCRAMBLER_DEGREE = 15


@functools.cache
def scrambler():
    """(polynomial, seed) of the 15-bit descrambler LFSR, the polynomial with
    bit i the coefficient of x^i."""
    rng = _rng("scrambler")
    poly = gf2.pick_primitive(SCRAMBLER_DEGREE, rng)
    seed = int(rng.integers(1, 1 << SCRAMBLER_DEGREE))
    return poly, seed


def outer_table(t):
    """TBL_OUTER words. SCR_POLY has bit i for x^(i+1), so the constant term
    of the polynomial drops out."""
    poly, seed = scrambler()
    words = np.zeros(4, dtype=np.uint32)
    words[0] = bch_generator(t)
    words[1] = field_polynomial()
    words[2] = poly >> 1
    words[3] = seed
    return words

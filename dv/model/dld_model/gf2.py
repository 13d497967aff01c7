# ============================================================================
# gf2.py : binary polynomial and LFSR helpers
# ============================================================================

import numpy as np


def poly_degree(poly):
    return poly.bit_length() - 1


def poly_mulmod(a, b, mod):
    deg = poly_degree(mod)
    result = 0
    while b:
        if b & 1:
            result ^= a
        b >>= 1
        a <<= 1
        if a >> deg & 1:
            a ^= mod
    return result


def poly_mul(a, b):
    result = 0
    while b:
        if b & 1:
            result ^= a
        b >>= 1
        a <<= 1
    return result


def poly_mod(a, mod):
    deg = poly_degree(mod)
    while a and poly_degree(a) >= deg:
        a ^= mod << (poly_degree(a) - deg)
    return a


def is_primitive(poly):
    """True when poly (bit i = coefficient of x^i) is primitive over GF(2)."""
    deg = poly_degree(poly)
    if deg < 1 or not poly & 1:
        return False
    order = (1 << deg) - 1
    x = 2
    value = 1
    for step in range(1, order + 1):
        value = poly_mulmod(value, x, poly)
        if value == 1:
            return step == order
    return False


def pick_primitive(degree, rng):
    """A primitive polynomial of the given degree, drawn with rng."""
    while True:
        poly = (1 << degree) | 1 | (int(rng.integers(0, 1 << (degree - 1))) << 1)
        if is_primitive(poly):
            return poly


def m_sequence(poly, seed=1):
    """One period of the Fibonacci LFSR x^n = sum of lower terms."""
    deg = poly_degree(poly)
    taps = [i for i in range(deg) if poly >> i & 1]
    state = [(seed >> i) & 1 for i in range(deg)]
    out = np.zeros((1 << deg) - 1, dtype=np.uint8)
    for n in range(out.size):
        out[n] = state[0]
        feedback = 0
        for t in taps:
            feedback ^= state[t]
        state = state[1:] + [feedback]
    return out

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


def poly_powmod(base, exponent, mod):
    result = 1
    while exponent:
        if exponent & 1:
            result = poly_mulmod(result, base, mod)
        base = poly_mulmod(base, base, mod)
        exponent >>= 1
    return result


def prime_factors(n):
    factors = []
    p = 2
    while p * p <= n:
        if n % p == 0:
            factors.append(p)
            while n % p == 0:
                n //= p
        p += 1
    if n > 1:
        factors.append(n)
    return factors


def is_primitive(poly):
    """True when poly (bit i = coefficient of x^i) is primitive over GF(2)."""
    deg = poly_degree(poly)
    if deg < 1 or not poly & 1:
        return False

    # x has order exactly 2^deg - 1, tested through the prime factors of the
    # order instead of stepping through every power
    order = (1 << deg) - 1
    if poly_powmod(2 % poly, order, poly) != 1:
        return False
    return all(poly_powmod(2 % poly, order // p, poly) != 1 for p in prime_factors(order))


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

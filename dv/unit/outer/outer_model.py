# ============================================================================
# outer_model.py : BCH, descrambler and TS packetizer reference
# ============================================================================
"""Written from the outer decoder specification. The BCH reference has two
independent halves: an encoder and a bounded-distance decoder that work on
polynomial remainders modulo the generator, and the locator and Chien search
of the specification, which also fixes the output of a failed word. Every
decoded word is checked to agree between the two."""

import random

GF_M = 10
N = 762
SYNC = 0x47
PKT = 188


# ============================================================================
# Polynomials over GF(2), ints with bit i the coefficient of x^i
# ============================================================================
def pmod(a, m):
    dm = m.bit_length() - 1
    while a and a.bit_length() - 1 >= dm:
        a ^= m << (a.bit_length() - 1 - dm)
    return a


def pmul(a, b):
    r = 0
    while b:
        if b & 1:
            r ^= a
        a <<= 1
        b >>= 1
    return r


class Field:
    def __init__(self, poly):
        self.poly = poly
        self.exp = [0] * 2046
        self.log = {}
        x = 1
        for i in range(1023):
            self.exp[i] = x
            self.log[x] = i
            x <<= 1
            if x & (1 << GF_M):
                x ^= poly
        assert len(self.log) == 1023, "field polynomial is not primitive"
        for i in range(1023, 2046):
            self.exp[i] = self.exp[i - 1023]

    def mul(self, a, b):
        if a == 0 or b == 0:
            return 0
        return self.exp[self.log[a] + self.log[b]]

    def pow_alpha(self, e):
        return self.exp[e % 1023]

    def minimal_poly(self, e):
        """Minimal polynomial of alpha^e over GF(2)."""
        conj = []
        k = e % 1023
        while k not in conj:
            conj.append(k)
            k = (2 * k) % 1023
        poly = [1]                       # coefficients in GF(2^10), low first
        for c in conj:
            root = self.pow_alpha(c)
            nxt = [0] * (len(poly) + 1)
            for i, p in enumerate(poly):
                nxt[i + 1] ^= p
                nxt[i] ^= self.mul(p, root)
            poly = nxt
        out = 0
        for i, p in enumerate(poly):
            assert p in (0, 1)
            out |= p << i
        return out


FIELD_POLY = (1 << 10) | (1 << 3) | 1


def generator(field, t):
    g = field.minimal_poly(1)
    if t == 2:
        g = pmul(g, field.minimal_poly(3))
    return g


# ============================================================================
# BCH encoder and bounded-distance decoder
# ============================================================================
def k_of(t):
    return N - 10 * t


def bits_to_poly(bits):
    """Arrival position j is the coefficient of x^(761 - j)."""
    v = 0
    for j, b in enumerate(bits):
        if b:
            v |= 1 << (N - 1 - j)
    return v


def encode(msg, g, t):
    k = k_of(t)
    assert len(msg) == k
    r = pmod(bits_to_poly(list(msg) + [0] * (N - k)), g)
    parity = [(r >> (N - 1 - j)) & 1 for j in range(k, N)]
    return list(msg) + parity


class BoundedDecoder:
    def __init__(self, g, t):
        self.g = g
        self.t = t
        self.single = {}
        self.rem = [pmod(1 << (N - 1 - j), g) for j in range(N)]
        for j, r in enumerate(self.rem):
            self.single[r] = j

    def decode(self, word):
        r = pmod(bits_to_poly(word), self.g)
        if r == 0:
            return list(word), True, 0
        if r in self.single:
            out = list(word)
            out[self.single[r]] ^= 1
            return out, True, 1
        if self.t == 2:
            for j1 in range(N):
                j2 = self.single.get(r ^ self.rem[j1])
                if j2 is not None and j2 != j1:
                    out = list(word)
                    out[j1] ^= 1
                    out[j2] ^= 1
                    return out, True, 2
        return list(word), False, 0


def chien_decode(field, word, t):
    """Locator and Chien search as the specification states them."""
    s1 = s3 = 0
    for j, b in enumerate(word):
        if b:
            s1 ^= field.pow_alpha(-j)
            s3 ^= field.pow_alpha(-3 * j)
    cube = field.mul(field.mul(s1, s1), s1)
    sigma0, sigma1 = s1, field.mul(s1, s1)
    sigma2 = (s3 ^ cube) if t == 2 else 0
    early = False
    if s1 == 0:
        degree = 0
        early = t == 2 and s3 != 0
    elif sigma2 == 0:
        degree = 1
    else:
        degree = 2
    out = list(word)
    roots = 0
    if degree and not early:
        for j in range(N):
            v = sigma0 ^ field.mul(sigma1, field.pow_alpha(j)) ^ field.mul(sigma2, field.pow_alpha(2 * j))
            if v == 0:
                out[j] ^= 1
                roots += 1
    ok = not early and roots == degree
    # A failed word leaves with none of the inversions of its search
    return (out if ok else list(word)), ok, roots


# ============================================================================
# Descrambler
# ============================================================================
def scrambler_bits(poly, seed, count):
    s = seed
    out = []
    for _ in range(count):
        f = bin(s & poly).count("1") & 1
        out.append(f)
        s = ((s << 1) | f) & 0xFFFFFF
    return out


# ============================================================================
# Transmit side used by the tests
# ============================================================================
WORDS_PER_CW = {0: 4, 1: 6, 2: 8}


def ts_bitstream(packets):
    bits = []
    for pkt in packets:
        for byte in pkt:
            for i in range(7, -1, -1):
                bits.append((byte >> i) & 1)
    return bits


def make_packets(rng, count):
    return [bytes([SYNC] + [rng.randrange(256) for _ in range(PKT - 1)]) for _ in range(count)]


def build_codewords(ts_bits, rate, t, g, poly, seed, n_cw):
    """Split the scrambled TS bit stream into codewords of BCH words.
    Returns a list of codewords, each a list of BCH words (lists of bits)."""
    k = k_of(t)
    words_per_cw = WORDS_PER_CW[rate]
    info_per_cw = k * words_per_cw
    z = scrambler_bits(poly, seed, info_per_cw)
    cws = []
    pos = 0
    for _ in range(n_cw):
        chunk = ts_bits[pos:pos + info_per_cw]
        chunk = chunk + [0] * (info_per_cw - len(chunk))
        pos += info_per_cw
        scr = [b ^ s for b, s in zip(chunk, z)]
        cws.append([encode(scr[w * k:(w + 1) * k], g, t) for w in range(words_per_cw)])
    return cws


def inject_errors(rng, word, count):
    w = list(word)
    for j in rng.sample(range(N), count):
        w[j] ^= 1
    return w


# ============================================================================
# Receive side: decode, descramble, packetize
# ============================================================================
class RxModel:
    """Bit-exact reference of the outer decoder output. Codewords are given
    with their converged and disc flags; result is a list of (bytes, error)."""

    def __init__(self, field, g, t, poly, seed, flywheel, check_gen=None):
        self.check_gen = g if check_gen is None else check_gen
        self.field = field
        self.t = t
        self.poly = poly
        self.seed = seed
        self.flywheel = max(flywheel, 1)
        self.bounded = BoundedDecoder(g, t)
        self.packets = []
        self.bch_fail = 0
        self.bch_corrected = 0
        self.discards = 0
        self.sync_lost = 0
        self._reset_sync()

    def _reset_sync(self):
        self.state = "hunt"
        self.locked = False
        self.window = []
        self.cur = None
        self.pending = None
        self.misses = 0
        self.bitbuf = []

    def _discard_open(self):
        if self.state == "packet" or (self.state == "byte" and not self.locked):
            self.discards += 1

    def codeword(self, words, converged=True, disc=False):
        if disc:
            self._discard_open()
            self._reset_sync()
        k = k_of(self.t)
        z = scrambler_bits(self.poly, self.seed, k * len(words))
        zi = 0
        for word in words:
            out, ok, roots = chien_decode(self.field, word, self.t)
            ref, ref_ok, _ = self.bounded.decode(word)
            assert ok == ref_ok, "specification decoder and bounded-distance decoder disagree"
            if ok and pmod(bits_to_poly(out), self.check_gen) != 0:
                ok = False
                self.bch_fail += 1
            elif ok:
                assert out == ref
                if roots:
                    self.bch_corrected += 1
            else:
                self.bch_fail += 1
            bad = (not ok) or (not converged)
            for j in range(k):
                self._bit(out[j] ^ z[zi], bad)
                zi += 1

    def stop(self):
        self._discard_open()
        self._reset_sync()

    def _start(self, byte_bits, bad):
        self.cur = {"bytes": [SYNC if False else self._value(byte_bits)], "bad": bad}
        self.state = "packet"
        self.bitbuf = []

    @staticmethod
    def _value(bits):
        v = 0
        for b in bits:
            v = (v << 1) | b
        return v

    def _bit(self, d, bad):
        self.window = (self.window + [(d, bad)])[-8:]
        if self.state == "hunt":
            if len(self.window) == 8 and self._value([b for b, _ in self.window]) == SYNC:
                self._start([b for b, _ in self.window], any(x for _, x in self.window))
            return
        self.bitbuf.append((d, bad))
        if len(self.bitbuf) < 8:
            return
        value = self._value([b for b, _ in self.bitbuf])
        bbad = any(x for _, x in self.bitbuf)
        self.bitbuf = []
        if self.state == "packet":
            self.cur["bytes"].append(value)
            self.cur["bad"] |= bbad
            if len(self.cur["bytes"]) == PKT:
                if self.locked:
                    self.packets.append((bytes(self.cur["bytes"]), self.cur["bad"]))
                else:
                    self.pending = self.cur
                self.cur = None
                self.state = "byte"
            return
        # state "byte": the sync byte of the next packet
        if not self.locked:
            if value == SYNC:
                self.packets.append((bytes(self.pending["bytes"]), self.pending["bad"]))
                self.locked = True
                self.misses = 0
                self._open(value, bbad)
            else:
                self.pending = None
                self.state = "hunt"
            return
        if value == SYNC:
            self.misses = 0
            self._open(value, bbad)
        elif self.misses + 1 >= self.flywheel:
            self.sync_lost += 1
            self.misses = 0
            self.locked = False
            self.state = "hunt"
        else:
            self.misses += 1
            self._open(value, bbad)

    def _open(self, value, bad):
        self.cur = {"bytes": [value], "bad": bad}
        self.state = "packet"


def random_bits(rng, n):
    return [rng.randrange(2) for _ in range(n)]


__all__ = [
    "Field", "FIELD_POLY", "generator", "encode", "BoundedDecoder", "chien_decode",
    "scrambler_bits", "ts_bitstream", "make_packets", "build_codewords", "inject_errors",
    "RxModel", "k_of", "WORDS_PER_CW", "random",
]

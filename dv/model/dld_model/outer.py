# ============================================================================
# outer.py : BCH decoder, descrambler and TS packetizer
# ============================================================================
"""Bit-exact to the outer decoder specification, sections 4 to 6. Position j
of a 762-bit BCH word is the coefficient of x^(761 - j). The TS bit stream is
the concatenation of the BCH messages of an LDPC codeword, descrambled with
the generator restarted at that codeword. A bounded-distance decoder on
remainders modulo the generator stands beside the locator and Chien search,
and every decoded word is checked to agree between the two."""

import numpy as np

from . import gf2, ldpc_code, tables, tx

N = tables.BCH_N
GF_M = tables.GF_M
ORDER = (1 << GF_M) - 1
SYNC = 0x47
PKT = tx.TS_LEN
PACKET_BITS = 8 * PKT

# Field polynomial x^10 + x^3 + 1 of the unit tests
FIELD_POLY = (1 << 10) | (1 << 3) | 1


# ============================================================================
# Field and polynomials
# ============================================================================
class Field:

    def __init__(self, poly=None):
        self.poly = poly or tables.field_polynomial()
        self.exp = np.zeros(2 * ORDER, dtype=np.int64)
        self.log = np.full(ORDER + 1, -1, dtype=np.int64)
        value = 1
        for power in range(ORDER):
            self.exp[power] = self.exp[power + ORDER] = value
            self.log[value] = power
            value <<= 1
            if value >> GF_M & 1:
                value ^= self.poly
        assert (self.log[1:] >= 0).all(), "field polynomial is not primitive"

    def mul(self, a, b):
        if a == 0 or b == 0:
            return 0
        return int(self.exp[self.log[a] + self.log[b]])

    def inv(self, a):
        return int(self.exp[(ORDER - self.log[a]) % ORDER])

    def power(self, a, n):
        if a == 0:
            return 0
        return int(self.exp[(self.log[a] * n) % ORDER])

    def pow_alpha(self, e):
        return int(self.exp[e % ORDER])

    def minimal_poly(self, e):
        """Minimal polynomial of alpha^e over GF(2)."""
        return tables.minimal_polynomial(e, self.poly)


FIELD = None


def field():
    global FIELD
    if FIELD is None:
        FIELD = Field()
    return FIELD


def generator(gf, t):
    g = gf.minimal_poly(1)
    if t == 2:
        g = gf2.poly_mul(g, gf.minimal_poly(3))
    return g


pmod = gf2.poly_mod
pmul = gf2.poly_mul


def k_of(t):
    return tables.bch_k(t)


def bits_to_poly(bits):
    value = 0
    for j, bit in enumerate(bits):
        if bit:
            value |= 1 << (N - 1 - j)
    return value


# ============================================================================
# BCH encoder and bounded-distance decoder
# ============================================================================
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


# ============================================================================
# BCH decoder of the specification
# ============================================================================
def chien_decode(gf, word, t):
    """Syndromes, locator and Chien search. Returns (corrected bits, the
    word did not fail before the generator check, roots found)."""
    s1 = s3 = 0
    for j, b in enumerate(word):
        if b:
            s1 ^= gf.pow_alpha(-j)
            s3 ^= gf.pow_alpha(-3 * j)
    cube = gf.mul(gf.mul(s1, s1), s1)
    sigma0, sigma1 = s1, gf.mul(s1, s1)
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
            v = sigma0 ^ gf.mul(sigma1, gf.pow_alpha(j)) ^ gf.mul(sigma2, gf.pow_alpha(2 * j))
            if v == 0:
                out[j] ^= 1
                roots += 1
    ok = not early and roots == degree
    # A failed word leaves with none of the inversions of its search
    return (out if ok else list(word)), ok, roots


def generator_remainder(word, gen, t):
    """Remainder of the generator check, with BCH_GEN added at bit 10t."""
    degree = GF_M * t
    r = 0
    for bit in word:
        v = (r << 1) | int(bit)
        if v >> degree & 1:
            v ^= gen
        r = v & 0xFFFFF
    return r


def bch_decode(bits, t, gf=None, gen=None):
    """(corrected bits, failed) of one word with the loaded tables, or the
    given field and generator. A failed word leaves as it was received,
    also when only the generator check failed."""
    gf = gf or field()
    gen = tables.bch_generator(t) if gen is None else gen
    word = [int(b) for b in bits]
    out, ok, _ = chien_decode(gf, word, t)
    if ok and generator_remainder(out, gen, t):
        ok = False
        out = word
    return np.array(out, dtype=np.uint8), not ok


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


def loaded_scrambler():
    words = tables.outer_table(1)
    return int(words[2]), int(words[3])


def decode_codeword(info_bits, rate, t):
    """TS bits of one LDPC codeword and the failure of each BCH codeword."""
    k = k_of(t)
    messages = []
    failures = []
    for block in range(tx.bch_per_codeword(rate)):
        word, failed = bch_decode(info_bits[block * N:(block + 1) * N], t)
        messages.append(word[:k])
        failures.append(failed)
    scrambled = np.concatenate(messages)
    z = np.array(scrambler_bits(*loaded_scrambler(), scrambled.size), dtype=np.uint8)
    return scrambled ^ z, failures


def packet_errors(rate, t, codeword_failed, bch_failed):
    """Expected error flag of every packet of a stream that starts with
    codeword 0 and packet 0. codeword_failed[c] is the LDPC outcome and
    bch_failed[c][b] that of BCH codeword b of LDPC codeword c."""
    k = k_of(t)
    per_cw = tx.bch_per_codeword(rate)
    bits = len(codeword_failed) * per_cw * k
    flags = np.zeros(bits // PACKET_BITS, dtype=bool)
    for c, ldpc_failed in enumerate(codeword_failed):
        for b in range(per_cw):
            if not (ldpc_failed or bch_failed[c][b]):
                continue
            start = (c * per_cw + b) * k
            first = start // PACKET_BITS
            last = min((start + k - 1) // PACKET_BITS, flags.size - 1)
            flags[first:last + 1] = True
    return flags


def info_bits_per_codeword(rate):
    return ldpc_code.INFO_BITS[rate]


# ============================================================================
# Packetizer
# ============================================================================
class Packetizer:
    """TS sync search, lock confirmation, flywheel and packet flags of
    section 6, with a consumer that never lets the FIFO fill. Bits are
    pushed with the status of their BCH word and LDPC codeword (failed when
    True) and with that of the BCH word alone, and codeword_end follows the
    last bit of every LDPC codeword whose end reaches the packetizer.
    dropped counts the ts_drop events, which with that consumer are only the
    packets freed at a loss of sync at a wrong sync byte (section 6.3) and
    those that the search after it passes over (section 6.5). Points of the
    search are counted up to the sync byte of the first packet of the new
    lock, as the count's definition gives, so a point that falls at the end
    of a later sync byte of that lock is not counted."""

    def __init__(self, flywheel, confirm=3):
        self.flywheel = max(1, flywheel)
        self.confirm = max(2, confirm)
        self.packets = []            # (bytes, flag) in commit order
        self.discarded = 0
        self.dropped = 0
        self.freed = 0
        self.passed_over = 0
        self.sync_lost = 0
        self.search = None           # bits after the mark, negative ahead of it
        self.kept = 0
        self.pending = 0             # points before the start being confirmed
        self.freed_pending = 0       # packets freed at the loss
        self._hunt()

    def _hunt(self, window=0, count=0, flags=()):
        self.state = "hunt"
        self.window = window
        self.count = count
        self.hunt_flags = list(flags)
        self.locked = False
        self.miss = 0
        self.current = None          # list of bits of the open packet
        self.flag = False
        self.held = []               # packets of a lock not yet confirmed
        self.sync_seen = 0
        self.suspect = False         # a bridged sync byte of decoded words

    def restart(self):
        """A discontinuity or a stop: the open packet is discarded."""
        if self.current is not None or self.held:
            self.discarded += 1
        self._end_search()
        self._hunt()

    # ------------------------------------------------------------------------
    # Search after a loss of sync
    # ------------------------------------------------------------------------
    def _lose(self, freed, ahead):
        """A loss of sync at a wrong sync byte, with the packets freed and
        the bits from the loss to the mark on the old grid."""
        self.sync_lost += 1
        self.search = -ahead
        self.kept = 0
        self.pending = 0
        self.freed_pending = freed

    def _pass(self, count):
        self.passed_over += count
        self.dropped += count

    def _end_search(self):
        """A search that ends at a discontinuity, a stop or a lock. Only a
        lock gives the packets freed at the loss and the points passed over,
        at most 255 together."""
        self.search = None
        self.kept = 0
        self.pending = 0
        self.freed_pending = 0

    def _search_step(self):
        """One bit of the search. A point half a packet past each whole
        packet after the mark is counted while no start waits for
        confirmation, and kept while one does."""
        if self.search is None:
            return
        self.search += 1
        if self.search <= 0 or self.search % PACKET_BITS != PACKET_BITS // 2:
            return
        if self.state == "hunt":
            self.pending += 1
        else:
            self.kept += 1

    def _start(self, flag):
        """A packet starts with 0x47 whatever byte the flywheel bridged, and
        the received byte still counts for its flag."""
        self.state = "packet"
        self.current = [(SYNC >> (7 - i)) & 1 for i in range(8)]
        self.flag = flag

    def _commit(self, bits, flag):
        self.packets.append((bytes(np.packbits(np.array(bits, dtype=np.uint8))), int(flag)))

    def push(self, bit, failed, word_failed=None):
        word_failed = failed if word_failed is None else word_failed
        self._search_step()
        if self.state == "hunt":
            self.window = ((self.window << 1) | bit) & 0xFF
            self.count += 1
            self.hunt_flags = (self.hunt_flags + [failed])[-8:]
            if self.count >= 8 and self.window == SYNC:
                self.sync_seen = 1
                self._start(any(self.hunt_flags))
            return

        if self.state == "packet":
            self.current.append(bit)
            self.flag |= failed
            if len(self.current) == PACKET_BITS:
                if self.locked and not self.suspect:
                    self._commit(self.current, self.flag)
                else:
                    self.held.append((self.current, self.flag))
                self.state = "sync"
                self.current = None
                self.sync_bits = []
                self.sync_flags = []
                self.sync_word_failed = False
            return

        # Sync byte. Back in HUNT the window keeps the status of each bit.
        self.sync_bits.append(bit)
        self.sync_flags.append(failed)
        self.sync_word_failed |= bool(word_failed)
        if len(self.sync_bits) < 8:
            return
        byte = int("".join(str(b) for b in self.sync_bits), 2)
        flags = self.sync_flags
        if not self.locked:
            if byte != SYNC:
                # The points kept for the rejected start count
                self.pending += self.kept
                self.kept = 0
                self._hunt(window=byte, count=8, flags=flags)
                return
            self.sync_seen += 1
            if self.sync_seen >= self.confirm:
                for packet in self.held:
                    self._commit(*packet)
                self.held = []
                self.locked = True
                self.miss = 0
                if self.search is not None:
                    # Both counts are given here, saturated together
                    freed = min(self.freed_pending, 255)
                    passed = min(self.pending, 255 - freed)
                    self.freed += freed
                    self.dropped += freed
                    self._pass(passed)
                self._end_search()
            self._start(any(flags))
        elif byte == SYNC:
            self.miss = 0
            self._start(any(flags))
        elif self.miss + 1 >= self.flywheel:
            # Packets held for a bridged byte of decoded words are freed and
            # counted as dropped. No packet is open here, and the mark is
            # this byte.
            self._lose(len(self.held), 0)
            self._hunt(window=byte, count=8, flags=flags)
        else:
            # A wrong sync byte of decoded BCH words is settled at the end of
            # its LDPC codeword, and its packets are held until then
            self.miss += 1
            self.suspect |= not self.sync_word_failed
            self._start(any(flags))

    def codeword_end(self, converged):
        """End of an LDPC codeword, after its last information bit."""
        if self.state == "sync" and self.sync_bits and not converged:
            self.sync_word_failed = True
        if not self.suspect:
            return
        self.suspect = False
        if converged:
            # The packet grid is wrong. The held packets and the open one are
            # freed, and each is counted as dropped.
            if self.current is not None:
                ahead = PACKET_BITS - len(self.current) + 8
            else:
                ahead = 8 - len(self.sync_bits)
            self._lose(len(self.held) + (self.current is not None), ahead)
            self._hunt()
        else:
            for packet in self.held:
                self._commit(*packet)
            self.held = []


# ============================================================================
# Receive side: decode, descramble, packetize
# ============================================================================
class RxModel:
    """Outer decoder output for codewords given as lists of 762-bit BCH
    words with their converged and disc flags. packets lists (bytes, error).
    check_gen is the loaded BCH_GEN where it differs from the generator."""

    def __init__(self, gf, g, t, poly, seed, flywheel, check_gen=None, confirm=3):
        self.check_gen = g if check_gen is None else check_gen
        self.field = gf
        self.t = t
        self.poly = poly
        self.seed = seed
        self.bounded = BoundedDecoder(g, t)
        self.packetizer = Packetizer(flywheel, confirm)
        self.bch_fail = 0
        self.bch_corrected = 0

    @property
    def packets(self):
        return self.packetizer.packets

    @packets.setter
    def packets(self, kept):
        self.packetizer.packets = list(kept)

    @property
    def discards(self):
        return self.packetizer.discarded

    @property
    def sync_lost(self):
        return self.packetizer.sync_lost

    @property
    def drops(self):
        return self.packetizer.dropped

    def codeword(self, words, converged=True, disc=False, whole=True):
        """whole is False for a codeword whose last word was cut off, so that
        its end never reaches the packetizer."""
        if disc:
            self.packetizer.restart()
        k = k_of(self.t)
        z = scrambler_bits(self.poly, self.seed, k * len(words))
        zi = 0
        for word in words:
            out, ok, roots = chien_decode(self.field, word, self.t)
            ref, ref_ok, _ = self.bounded.decode(word)
            assert ok == ref_ok, "specification decoder and bounded-distance decoder disagree"
            if ok and generator_remainder(out, self.check_gen, self.t):
                ok = False
                out = list(word)
            elif ok:
                assert out == ref
                if roots:
                    self.bch_corrected += 1
            if not ok:
                self.bch_fail += 1
            bad = (not ok) or (not converged)
            for j in range(k):
                self.packetizer.push(out[j] ^ z[zi], bad, not ok)
                zi += 1
        if whole:
            self.packetizer.codeword_end(converged)

    def stop(self):
        self.packetizer.restart()


def outer_stream(codewords, t, flywheel=3, confirm=3):
    """Packets and flags for LDPC output codewords given as dicts of bits,
    rate, converged and disc, in order, with the loaded tables."""
    model = RxModel(field(), tables.bch_generator(t), t, *loaded_scrambler(), flywheel,
                    confirm=confirm)
    for word in codewords:
        bits = [int(b) for b in word["bits"]]
        blocks = [bits[b * N:(b + 1) * N] for b in range(tx.bch_per_codeword(word["rate"]))]
        model.codeword(blocks, bool(word["converged"]), bool(word["disc"]))
    return model


# ============================================================================
# Transmit side of the unit tests
# ============================================================================
WORDS_PER_CW = {rate: tx.bch_per_codeword(rate) for rate in (0, 1, 2)}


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

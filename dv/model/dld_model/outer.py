# ============================================================================
# outer.py : BCH decoder, descrambler and packet error flags
# ============================================================================
"""The BCH decoder corrects up to t errors in each 762-bit codeword and
reports failure otherwise. The first bit of a codeword is the coefficient of
x^761. The TS bit stream is the concatenation of the BCH messages of an LDPC
codeword, descrambled with the generator restarted at that codeword."""

import numpy as np

from . import ldpc_code, tables, tx

N = tables.BCH_N
ORDER = (1 << tables.GF_M) - 1


class Field:

    def __init__(self, poly=None):
        poly = poly or tables.field_polynomial()
        self.exp = np.zeros(2 * ORDER, dtype=np.int64)
        self.log = np.full(ORDER + 1, -1, dtype=np.int64)
        value = 1
        for power in range(ORDER):
            self.exp[power] = self.exp[power + ORDER] = value
            self.log[value] = power
            value <<= 1
            if value >> tables.GF_M & 1:
                value ^= poly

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


FIELD = None


def field():
    global FIELD
    if FIELD is None:
        FIELD = Field()
    return FIELD


def syndrome(bits, power):
    """S_power = r(alpha^power), r's coefficient of x^(N-1-p) at bit p."""
    gf = field()
    exponents = (N - 1 - np.flatnonzero(np.asarray(bits))) * power % ORDER
    value = 0
    for e in exponents:
        value ^= int(gf.exp[e])
    return value


def bch_decode(bits, t):
    """(corrected bits, failed). At most t errors are corrected. A failed
    word keeps the inversions at the locator roots found in its 762
    positions."""
    gf = field()
    bits = np.asarray(bits, dtype=np.uint8).copy()
    s1 = syndrome(bits, 1)
    if t == 1:
        if s1 == 0:
            return bits, False
        position = N - 1 - int(gf.log[s1])
        if position < 0:
            return bits, True
        bits[position] ^= 1
        return bits, False

    s3 = syndrome(bits, 3)
    if s1 == 0 and s3 == 0:
        return bits, False
    if s1 == 0:
        return bits, True
    if s3 == gf.power(s1, 3):
        position = N - 1 - int(gf.log[s1])
        if position < 0:
            return bits, True
        bits[position] ^= 1
        return bits, False

    # sigma(x) = 1 + s1 x + (s3 / s1 + s1^2) x^2, roots at alpha^-e
    sigma2 = gf.mul(s3, gf.inv(s1)) ^ gf.power(s1, 2)
    roots = []
    for e in range(N):
        x = int(gf.exp[(ORDER - e) % ORDER])
        if 1 ^ gf.mul(s1, x) ^ gf.mul(sigma2, gf.mul(x, x)) == 0:
            roots.append(e)
    # A failed word keeps the inversions at the roots that were found
    for e in roots:
        bits[N - 1 - e] ^= 1
    return bits, len(roots) != 2


def decode_codeword(info_bits, rate, t):
    """TS bits of one LDPC codeword and the failure of each BCH codeword."""
    k = tables.bch_k(t)
    messages = []
    failures = []
    for block in range(tx.bch_per_codeword(rate)):
        word, failed = bch_decode(info_bits[block * N:(block + 1) * N], t)
        messages.append(word[:k])
        failures.append(failed)
    scrambled = np.concatenate(messages)
    return scrambled ^ tx.scramble_sequence(scrambled.size), failures


def packet_errors(rate, t, codeword_failed, bch_failed):
    """Expected error flag of every packet of a stream that starts with
    codeword 0 and packet 0. codeword_failed[c] is the LDPC outcome and
    bch_failed[c][b] that of BCH codeword b of LDPC codeword c."""
    k = tables.bch_k(t)
    per_cw = tx.bch_per_codeword(rate)
    bits = len(codeword_failed) * per_cw * k
    packet_bits = 8 * tx.TS_LEN
    flags = np.zeros(bits // packet_bits, dtype=bool)
    for c, ldpc_failed in enumerate(codeword_failed):
        for b in range(per_cw):
            if not (ldpc_failed or bch_failed[c][b]):
                continue
            start = (c * per_cw + b) * k
            first = start // packet_bits
            last = min((start + k - 1) // packet_bits, flags.size - 1)
            flags[first:last + 1] = True
    return flags


def info_bits_per_codeword(rate):
    return ldpc_code.INFO_BITS[rate]


# ============================================================================
# Packetizer
# ============================================================================
SYNC = 0x47
PACKET_BITS = 8 * tx.TS_LEN


class Packetizer:
    """TS sync search, flywheel and packet flags of the outer decoder
    specification, section 6, with a consumer that never lets the FIFO fill.
    Bits are pushed with the status of their words (True when failed)."""

    def __init__(self, flywheel):
        self.flywheel = max(1, flywheel)
        self.packets = []            # (bytes, flag) in commit order
        self.discarded = 0
        self.sync_lost = 0
        self._hunt()

    def _hunt(self, window=0, count=0):
        self.state = "hunt"
        self.window = window
        self.count = count
        self.locked = False
        self.miss = 0
        self.current = None          # list of bits of the open packet
        self.flag = False
        self.waiting = None          # unconfirmed packet waiting for its sync byte

    def restart(self):
        """A discontinuity or a stop: the open packet is discarded."""
        if self.current is not None or self.waiting is not None:
            self.discarded += 1
        self._hunt()

    def _start(self, bits, flag):
        self.state = "packet"
        self.current = list(bits)
        self.flag = flag

    def _commit(self, bits, flag):
        self.packets.append((bytes(np.packbits(np.array(bits, dtype=np.uint8))), int(flag)))

    def push(self, bit, failed):
        if self.state == "hunt":
            self.window = ((self.window << 1) | bit) & 0xFF
            self.count += 1
            self.hunt_flags = (getattr(self, "hunt_flags", []) + [failed])[-8:]
            if self.count >= 8 and self.window == SYNC:
                self._start([(SYNC >> (7 - i)) & 1 for i in range(8)], any(self.hunt_flags))
            return

        if self.state == "packet":
            self.current.append(bit)
            self.flag |= failed
            if len(self.current) == PACKET_BITS:
                if self.locked:
                    self._commit(self.current, self.flag)
                else:
                    self.waiting = (self.current, self.flag)
                self.state = "sync"
                self.current = None
                self.sync_bits = []
                self.sync_flags = False
            return

        # Sync byte
        self.sync_bits.append(bit)
        self.sync_flags |= failed
        if len(self.sync_bits) < 8:
            return
        byte = int("".join(str(b) for b in self.sync_bits), 2)
        bits, flags = self.sync_bits, self.sync_flags
        if not self.locked:
            if byte == SYNC:
                self._commit(*self.waiting)
                self.waiting = None
                self.locked = True
                self.miss = 0
                self._start(bits, flags)
            else:
                self.waiting = None
                self._hunt(window=byte, count=8)
                self.hunt_flags = [flags] * 8
        elif byte == SYNC:
            self.miss = 0
            self._start(bits, flags)
        elif self.miss + 1 >= self.flywheel:
            self.sync_lost += 1
            self._hunt(window=byte, count=8)
            self.hunt_flags = [flags] * 8
        else:
            self.miss += 1
            self._start(bits, flags)
            self.locked = True


def outer_stream(codewords, t, flywheel=3):
    """Packets and flags for LDPC output codewords given as dicts of bits,
    converged and disc, in order."""
    packetizer = Packetizer(flywheel)
    for word in codewords:
        if word["disc"]:
            packetizer.restart()
        k = tables.bch_k(t)
        bits = np.array(word["bits"], dtype=np.uint8)
        ts_bits, failures = decode_codeword(bits, word["rate"], t)
        for n, bit in enumerate(ts_bits):
            packetizer.push(int(bit), failures[n // k] or not word["converged"])
    return packetizer

# ============================================================================
# tx.py : DTMB-like transmitter built on the team-made tables
# ============================================================================

import dataclasses

import numpy as np

from . import constellation, gf2, ldpc_code, tables

TS_LEN    = 188
TS_SYNC   = 0x47
SPS       = 4
ROLLOFF   = 0.05
RRC_SPAN  = 32            # symbols each side of the centre at 4 samples per symbol
ADC_BITS  = 12
ADC_RMS   = 400           # RMS of each of I and Q in ADC codes, 14 dB below full scale


@dataclasses.dataclass
class TxMode:
    hdr_mode: int = 0              # 0 PN420, 1 PN595, 2 PN945
    carrier: int = 0               # 0 multi-carrier, 1 single-carrier
    qam: int = tables.QAM_16
    rate: int = tables.RATE_06
    tdi_m: int = 240
    bch_t: int = 1
    test_m: tuple = (1, 2)

    @property
    def si_pattern(self):
        return tables.mode_pattern(self.qam, self.rate, self.tdi_m, self.test_m)


# ============================================================================
# Outer code
# ============================================================================
def scramble_sequence(length):
    """Descrambler output bits from SCR_SEED, restarted at every LDPC
    codeword: z = parity(s AND SCR_POLY), then s = (s << 1 | z) mod 2^24."""
    words = tables.outer_table(1)
    taps, state = int(words[2]), int(words[3])
    out = np.zeros(length, dtype=np.uint8)
    for n in range(length):
        z = bin(state & taps).count("1") & 1
        out[n] = z
        state = ((state << 1) | z) & 0xFFFFFF
    return out


def bch_encode(message, t):
    """Systematic BCH: message first (highest power first), then parity."""
    gen = tables.bch_generator(t)
    parity_len = 10 * t
    value = 0
    for bit in message:
        value = (value << 1) | int(bit)
    remainder = gf2.poly_mod(value << parity_len, gen)
    parity = [(remainder >> (parity_len - 1 - i)) & 1 for i in range(parity_len)]
    return np.concatenate([np.asarray(message, dtype=np.uint8), np.array(parity, dtype=np.uint8)])


def bch_per_codeword(rate):
    return ldpc_code.INFO_BITS[rate] // tables.BCH_N


def ts_bits_per_codeword(rate, t):
    return bch_per_codeword(rate) * tables.bch_k(t)


def bytes_to_bits(data):
    return np.unpackbits(np.asarray(data, dtype=np.uint8))


def bits_to_bytes(bits):
    return np.packbits(np.asarray(bits, dtype=np.uint8))


def ts_packets(count, rng):
    packets = rng.integers(0, 256, (count, TS_LEN), dtype=np.uint8)
    packets[:, 0] = TS_SYNC
    return packets


def encode_codeword(ts_bits, mode, code):
    """7,488 coded bits from one codeword's share of the TS bit stream."""
    scrambled = ts_bits ^ scramble_sequence(ts_bits.size)
    k = tables.bch_k(mode.bch_t)
    blocks = [bch_encode(scrambled[i * k:(i + 1) * k], mode.bch_t)
              for i in range(bch_per_codeword(mode.rate))]
    return code.encode(np.concatenate(blocks))


def nr_encode(bits):
    """4QAM-NR: 8 bits in, 16 bits out per codeword of the codebook."""
    book = tables.nr_codebook()
    groups = np.asarray(bits, dtype=np.int64).reshape(-1, 8) @ (1 << np.arange(8))
    words = book[groups]
    return ((words[:, None] >> np.arange(16)) & 1).astype(np.uint8).reshape(-1)


# ============================================================================
# Time interleaver
# ============================================================================
class TimeInterleaver:
    """Branch i delays its symbols by i x M visits. The branches start filled
    with the given symbols, zero when none are given."""

    def __init__(self, m, branches=52, fill=None):
        self.m = m
        self.branches = branches
        self.lines = [np.zeros(i * m, dtype=complex) if fill is None else fill(i * m)
                      for i in range(branches)]
        self.heads = [0] * branches
        self.branch = 0

    def push(self, symbols):
        out = np.empty(len(symbols), dtype=complex)
        for n, sym in enumerate(symbols):
            line = self.lines[self.branch]
            if line.size:
                head = self.heads[self.branch]
                out[n] = line[head]
                line[head] = sym
                self.heads[self.branch] = (head + 1) % line.size
            else:
                out[n] = sym
            self.branch = (self.branch + 1) % self.branches
        return out


# ============================================================================
# Pulse shaping
# ============================================================================
def header_symbols(hdr_mode):
    """Header symbols of +-1+-j beside a body of unit power, so the header is
    3 dB above the body and one header component is one unit of the data
    constellation's scale, as the channel estimator's taps assume."""
    return tables.header_symbols(hdr_mode)


def rrc_taps(sps, span, rolloff=ROLLOFF):
    """Unit-energy root-raised-cosine, 2 span sps + 1 taps."""
    t = np.arange(-span * sps, span * sps + 1) / sps
    taps = np.zeros(t.size)
    for n, x in enumerate(t):
        if abs(x) < 1e-12:
            taps[n] = 1 - rolloff + 4 * rolloff / np.pi
        elif abs(abs(x) - 1 / (4 * rolloff)) < 1e-9:
            taps[n] = rolloff / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * rolloff))
                                               + (1 - 2 / np.pi) * np.cos(np.pi / (4 * rolloff)))
        else:
            taps[n] = (np.sin(np.pi * x * (1 - rolloff)) + 4 * rolloff * x
                       * np.cos(np.pi * x * (1 + rolloff))) / (np.pi * x * (1 - (4 * rolloff * x) ** 2))
    return taps / np.sqrt(np.sum(taps ** 2))


def rrc_table(taps=129):
    """TBL_RRC words 0..64 at 2 samples per symbol, c[0] the centre, 1.15."""
    half = (taps - 1) // 2
    coeffs = rrc_taps(2, half / 2)
    coeffs = coeffs / np.sum(np.abs(coeffs)) * 2.0
    centre = coeffs.size // 2
    words = np.zeros(65, dtype=np.uint32)
    for n in range(half + 1):
        value = int(np.clip(np.round(coeffs[centre + n] * 32768), -32768, 32767))
        words[n] = value & 0xFFFF
    return words


# ============================================================================
# Transmitter
# ============================================================================
class Transmitter:
    """Frames of header and body, from TS packets to 12-bit samples."""

    def __init__(self, mode=None, seed=1):
        self.mode = mode or TxMode()
        self.rng = np.random.default_rng(seed)
        self.codes = {}
        self.perm = tables.permutation()

    def code(self, rate):
        if rate not in self.codes:
            self.codes[rate] = ldpc_code.LdpcCode(rate)
        return self.codes[rate]

    def data_symbols(self, frames, mode=None):
        """Data symbols in codeword order before the time interleaver. The
        first codeword starts at the first symbol."""
        mode = mode or self.mode
        per_cw = ts_bits_per_codeword(mode.rate, mode.bch_t)
        bits_per_sym = 1 if mode.qam == tables.QAM_4NR else constellation.BITS[mode.qam]
        needed = frames * tables.DATA_LEN * bits_per_sym
        codewords = -(-needed // ldpc_code.CODE_LEN)
        packets = ts_packets(-(-codewords * per_cw // (8 * TS_LEN)), self.rng)
        stream = bytes_to_bits(packets.reshape(-1))
        coded = np.concatenate([
            encode_codeword(stream[i * per_cw:(i + 1) * per_cw], mode, self.code(mode.rate))
            for i in range(codewords)])
        if mode.qam == tables.QAM_4NR:
            coded = nr_encode(coded)
        symbols = constellation.map_bits(coded, mode.qam)
        self.packets = packets
        self.codewords = codewords
        self.ts_bits = codewords * per_cw
        return symbols[:frames * tables.DATA_LEN]

    def body(self, data, si_pattern, carrier=None):
        """One 3,780-symbol body in the time domain."""
        carrier = self.mode.carrier if carrier is None else carrier
        symbols = np.concatenate([tables.si_symbols(si_pattern) / np.sqrt(2), data])
        if carrier == 1:
            return symbols
        carriers = np.zeros(tables.BODY_LEN, dtype=complex)
        carriers[self.perm] = symbols
        return np.fft.ifft(carriers) * np.sqrt(tables.BODY_LEN)

    def symbols(self, frames, changes=None):
        """Whole frames at one sample per symbol, unit body power. changes maps
        a frame number to the mode that starts there. Codewords restart at
        each change and the last partial codeword before it is cut. A new M
        or carrier mode restarts the interleaver, which drops what it holds
        and refills with points of the constellation of the frame before. A
        frame is sent behind a header of its own header mode."""
        changes = dict(changes or {})
        changes[0] = self.mode
        starts = sorted(f for f in changes if f < frames)
        data = []
        packets = []
        self.frame_modes = []
        for n, first in enumerate(starts):
            last = starts[n + 1] if n + 1 < len(starts) else frames
            data.append(self.data_symbols(last - first, changes[first]))
            packets.append(self.packets)
            self.frame_modes += [changes[first]] * (last - first)
        self.packets = np.concatenate(packets)
        data = np.concatenate(data)

        interleaved = []
        interleaver = None
        for frame in range(frames):
            mode = self.frame_modes[frame]
            before = self.frame_modes[frame - 1] if frame else self.mode
            if interleaver is None or (mode.tdi_m, mode.carrier) != (before.tdi_m, before.carrier):
                points = constellation.unit_points(before.qam)
                interleaver = TimeInterleaver(mode.tdi_m,
                                              fill=lambda n, p=points: self.rng.choice(p, n))
            chunk = data[frame * tables.DATA_LEN:(frame + 1) * tables.DATA_LEN]
            interleaved.append(interleaver.push(chunk))
        self.interleaved = np.concatenate(interleaved)
        out = []
        self.bodies = []
        for frame in range(frames):
            mode = self.frame_modes[frame]
            chunk = self.interleaved[frame * tables.DATA_LEN:(frame + 1) * tables.DATA_LEN]
            body = self.body(chunk, mode.si_pattern, mode.carrier)
            self.bodies.append(body)
            out.extend([header_symbols(mode.hdr_mode), body])
        out.append(header_symbols(self.frame_modes[-1].hdr_mode))
        return np.concatenate(out)

    def samples(self, frames, changes=None):
        """Shaped samples at 4 per symbol, float, unit symbol power."""
        return shape(self.symbols(frames, changes))


def shape(symbols):
    """Root-raised-cosine shaping from one to four samples per symbol."""
    up = np.zeros(symbols.size * SPS, dtype=complex)
    up[::SPS] = symbols
    return np.convolve(up, rrc_taps(SPS, RRC_SPAN), mode="same")


def quantize(samples, rms=ADC_RMS, bits=ADC_BITS):
    """Scale to the given RMS per component, round and saturate."""
    scale = rms / np.sqrt(np.mean(np.abs(samples) ** 2) / 2)
    limit = (1 << (bits - 1)) - 1
    i = np.clip(np.round(samples.real * scale), -limit - 1, limit).astype(np.int16)
    q = np.clip(np.round(samples.imag * scale), -limit - 1, limit).astype(np.int16)
    return i, q

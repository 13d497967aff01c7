# ============================================================================
# dtmb_frame.py : headers, channel and frame-ring contents for chest and hdrrm
# ============================================================================

import numpy as np

HDR_LEN   = {0: 420, 1: 595, 2: 945}
HDR_PRE   = {0: 82, 1: 0, 2: 217}
HDR_CORE  = {0: 255, 1: 595, 2: 511}
BODY_LEN  = 3780
RING_SIZE = 12288
AMPLITUDE = 400

# Feedback taps of the team-made m-sequences (degree, exponents)
LFSR = {0: (8, (8, 6, 5, 4)), 1: (10, (10, 3)), 2: (9, (9, 5))}


def m_sequence(mode):
    degree, taps = LFSR[mode]
    state = 1
    bits = []
    for _ in range((1 << degree) - 1):
        bits.append(state & 1)
        feedback = 0
        for t in taps:
            feedback ^= (state >> (degree - t)) & 1
        state = (state >> 1) | (feedback << (degree - 1))
    return np.array(bits, dtype=np.int64)


def header_bits(mode):
    """Whole header: cyclic pre- and post-extensions around the core."""
    core = m_sequence(mode)
    if mode == 1:
        return core[:595]
    pre = HDR_PRE[mode]
    post = HDR_LEN[mode] - pre - HDR_CORE[mode]
    return np.concatenate([core[-pre:], core, core[:post]])


def header_symbols(mode):
    """Bit 0 is +1+j and bit 1 is -1-j."""
    return (1 - 2 * header_bits(mode)) * (1 + 1j)


def table_words(mode):
    """TBL_HDR words: word mode*64 + w holds symbols 32 w .. 32 w + 31."""
    bits = header_bits(mode)
    words = []
    for w in range((len(bits) + 31) // 32):
        value = 0
        for b in range(32):
            n = 32 * w + b
            if n < len(bits):
                value |= int(bits[n]) << b
        words.append((mode * 64 + w, value))
    return words


def qpsk(rng, count):
    return (rng.choice([-1, 1], count) + 1j * rng.choice([-1, 1], count)).astype(complex)


class Frame:
    """Three headers and two bodies written into the ring around hdr_base.

    Layout in transmit order: body k-1, header k, body k, header k+1, body k+1.
    """

    def __init__(self, mode, paths, noise_std, seed, hdr_base=5000):
        rng = np.random.default_rng(seed)
        self.mode = mode
        self.length = HDR_LEN[mode]
        self.paths = paths
        self.noise_std = noise_std
        self.hdr_base = hdr_base
        header = header_symbols(mode)
        self.body_prev = qpsk(rng, BODY_LEN)
        self.body = qpsk(rng, BODY_LEN)
        self.body_next = qpsk(rng, BODY_LEN)
        tx = np.concatenate([self.body_prev, header, self.body, header, self.body_next])
        channel = np.zeros(max(d for d, _ in paths) + 1, dtype=complex)
        for delay, gain in paths:
            channel[delay] += gain
        self.channel = channel
        rx = np.convolve(tx, channel)[: len(tx)] * AMPLITUDE
        rx += noise_std * (rng.standard_normal(len(tx)) + 1j * rng.standard_normal(len(tx)))
        re = np.clip(np.round(rx.real), -2048, 2047).astype(np.int64)
        im = np.clip(np.round(rx.imag), -2048, 2047).astype(np.int64)
        self.rx = re + 1j * im
        self.ring_re = np.zeros(RING_SIZE, dtype=np.int64)
        self.ring_im = np.zeros(RING_SIZE, dtype=np.int64)
        start = hdr_base - BODY_LEN
        for n in range(len(tx)):
            addr = (start + n) % RING_SIZE
            self.ring_re[addr] = re[n]
            self.ring_im[addr] = im[n]
        self.next_base = (hdr_base + self.length + BODY_LEN) % RING_SIZE

    def tap_words(self):
        """Expected tap values in tap units (1/8 of a sample LSB per unit symbol)."""
        return {d: g * AMPLITUDE * 8 for d, g in self.paths}

    def ideal_body(self):
        """Body k cyclically convolved with the channel, in sample units."""
        spectrum = np.fft.fft(self.body) * np.fft.fft(self.channel, BODY_LEN)
        return np.fft.ifft(spectrum) * AMPLITUDE


# ============================================================================
# Port packing
# ============================================================================
def s(value, width):
    return int(value) & ((1 << width) - 1)


def signed(value, width):
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


CFG_TWO_ITER_BIT = 16
FRAME_TWO_ITER_BIT = 63


def cfg_rx(enable):
    return int(enable) << 21


def ring_frame(hdr_base, next_base, mode, frame_num):
    return (s(hdr_base, 14) << 33) | (s(next_base, 14) << 19) | (mode << 17) | (s(frame_num, 16) << 1)


def tbl_write(addr, data, sel=1):
    return (1 << 47) | (1 << 46) | (sel << 42) | (s(addr, 10) << 32) | s(data, 32)


def cplx12(re, im):
    return (s(re, 12) << 12) | s(im, 12)


def tap_fields(value):
    return {
        "pos": (value >> 33) & 0x3FF,
        "re": signed(value >> 17, 16),
        "im": signed(value >> 1, 16),
        "last": value & 1,
    }


def tap_pack(pos, re, im, last):
    return (s(pos, 10) << 33) | (s(re, 16) << 17) | (s(im, 16) << 1) | int(last)


def load_fields(value):
    return signed(value >> 17, 16), signed(value >> 1, 16), value & 1

# ============================================================================
# dtmb_stim.py : frame headers and symbol streams made by the team
# ============================================================================

import math
import random

SYMBOL_RATE = 7.56e6
FRAME_LEN = {0: 4200, 1: 4375, 2: 4725}
HDR_LEN = {0: 420, 1: 595, 2: 945}


def m_sequence(taps, degree, seed=1):
    """Fibonacci LFSR over the given tap positions, one period."""
    state = seed
    out = []
    for _ in range((1 << degree) - 1):
        out.append(state & 1)
        fb = 0
        for t in taps:
            fb ^= (state >> (t - 1)) & 1
        state = (state >> 1) | (fb << (degree - 1))
    return out


def header_bits(mode):
    """Cores with cyclic extensions: PN420 82 + 255 + 83, PN595 42 + 511 + 42
    and PN945 217 + 511 + 217."""
    if mode == 0:
        core = m_sequence((1, 2, 3, 8), 8)
        return core[-82:] + core + core[:83]
    core = m_sequence((1, 5), 9)
    if mode == 2:
        return core[-217:] + core + core[:217]
    return core[-42:] + core + core[:42]


def table_words(mode):
    bits = header_bits(mode)
    words = []
    for w in range((len(bits) + 31) // 32):
        value = 0
        for b in range(32):
            if 32 * w + b < len(bits) and bits[32 * w + b]:
                value |= 1 << b
        words.append(value)
    return words


class FrameSource:
    """Symbols of consecutive frames: header (+1+j or -1-j) and a random
    4QAM body, with AWGN and a carrier offset."""

    def __init__(self, mode, amplitude, snr_db, offset_hz, seed, start=0, echo=None):
        self.mode = mode
        self.echo = echo             # (delay in symbols, complex gain) or None
        self.history = []
        self.rng = random.Random(seed)
        self.amplitude = amplitude
        self.noise = amplitude * math.sqrt(2) * 10 ** (-snr_db / 20) / math.sqrt(2)
        self.step = 2 * math.pi * offset_hz / SYMBOL_RATE
        self.hdr = header_bits(mode)
        self.frame_len = FRAME_LEN[mode]
        self.index = start
        self.phase = 0.0
        self.headers_on = True

    def next(self):
        pos = self.index % self.frame_len
        if pos < len(self.hdr) and self.headers_on:
            v = -1.0 if self.hdr[pos] else 1.0
            sym = complex(v, v)
        else:
            sym = complex(self.rng.choice((-1, 1)), self.rng.choice((-1, 1)))
        x = self.amplitude * sym * complex(math.cos(self.phase), math.sin(self.phase))
        if self.echo:
            delay, gain = self.echo
            self.history.append(x)
            x += gain * self.history[-1 - delay] if len(self.history) > delay else 0
            self.history = self.history[-delay - 1:]
        x += complex(self.rng.gauss(0, self.noise), self.rng.gauss(0, self.noise))
        self.phase += self.step
        self.index += 1
        return x, pos

# ============================================================================
# frontend.py : AGC, half-band, Farrow resampler, derotator and filter
# ============================================================================
"""Bit-exact to the front end specification, section 4. The FIFO is not
modelled: its output is the input sample sequence. Loop steering from
acquisition is given per sample, or held constant."""

import math


def sat12(value):
    return max(-2048, min(2047, value))


def floor_div(value, power_of_two):
    return value >> power_of_two if power_of_two >= 0 else value << -power_of_two


# ============================================================================
# AGC
# ============================================================================
class Agc:

    def __init__(self, target, shift):
        self.accumulator = 65536
        self.target = target
        self.shift = shift

    @property
    def gain(self):
        return self.accumulator >> 8

    def step(self, i, q, freeze=False):
        g = self.gain
        y_i = sat12((i * g + 128) >> 8)
        y_q = sat12((q * g + 128) >> 8)
        big = max(abs(y_i), abs(y_q))
        small = min(abs(y_i), abs(y_q))
        magnitude = big + (small >> 1)
        error = self.target - magnitude
        step = (error * 256) >> self.shift
        if not freeze:
            self.accumulator = max(0, min((1 << 20) - 1, self.accumulator + step))
        return y_i, y_q


# ============================================================================
# Half-band prefilter
# ============================================================================
# Coefficients of taps 0 and 10, 2 and 8, 4 and 6, and the centre tap 5,
# over 128. The odd taps other than the centre are zero.
HALF_BAND = (2, -9, 39, 64)


class HalfBand:

    def __init__(self):
        self.line = [(0, 0)] * 11             # line[-1] newest

    def step(self, i, q):
        self.line = self.line[1:] + [(i, q)]
        out = []
        for rail in (0, 1):
            x = [sample[rail] for sample in self.line]
            acc = (HALF_BAND[0] * (x[0] + x[10]) + HALF_BAND[1] * (x[2] + x[8])
                   + HALF_BAND[2] * (x[4] + x[6]) + HALF_BAND[3] * x[5])
            out.append(sat12((acc + 64) >> 7))
        return tuple(out)


# ============================================================================
# Farrow resampler
# ============================================================================
class Farrow:

    def __init__(self):
        self.history = [(0, 0)] * 4          # a, b, c, d with d the newest
        self.offset = 1 << 24
        self.on_time = 1
        self.step_held = 0

    @staticmethod
    def _rail(a, b, c, d, mu):
        t1 = -2 * a - 3 * b + 6 * c - d
        t2 = 3 * a - 6 * b + 3 * c
        t3 = -a + 3 * b - 3 * c + d
        p3 = (t3 * mu) >> 12
        p2 = ((t2 + p3) * mu) >> 12
        p1 = ((t1 + p2) * mu) >> 12
        return sat12(b + ((p1 * 2731) >> 14))

    def step(self, sample, timing_step=0):
        """Zero or one output (I, Q, on_time) for one input sample."""
        self.history = self.history[1:] + [sample]
        self.offset -= 1 << 24
        if self.offset >= 1 << 24:
            return None
        mu = self.offset >> 12
        self.offset += (1 << 25) + (timing_step if self.on_time else self.step_held)
        if self.on_time:
            self.step_held = timing_step
        a, b, c, d = self.history
        out = (self._rail(a[0], b[0], c[0], d[0], mu),
               self._rail(a[1], b[1], c[1], d[1], mu), self.on_time)
        self.on_time ^= 1
        return out


# ============================================================================
# Derotator
# ============================================================================
SINE = [round(2047 * math.sin(2 * math.pi * (i + 0.5) / 1024)) for i in range(256)]


def sin_cos(phase):
    quadrant = (phase >> 22) & 3
    index = (phase >> 14) & 0xFF
    direct, mirror = SINE[index], SINE[255 - index]
    return [(direct, mirror), (mirror, -direct), (-direct, -mirror), (-mirror, direct)][quadrant]


class Derotator:

    def __init__(self, phase=0):
        self.phase = phase

    def step(self, i, q, freq, phase_pulse=0):
        """Rotate by minus the phase held before this sample's update."""
        sin, cos = sin_cos(self.phase)
        y_i = sat12((i * cos + q * sin + 1024) >> 11)
        y_q = sat12((q * cos - i * sin + 1024) >> 11)
        self.phase = (self.phase + freq + phase_pulse) & 0xFFFFFF
        return y_i, y_q


# ============================================================================
# Matched filter
# ============================================================================
class MatchedFilter:

    def __init__(self, coefficients, taps):
        self.coefficients = [c - 65536 if c & 0x8000 else c for c in
                             (int(w) & 0xFFFF for w in coefficients)]
        self.half = min(64, taps // 2)
        self.line = [(0, 0)] * 129             # line[-1] newest

    def step(self, i, q):
        self.line = self.line[1:] + [(i, q)]
        centre = 128 - 64
        out = []
        for rail in (0, 1):
            acc = self.coefficients[0] * self.line[centre][rail]
            for n in range(1, self.half + 1):
                acc += self.coefficients[n] * (self.line[centre - n][rail]
                                               + self.line[centre + n][rail])
            out.append(sat12((acc + (1 << 14)) >> 15))
        return tuple(out)


# ============================================================================
# Chain
# ============================================================================
def run(samples, coefficients, agc_target, agc_shift, taps=129, timing_step=0,
        nco_freq=0, agc_freeze=False, agc_hold=None):
    """Output samples (I, Q, on_time) at 2 per symbol for input (I, Q) pairs.
    agc_hold, where given, is the freeze flag of every input sample."""
    agc = Agc(agc_target, agc_shift)
    half_band = HalfBand()
    farrow = Farrow()
    derotator = Derotator()
    mf = MatchedFilter(coefficients, taps)
    out = []
    for n, (i, q) in enumerate(samples):
        freeze = agc_freeze if agc_hold is None else bool(agc_hold[n])
        sample = half_band.step(*agc.step(int(i), int(q), freeze))
        resampled = farrow.step(sample, timing_step)
        if resampled is None:
            continue
        r_i, r_q, on_time = resampled
        d_i, d_q = derotator.step(r_i, r_q, nco_freq)
        f_i, f_q = mf.step(d_i, d_q)
        out.append((f_i, f_q, on_time))
    return out


# ============================================================================
# Stage by stage, on sample lists
# ============================================================================
def agc(samples, target, shift):
    """AGC outputs (I, Q) for input (I, Q) pairs."""
    stage = Agc(target, shift)
    return [stage.step(int(i), int(q)) for i, q in samples]


def half_band(samples):
    """Half-band prefilter outputs (I, Q), one per input."""
    stage = HalfBand()
    return [stage.step(i, q) for i, q in samples]


def farrow(samples, timing_step):
    """Resampler outputs ((I, Q), on_time) at a constant timing step."""
    stage = Farrow()
    out = []
    for sample in samples:
        y = stage.step(sample, timing_step)
        if y is not None:
            out.append(((y[0], y[1]), y[2]))
    return out


def nco(samples, freq, phase=0):
    """Derotator outputs ((I, Q), on_time) from a start phase."""
    stage = Derotator(phase)
    return [(stage.step(i, q, freq), on_time) for (i, q), on_time in samples]


def rrc(samples, coefficients, taps):
    """Matched filter outputs ((I, Q), on_time)."""
    stage = MatchedFilter(coefficients, taps)
    return [(stage.step(i, q), on_time) for (i, q), on_time in samples]


def chain_outputs(samples, target, shift, timing_step, freq, coefficients, taps):
    """The whole chain as ((I, Q), on_time), stage by stage."""
    return rrc(nco(farrow(half_band(agc(samples, target, shift)), timing_step), freq),
               coefficients, taps)


def rrc_coefs(taps, scale=0.45):
    """Signed root-raised-cosine coefficients at 2 samples per symbol,
    roll-off 0.05, c[0] first, padded to 65, as the unit tests load them."""
    beta = 0.05
    out = []
    for n in range(taps // 2 + 1):
        t = n / 2.0
        if n == 0:
            h = 1 - beta + 4 * beta / math.pi
        elif abs(abs(4 * beta * t) - 1) < 1e-9:
            h = beta / math.sqrt(2) * ((1 + 2 / math.pi) * math.sin(math.pi / (4 * beta))
                                       + (1 - 2 / math.pi) * math.cos(math.pi / (4 * beta)))
        else:
            h = (math.sin(math.pi * t * (1 - beta)) + 4 * beta * t * math.cos(math.pi * t * (1 + beta))) / (
                math.pi * t * (1 - (4 * beta * t) ** 2))
        out.append(round(scale * h * 32767))
    return out + [0] * (65 - len(out))

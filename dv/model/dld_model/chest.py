# ============================================================================
# chest.py : header correlation, ghost cancellation and tap tracking
# ============================================================================
"""Bit-exact to the channel estimator specification, section 3 for one
CH_STEP_CORR step, section 4 for the window step and section 5 for the CIR
load."""

import dataclasses

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

from . import tables

# Mode: (L, P, N, Post, RM, RT)
CONSTANTS = {
    0: (420, 82, 255, 83, 2497, 1248),
    1: (595, 0, 595, 0, 1762, 881),
    2: (945, 217, 511, 217, 1110, 555),
}
MAX_CANDIDATES = 128
GROUP_LAGS = 32     # lags of a local threshold group
PROJECT_TAPS = 8
SAT24 = (1 << 23) - 1
TRUSTED_RUN = 2     # window steps in the frames just before a trusted one
NOISE_START_SHIFT = 12  # noise start value, 2^-12 of the tap power


# Noise pairs: the full post-extension, else the last 128, 64 or 32 samples
# of the periodic part, with round(2^16 / (2 pairs))
NOISE_WINDOWS = {
    0: ((83, 395), (64, 512), (32, 1024)),
    2: ((217, 151), (128, 256), (64, 512), (32, 1024)),
}


# Residual samples at the end of the header, with round(2^16 / W)
RESIDUAL_WINDOWS = {
    0: ((64, 1024), (32, 2048)),
    2: ((128, 512), (64, 1024), (32, 2048)),
}


def residual_window(hdr_mode, lags):
    """First offset, sample count and scale of the header residual, or None
    when the last tap leaves fewer than 32 samples before offset L."""
    length = CONSTANTS[hdr_mode][0]
    for count, scale in RESIDUAL_WINDOWS.get(hdr_mode, ()):
        if length - count >= max(lags):
            return length - count, count, scale
    return None


def header_echo(taps, offset, bits):
    """Echo of the header at an offset past every tap lag, in 1/8 LSB."""
    e_re = e_im = 0
    for lag, re, im in taps:
        sign = -1 if bits[offset - lag] else 1
        e_re += sign * (re - im)
        e_im += sign * (re + im)
    return e_re, e_im


def noise_window(hdr_mode, lags, cleaned=False):
    """First offset, pair count and scale of the noise pairs for the tap
    lags, or None when no window is clear of them. In the ring every tap
    must lie at or before the first pair. In a cleaned window a tap past the
    periodic part spoils only the pairs whose later sample it reaches, so the
    window ends N + 1 before the first such tap."""
    length, _, core, _, _, _ = CONSTANTS[hdr_mode]
    end = length - core - 1
    if cleaned:
        early = max([lag for lag in lags if lag <= end], default=0)
        late = [lag for lag in lags if lag > end]
        if late:
            end = min(end, min(late) - core - 1)
    else:
        early = max(lags)
    for pairs, scale in NOISE_WINDOWS[hdr_mode]:
        if end - pairs + 1 >= early:
            return end - pairs + 1, pairs, scale
    return None


def _correlations(samples, b, length):
    """(re, im) of the header correlation at every lag. Integer samples go
    through NumPy's exact int64 products, anything else through Python."""
    array = np.asarray(samples)
    if array.dtype.kind in "iu" and array.shape == (2 * length - 1, 2):
        signs = np.asarray(b, dtype=np.int64)
        re = sliding_window_view(array[:, 0].astype(np.int64), length) @ signs
        im = sliding_window_view(array[:, 1].astype(np.int64), length) @ signs
        return list(zip(re.tolist(), im.tolist()))
    q = []
    for lag in range(length):
        re = sum(samples[n + lag][0] * b[n] for n in range(length))
        im = sum(samples[n + lag][1] * b[n] for n in range(length))
        q.append((re, im))
    return q


def group_of(lag, length):
    """Threshold group of a lag: 32 lags a group, the lags past the last
    whole group joined to it."""
    return min(lag // GROUP_LAGS, length // GROUP_LAGS - 1)


def group_thresholds(q, length, thresh_factor, clip):
    """Local threshold of every group: the mean magnitude over the group and
    its two neighbours, weighted 1, 2, 1 over 128 lags, times the factor,
    each magnitude counting at most `clip`. The sums are kept in units of 64
    and each is divided on its own. A group without a neighbour counts
    itself in its place."""
    count = length // GROUP_LAGS
    sums = [0] * count
    for lag in range(length):
        sums[group_of(lag, length)] += min(mag(q[lag]), clip)
    local = []
    for g in range(count):
        before = sums[g - 1] if g > 0 else sums[g]
        after = sums[g + 1] if g < count - 1 else sums[g]
        level = ((before >> 6) >> 1) + (sums[g] >> 6) + ((after >> 6) >> 1)
        local.append((level * thresh_factor) >> 4)
    return local


def mag(value):
    return abs(value[0]) + abs(value[1])


def clamp(value, limit):
    return max(-limit, min(limit, value))


def norm(value, rt):
    return tuple(clamp((x * rt + (1 << 15)) >> 16, 65535) for x in value)


# Common phase: taps taken to 12 bits, CORDIC of 12 micro-rotations on the
# sum normalized to 14 bits, phasor of 1,024 per unit
PHASE_ONE        = 1024
PHASE_TAP_SHIFT  = 4
PHASE_NORM_BITS  = 14
PHASE_ITERATIONS = 12
PHASE_GUARD      = 4
PHASE_START      = 9947      # round(2^4 x 1024 / K12), K12 the CORDIC gain
PHASE_DEAD       = 32        # below about 1.8 degrees no turn is made


def common_phase(pairs):
    """Unit phasor of sum(new x conj(old)) over (new, old) tap pairs, with
    each tap component shifted right by PHASE_TAP_SHIFT first."""
    c_re = c_im = 0
    for (n_re, n_im), (o_re, o_im) in pairs:
        n_re, n_im = n_re >> PHASE_TAP_SHIFT, n_im >> PHASE_TAP_SHIFT
        o_re, o_im = o_re >> PHASE_TAP_SHIFT, o_im >> PHASE_TAP_SHIFT
        c_re += n_re * o_re + n_im * o_im
        c_im += n_im * o_re - n_re * o_im
    return phasor(c_re, c_im)


def phasor(c_re, c_im):
    """CORDIC vectoring of (c_re, c_im), with the same micro-rotations applied
    the other way to a start vector, so the result is 1,024 exp(j arg c). A
    phase within the dead zone gives exactly (1,024, 0), so that estimation
    noise turns nothing."""
    if c_re == 0 and c_im == 0:
        return PHASE_ONE, 0
    shift = max(0, max(abs(c_re), abs(c_im)).bit_length() - PHASE_NORM_BITS)
    x, y = c_re >> shift, c_im >> shift
    if x < 0:
        x, y = -x, -y
        o_re = -PHASE_START
    else:
        o_re = PHASE_START
    o_im = 0
    for i in range(PHASE_ITERATIONS):
        if y >= 0:
            x, y = x + (y >> i), y - (x >> i)
            o_re, o_im = o_re - (o_im >> i), o_im + (o_re >> i)
        else:
            x, y = x - (y >> i), y + (x >> i)
            o_re, o_im = o_re + (o_im >> i), o_im - (o_re >> i)
    half = 1 << (PHASE_GUARD - 1)
    p_re, p_im = (o_re + half) >> PHASE_GUARD, (o_im + half) >> PHASE_GUARD
    if p_re > 0 and abs(p_im) < PHASE_DEAD:
        return PHASE_ONE, 0
    return p_re, p_im


def noise_start(taps):
    """Start value of section 3.3.3 from the taps as sent."""
    power = sum(re * re + im * im for _, re, im in taps)
    return min(65535, max(1, power >> NOISE_START_SHIFT))


def log2_q8(value):
    """log2 in 8.8 format with a linear mantissa."""
    msb = value.bit_length() - 1
    return msb * 256 + (((value << (39 - msb)) >> 31) & 0xFF)


def snr_db_q8(taps, noise_var):
    """Section 3.8 from the taps as sent and the noise variance."""
    power = sum(re * re + im * im for _, re, im in taps)
    if power == 0:
        return 0
    if noise_var == 0:
        return 0xFFFF
    product = (log2_q8(power) - 1280 - log2_q8(noise_var)) * 771
    return 0 if product < 0 else min(0xFFFF, product >> 8)


@dataclasses.dataclass
class Step:
    taps: list            # (lag, re, im) in lag order
    noise_var: int
    overflows: int
    threshold: int


class ChannelEstimator:

    def __init__(self):
        self.tracked = {}          # lag: (re, im, frame_num)
        self.noise_var = 0
        self.noise_estimated = False
        self.snr = 0
        self.last_taps = [(0, 0, 0)]
        self.phase = (PHASE_ONE, 0)
        self.windows = None        # (frame_num, hdr_mode, run) of the last window step

    def stop(self):
        self.tracked = {}
        self.windows = None
        self.noise_estimated = False

    def window_run(self, hdr_mode, frame_num):
        """Whether the cleaned pairs of this window step may be used, from the
        window steps of the frames just before it, which is then updated."""
        run = 0
        if self.windows is not None:
            number, mode, count = self.windows
            if number == (frame_num - 1) & 0xFFFF and mode == hdr_mode:
                run = count
        self.windows = (frame_num & 0xFFFF, hdr_mode, min(run + 1, TRUSTED_RUN))
        return run >= TRUSTED_RUN

    def correlate(self, ring, hdr_mode, frame_num, thresh_factor, iir_shift,
                  track_enable, header_bits=None, provisional=False, cleaned=False):
        """ring(m) gives the complex sample (re, im) at offset m of the frame.
        A provisional step (the first of two iterations) sends its taps but
        leaves the tracked CIR unchanged."""
        length, _, core, post, rm, rt = CONSTANTS[hdr_mode]
        bits = header_bits if header_bits is not None else tables.header_bits(hdr_mode)
        b = [1 - 2 * int(bit) for bit in bits[:length]]
        auto = [sum(b[n] * b[n + d] for n in range(length - d)) for d in range(length)]

        samples = [ring(m) for m in range(2 * length - 1)]
        q = _correlations(samples, b, length)
        total = sum(mag(v) for v in q)

        # Threshold and candidate scan
        level = (total * rm) >> 20
        threshold = max(1, (level * thresh_factor) >> 4)
        local = group_thresholds(q, length, thresh_factor, threshold)
        overflows = 0
        while True:
            candidates = [lag for lag in range(length)
                          if mag(q[lag]) >= threshold and mag(q[lag]) >= local[group_of(lag, length)]]
            if len(candidates) <= MAX_CANDIDATES:
                break
            overflows += 1
            if not threshold >> 27 & 1:
                threshold *= 2
            else:
                candidates = candidates[:MAX_CANDIDATES]
                break

        # Successive cancellation
        residual = [list(q[lag]) for lag in candidates]
        picked = [False] * len(candidates)
        coefficient = [None] * len(candidates)
        previous = None
        while True:
            best = None
            best_mag = -1
            for i, lag in enumerate(candidates):
                if previous is not None and i != previous:
                    a = auto[abs(lag - candidates[previous])]
                    for c in (0, 1):
                        residual[i][c] = clamp(
                            residual[i][c] - ((coefficient[previous][c] * a + 4) >> 3), SAT24)
                value = mag(residual[i])
                if not picked[i] and value >= threshold and value > best_mag:
                    best, best_mag = i, value
            if best is None:
                break
            picked[best] = True
            coefficient[best] = norm(residual[best], rt)
            previous = best

        # Tap values and tracking
        taps = []
        pairs = []
        for i, lag in enumerate(candidates):
            if not picked[i]:
                continue
            a_re, a_im = norm(residual[i], rt)
            new = (clamp((a_re + a_im) >> 1, 32767), clamp((a_im - a_re) >> 1, 32767))
            old = self.tracked.get(lag)
            continued = old is not None and old[2] == (frame_num - 1) & 0xFFFF
            if continued:
                pairs.append((new, old[:2]))
            if track_enable and continued:
                out = tuple(old[c] + ((new[c] - old[c]) >> iir_shift) for c in (0, 1))
            else:
                out = new
            if not provisional:
                self.tracked[lag] = (out[0], out[1], frame_num)
            taps.append((lag, out[0], out[1]))
        sent = len(taps)
        if not taps:
            taps = [(0, 0, 0)]
        if provisional:
            self.phase = common_phase(pairs)

        # Noise from the periodic part clear of every data echo, else from
        # the header residual past the last tap, else from the cleaned pairs
        # once the decisions that cleaned them can be trusted
        trusted = self.window_run(hdr_mode, frame_num) if cleaned else False
        lags = [lag for lag, _, _ in taps]
        window = noise_window(hdr_mode, lags) if post else None
        residual = residual_window(hdr_mode, lags) if window is None else None
        if window is None and residual is None and trusted and post:
            window = noise_window(hdr_mode, lags, cleaned=True)
        if residual is not None:
            first, count, scale = residual
            energy = 0
            project = 0 < sent <= PROJECT_TAPS
            along = [[0, 0] for _ in taps]
            for m in range(first, first + count):
                sample = ring(m)
                echo = header_echo(taps, m, bits)
                for c in (0, 1):
                    diff = clamp((8 * sample[c] - echo[c] + 4) >> 3, 2047)
                    energy += diff * diff
                    for t, (lag, _, _) in enumerate(taps):
                        along[t][c] += -diff if bits[m - lag] else diff
            # The error of each tap lies along its own header sequence, so
            # that part of the residual is removed
            if project:
                power = sum(a * a + b * b for a, b in along)
                energy = max(0, energy - (power >> (count.bit_length() - 1)))
            self.noise_var = min(65535, (energy * scale) >> 16)
            self.noise_estimated = True
        elif window is not None:
            first, pairs, scale = window
            energy = 0
            for i in range(pairs):
                early = ring(first + i)
                late = ring(first + core + i)
                for c in (0, 1):
                    diff = clamp(late[c] - early[c], 2047)
                    energy += diff * diff
            self.noise_var = min(65535, (energy * scale) >> 16)
            self.noise_estimated = True
        elif not self.noise_estimated:
            self.noise_var = noise_start(taps)

        self.last_taps = taps
        self.snr = snr_db_q8(taps, self.noise_var)
        return Step(taps, self.noise_var, overflows, threshold)

    def correlate_window(self, window, hdr_mode, frame_num, thresh_factor, iir_shift,
                         track_enable, header_bits=None):
        """CH_STEP_WIN_CORR on the 2L-1 cleaned window words from hdrrm."""
        stored = [tuple(max(-2048, min(2047, v)) for v in word)
                  for word in window]

        def ring(m):
            return stored[m] if m < len(stored) else (0, 0)

        return self.correlate(ring, hdr_mode, frame_num, thresh_factor, iir_shift,
                              track_enable, header_bits, cleaned=True)

    def cir_words(self):
        """3,780 load words of the CIR step, exponent -3."""
        words = [(0, 0)] * 3780
        for lag, re, im in self.last_taps:
            words[lag] = (re, im)
        return words

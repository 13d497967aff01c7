# ============================================================================
# rx_float.py : floating-point receiver chain for the accuracy bounds
# ============================================================================
"""The design's frame processing in floating point, with ideal frame timing
and carrier and the true noise variance. Each frame is estimated from its
own header window with the same threshold rule, cancellation and tap limit,
made cyclic, equalized with MMSE weights and, with two iterations, estimated
again from the header window cleaned of the data echo. It sets the bounds
against which the fixed-point model and the RTL are compared."""

import numpy as np

from . import constellation, tables, tx
from .chain import ChainConfig

BODY = tables.BODY_LEN
MAX_TAPS = 128


def matched_filter(samples, delay=0):
    """RRC matched filter at 4 samples per symbol, then one sample per symbol."""
    taps = tx.rrc_taps(tx.SPS, tx.RRC_SPAN)
    filtered = np.convolve(samples, taps[::-1].conj(), mode="same")
    return filtered[delay::tx.SPS]


class FloatReceiver:

    def __init__(self, mode, thresh_factor=None, max_taps=MAX_TAPS):
        self.mode = mode
        self.header = tx.header_symbols(mode.hdr_mode)
        self.bits = self.header.real
        self.hdr_len = self.header.size
        self.frame_len = self.hdr_len + BODY
        self.cir_len = self.hdr_len
        self.thresh_factor = ChainConfig.thresh_factor if thresh_factor is None else thresh_factor
        self.max_taps = max_taps
        padded = np.concatenate([self.bits, np.zeros(self.hdr_len)])
        self.auto = np.correlate(padded, self.bits, mode="valid")[:self.hdr_len]
        self.perm = tables.permutation()
        self.points = constellation.unit_points(mode.qam)

    # ------------------------------------------------------------------------
    # Channel estimation
    # ------------------------------------------------------------------------
    def window(self, received, frame):
        """Header `frame` and the L-1 samples after it."""
        start = frame * self.frame_len
        size = 2 * self.hdr_len - 1
        window = received[start:start + size]
        return np.concatenate([window, np.zeros(size - window.size, dtype=complex)])

    def group_thresholds(self, magnitude, clip):
        """Local threshold at every lag: the mean magnitude of its group of 32
        lags and the two neighbouring groups, weighted 1, 2, 1, times the
        factor, each magnitude counting at most `clip`. The lags past the
        last whole group join it, and a group without a neighbour counts
        itself in its place."""
        count = magnitude.size // 32
        group = np.minimum(np.arange(magnitude.size) // 32, count - 1)
        sums = np.bincount(group, weights=np.minimum(magnitude, clip), minlength=count)
        before = np.concatenate([sums[:1], sums[:-1]])
        after = np.concatenate([sums[1:], sums[-1:]])
        return ((before + 2 * sums + after) / 128 * self.thresh_factor / 16)[group]

    def estimate(self, window):
        """CIR of one header window: correlation with the header bits, a
        threshold on the mean correlation magnitude and on the local one
        of each lag's group, and successive
        cancellation of the header's aperiodic autocorrelation among the
        candidates, strongest first."""
        length = self.hdr_len
        corr = np.correlate(window, self.bits, mode="valid")[:length]
        magnitude = np.abs(corr.real) + np.abs(corr.imag)
        threshold = np.mean(magnitude) * self.thresh_factor / 16
        local = self.group_thresholds(magnitude, threshold)
        lags = np.flatnonzero((magnitude >= threshold) & (magnitude >= local))
        while lags.size > self.max_taps:
            threshold *= 2
            lags = np.flatnonzero((magnitude >= threshold) & (magnitude >= local))

        residual = corr[lags].astype(complex)
        picked = np.zeros(lags.size, dtype=bool)
        last = None
        while True:
            if last is not None:
                cancel = residual[last] / length * self.auto[np.abs(lags - lags[last])]
                cancel[last] = 0
                residual = residual - cancel
            score = np.abs(residual.real) + np.abs(residual.imag)
            score[picked | (score < threshold)] = -1
            if score.size == 0 or score.max() < 0:
                break
            last = int(np.argmax(score))
            picked[last] = True

        cir = np.zeros(length, dtype=complex)
        cir[lags[picked]] = residual[picked] / (length * (1 + 1j))
        return cir

    def cleaned_window(self, received, frame, cir, previous, current):
        """Header window less the echo of the decided data around it: the
        tail of the previous body and the head of the current one."""
        length = self.hdr_len
        data = np.zeros(3 * length - 2, dtype=complex)
        if previous is not None:
            data[:length - 1] = previous[BODY - length + 1:]
        data[2 * length - 1:] = current[:length - 1]
        echo = np.convolve(data, cir)[length - 1:3 * length - 2]
        return self.window(received, frame) - echo

    # ------------------------------------------------------------------------
    # Cyclic reconstruction and equalization
    # ------------------------------------------------------------------------
    def cyclic_body(self, received, frame, cir):
        length = cir.size
        start = frame * self.frame_len + self.hdr_len
        body = received[start:start + BODY].copy()
        tail = np.convolve(self.header, cir)

        # Header k's echo into the body head
        body[:length - 1] -= tail[self.hdr_len:self.hdr_len + length - 1]

        # Body tail seen in header k+1's region, less that header's own echo
        following = received[start + BODY:start + BODY + length - 1]
        body[:length - 1] += following - tail[:length - 1]
        return body

    @staticmethod
    def equalize(body, response, noise_var):
        spectrum = np.fft.fft(body) / np.sqrt(BODY)
        return spectrum * np.conj(response) / (np.abs(response) ** 2 + noise_var)

    def deinterleave(self, carriers):
        """SI and data symbols of a frame. A single-carrier body is brought
        back to the time domain and has no frequency interleaver."""
        if self.mode.carrier:
            symbols = np.fft.ifft(carriers) * np.sqrt(BODY)
        else:
            symbols = carriers[self.perm]
        return symbols[:tables.SI_LEN], symbols[tables.SI_LEN:]

    def decide(self, carriers):
        """Time-domain body of the decided SI and data symbols."""
        si, data = self.deinterleave(carriers)
        decided = np.concatenate([(np.sign(si.real) + 1j * np.sign(si.imag)) / np.sqrt(2),
                                  self.slice(data)])
        if self.mode.carrier:
            return decided
        spectrum = np.zeros(BODY, dtype=complex)
        spectrum[self.perm] = decided
        return np.fft.ifft(spectrum) * np.sqrt(BODY)

    def soft(self, body, response, noise_var):
        """Unbiased data symbols of a frame and the noise variance of each,
        for LLRs. Multi-carrier divides each carrier by H. A single-carrier
        body keeps the MMSE weights and is scaled by their mean gain, which
        leaves a noise and residual interference of (1 - gain) / gain."""
        spectrum = np.fft.fft(body) / np.sqrt(BODY)
        power = np.abs(response) ** 2
        if self.mode.carrier:
            gain = float(np.mean(power / (power + noise_var)))
            _, data = self.deinterleave(spectrum * np.conj(response) / (power + noise_var))
            return data / gain, np.full(data.size, (1 - gain) / gain)
        power = np.maximum(power, 1e-12)
        carriers = spectrum / np.where(np.abs(response) > 0, response, 1e-6)
        _, data = self.deinterleave(carriers)
        _, variance = self.deinterleave(noise_var / power)
        return data, variance.real

    def slice(self, symbols):
        index = np.argmin(np.abs(symbols[:, None] - self.points[None, :]), axis=1)
        return self.points[index]

    # ------------------------------------------------------------------------
    def run(self, received, frames, noise_var, iterations=2, sent=None):
        """Equalized data symbols per frame and their MER in dB. With two
        iterations, iteration 1 removes the header echo with the taps of its
        own header and equalizes with the previous frame's final CIR, and
        iteration 2 takes its taps from the header window cleaned of the data
        echo of the iteration-1 decisions of this frame and the previous one.
        The first frame has no previous CIR, so, as in the design, its window
        is not cleaned. soft_frames keeps each frame's unbiased data symbols
        and their noise variances for LLRs."""
        data = []
        self.soft_frames = []
        stored = None
        previous = None
        for frame in range(frames):
            ring = self.estimate(self.window(received, frame))
            cir = ring
            if iterations > 1:
                first = np.zeros(self.hdr_len, dtype=complex) if stored is None else stored
                body = self.cyclic_body(received, frame, ring)
                carriers = self.equalize(body, np.fft.fft(first, BODY), noise_var)
                current = self.decide(carriers)
                cleaned = self.cleaned_window(received, frame, first, previous, current)
                cir = self.estimate(cleaned)
                stored = cir
                previous = current

            body = self.cyclic_body(received, frame, cir)
            response = np.fft.fft(cir, BODY)
            carriers = self.equalize(body, response, noise_var)
            data.append(self.deinterleave(carriers)[1])
            self.soft_frames.append(self.soft(body, response, noise_var))
        return data, [mer_db(d, self.points, s) for d, s in
                      zip(data, sent if sent is not None else [None] * frames)]


def mer_db(symbols, points, sent=None):
    """MER against the sent symbols, or against decisions when none given."""
    if sent is None:
        index = np.argmin(np.abs(symbols[:, None] - points[None, :]), axis=1)
        sent = points[index]
    error = np.mean(np.abs(symbols - sent) ** 2)
    return 10 * np.log10(np.mean(np.abs(sent) ** 2) / error)

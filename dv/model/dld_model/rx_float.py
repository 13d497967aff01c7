# ============================================================================
# rx_float.py : floating-point receiver chain for the accuracy bounds
# ============================================================================
"""Synchronization is ideal: frame timing and carrier are known. The chain
estimates the channel from the headers, makes each body cyclic, equalizes it
with MMSE weights and measures MER. It sets the bounds against which the
fixed-point model and the RTL are compared."""

import numpy as np

from . import constellation, tables, tx

BODY = tables.BODY_LEN


def matched_filter(samples, delay=0):
    """RRC matched filter at 4 samples per symbol, then one sample per symbol."""
    taps = tx.rrc_taps(tx.SPS, tx.RRC_SPAN)
    filtered = np.convolve(samples, taps[::-1].conj(), mode="same")
    return filtered[delay::tx.SPS]


class FloatReceiver:

    def __init__(self, mode, cir_len=None):
        self.mode = mode
        self.header = tx.header_symbols(mode.hdr_mode)
        self.hdr_len = self.header.size
        self.frame_len = self.hdr_len + BODY
        self.cir_len = cir_len or self.hdr_len
        self.perm = tables.permutation()
        self.points = constellation.unit_points(mode.qam)

    # ------------------------------------------------------------------------
    # Channel estimation
    # ------------------------------------------------------------------------
    def pn_estimate(self, received, frame):
        """Cyclic correlation over the PN core of header `frame`."""
        pre, degree, _ = tables.HEADERS[self.mode.hdr_mode]
        period = (1 << degree) - 1
        start = frame * self.frame_len + pre
        core = self.header[pre:pre + period]
        window = received[start:start + period]
        cir = np.fft.ifft(np.fft.fft(window) / np.fft.fft(core))
        out = np.zeros(self.cir_len, dtype=complex)
        count = min(period, self.cir_len)
        out[:count] = cir[:count]
        return out

    def header_estimate(self, received, frames):
        """Linear correlation with the whole header, averaged over the headers
        seen, with the header's own aperiodic autocorrelation removed."""
        length = self.cir_len
        energy = np.sum(np.abs(self.header) ** 2)
        corr = np.zeros(length, dtype=complex)
        for frame in range(frames + 1):
            start = frame * self.frame_len
            window = received[start:start + self.hdr_len + length - 1]
            if window.size < self.hdr_len + length - 1:
                window = np.concatenate([window, np.zeros(self.hdr_len + length - 1 - window.size)])
            corr += np.correlate(window, self.header, mode="valid")[:length] / energy
        corr /= frames + 1
        auto = np.correlate(np.concatenate([self.header, np.zeros(length)]),
                            self.header, mode="valid")[:length] / energy
        lags = np.arange(length)[:, None] - np.arange(length)[None, :]
        matrix = np.where(lags >= 0, auto[np.abs(lags)], np.conj(auto[np.abs(lags)]))
        return np.linalg.solve(matrix, corr)

    def decision_estimate(self, received, reference):
        """Least-squares CIR over a whole stream of known or decided symbols."""
        length = self.cir_len
        size = received.size
        spec_ref = np.fft.fft(reference, 2 * size)
        cross = np.fft.ifft(np.fft.fft(received, 2 * size) * np.conj(spec_ref))[:length]
        auto = np.fft.ifft(np.abs(spec_ref) ** 2)[:length]
        lags = np.arange(length)[:, None] - np.arange(length)[None, :]
        matrix = np.where(lags >= 0, auto[np.abs(lags)], np.conj(auto[np.abs(lags)]))
        return np.linalg.solve(matrix, cross)

    @staticmethod
    def threshold(cir, noise_var, factor=4.0):
        """Keep taps above factor times the per-tap noise floor."""
        keep = np.abs(cir) ** 2 > factor * noise_var
        keep[0] = keep[0] or not keep.any()
        return np.where(keep, cir, 0)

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
        own = np.convolve(self.header, cir)[:length - 1]
        body[:length - 1] += following - own
        return body

    def equalize(self, body, cir, noise_var):
        spectrum = np.fft.fft(body) / np.sqrt(BODY)
        response = np.fft.fft(cir, BODY)
        weight = np.conj(response) / (np.abs(response) ** 2 + noise_var)
        return spectrum * weight, response

    def deinterleave(self, carriers):
        """SI and data symbols of a frame. A single-carrier body is brought
        back to the time domain and has no frequency interleaver."""
        if self.mode.carrier:
            symbols = np.fft.ifft(carriers) * np.sqrt(BODY)
        else:
            symbols = carriers[self.perm]
        return symbols[:tables.SI_LEN], symbols[tables.SI_LEN:]

    def body_of(self, decided):
        """Time-domain body of decided SI and data symbols."""
        if self.mode.carrier:
            return decided
        carriers = np.zeros(BODY, dtype=complex)
        carriers[self.perm] = decided
        return np.fft.ifft(carriers) * np.sqrt(BODY)

    def slice(self, symbols):
        index = np.argmin(np.abs(symbols[:, None] - self.points[None, :]), axis=1)
        return self.points[index]

    # ------------------------------------------------------------------------
    def run(self, received, frames, noise_var, iterations=2, sent=None):
        """Equalized data symbols per frame and their MER in dB."""
        first = self.threshold(self.header_estimate(received, frames), noise_var)
        cirs = [first] * frames
        results = []
        for frame in range(frames):
            body = self.cyclic_body(received, frame, cirs[frame])
            carriers, _ = self.equalize(body, cirs[frame], noise_var)
            results.append(carriers)

        if iterations > 1:
            # Rebuild the transmitted stream from headers and decided bodies
            reference = np.zeros(received.size, dtype=complex)
            for frame in range(frames + 1):
                base = frame * self.frame_len
                reference[base:base + self.hdr_len] = self.header
                if frame < frames:
                    si, data = self.deinterleave(results[frame])
                    decided = np.concatenate([np.sign(si.real) + 1j * np.sign(si.imag),
                                              self.slice(data)])
                    decided[:tables.SI_LEN] /= np.sqrt(2)
                    reference[base + self.hdr_len:base + self.frame_len] = self.body_of(decided)
            cir = self.threshold(self.decision_estimate(received, reference), noise_var)
            results = []
            for frame in range(frames):
                body = self.cyclic_body(received, frame, cir)
                carriers, _ = self.equalize(body, cir, noise_var)
                results.append(carriers)

        data = [self.deinterleave(c)[1] for c in results]
        return data, [mer_db(d, self.points, s) for d, s in
                      zip(data, sent if sent is not None else [None] * frames)]


def mer_db(symbols, points, sent=None):
    """MER against the sent symbols, or against decisions when none given."""
    if sent is None:
        index = np.argmin(np.abs(symbols[:, None] - points[None, :]), axis=1)
        sent = points[index]
    error = np.mean(np.abs(symbols - sent) ** 2)
    return 10 * np.log10(np.mean(np.abs(sent) ** 2) / error)

# ============================================================================
# rx_stim.py : tuner samples of PN420 frames at 4 samples per symbol
# ============================================================================

import numpy as np

from dtmb_stim import FRAME_LEN, SYMBOL_RATE, header_bits

ROLL_OFF = 0.05
SPAN = 16


def rrc_pulse(t):
    """Unit-energy-per-symbol root-raised-cosine at time t in symbols."""
    b = ROLL_OFF
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    zero = np.abs(t) < 1e-9
    edge = np.abs(np.abs(4 * b * t) - 1) < 1e-9
    other = ~(zero | edge)
    out[zero] = 1 - b + 4 * b / np.pi
    out[edge] = b / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * b))
                                  + (1 - 2 / np.pi) * np.cos(np.pi / (4 * b)))
    tt = t[other]
    out[other] = (np.sin(np.pi * tt * (1 - b)) + 4 * b * tt * np.cos(np.pi * tt * (1 + b))) / (
        np.pi * tt * (1 - (4 * b * tt) ** 2))
    return out


def symbols(mode, frames, start, rng, gaussian_body=False):
    """Frames of 4QAM symbols with headers of the same power, or with
    gaussian_body a complex Gaussian body 3 dB below the headers, as the
    multi-carrier body is received."""
    hdr = np.array(header_bits(mode))
    flen = FRAME_LEN[mode]
    count = frames * flen
    pos = (np.arange(count) + start) % flen
    if gaussian_body:
        body = np.sqrt(0.5) * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    else:
        body = (rng.choice([-1, 1], count) + 1j * rng.choice([-1, 1], count))
    head = pos < len(hdr)
    sym = body.copy()
    sign = 1 - 2 * hdr[pos[head]]
    sym[head] = sign * (1 + 1j)
    return sym


def tuner_samples(sym, ppm, offset_hz, snr_db, amplitude, rng, burst=None):
    """Samples at 4 per symbol of the tuner's clock, ppm fast (positive) or
    slow, with symbol m at sample 4m + 2 at the start. burst = (first sample,
    count, noise power relative to the signal) adds a noise burst."""
    count = 4 * len(sym)
    t = (np.arange(count) - 2) / 4.0 * (1 - ppm * 1e-6)
    out = np.zeros(count, dtype=complex)
    base = np.floor(t).astype(int)
    for k in range(-SPAN, SPAN + 1):
        m = base + k
        ok = (m >= 0) & (m < len(sym))
        out[ok] += sym[m[ok]] * rrc_pulse(t[ok] - m[ok])
    out *= np.exp(2j * np.pi * offset_hz * t / SYMBOL_RATE)
    power = np.mean(np.abs(out) ** 2)
    noise = np.sqrt(power / 10 ** (snr_db / 10) / 2)
    out += noise * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    if burst is not None:
        first, length, level = burst
        scale = np.sqrt(level * power / 2)
        out[first:first + length] += scale * (rng.standard_normal(length)
                                              + 1j * rng.standard_normal(length))
    out *= amplitude / np.sqrt(power / 2)
    i = np.clip(np.round(out.real), -2048, 2047).astype(int)
    q = np.clip(np.round(out.imag), -2048, 2047).astype(int)
    return i, q


def write_hex(path, i, q):
    with open(path, "w") as f:
        for a, b in zip(i, q):
            f.write(f"{((a & 0xFFF) << 12) | (b & 0xFFF):06x}\n")


def multicarrier_symbols(frames, start, rng):
    """PN420 frames whose body is the inverse DFT of 3,780 random 16QAM
    carriers at unit power, beside headers of +-1+-j 3 dB above it."""
    hdr = np.array(header_bits(0))
    flen = FRAME_LEN[0]
    body_len = flen - len(hdr)
    levels = np.array([-3.0, -1.0, 1.0, 3.0]) / np.sqrt(10)
    position = np.arange(frames * flen) + start
    frame = position // flen
    pos = position % flen
    bodies = np.empty((frame[-1] + 1, body_len), dtype=complex)
    for n in range(len(bodies)):
        carriers = rng.choice(levels, body_len) + 1j * rng.choice(levels, body_len)
        bodies[n] = np.fft.ifft(carriers) * np.sqrt(body_len)
    head = pos < len(hdr)
    sym = np.empty(frames * flen, dtype=complex)
    sym[head] = (1 - 2 * hdr[pos[head]]) * (1 + 1j)
    sym[~head] = bodies[frame[~head], pos[~head] - len(hdr)]
    return sym

# ============================================================================
# channel.py : AWGN, multipath, carrier and clock offset, Doppler
# ============================================================================

import numpy as np

SYMBOL_RATE = 7.56e6
SPS         = 4
SAMPLE_RATE = SYMBOL_RATE * SPS

# Profiles: (delay in symbols, power in dB, phase in turns)
PROFILES = {
    "awgn":      [(0, 0.0, 0.0)],
    "two_path":  [(0, 0.0, 0.0), (23, -6.0, 0.31)],
    "dense":     [(0, 0.0, 0.0), (3, -3.0, 0.55), (9, -6.0, 0.12),
                  (17, -9.0, 0.83), (40, -12.0, 0.44), (71, -15.0, 0.67)],
    "long":      [(0, 0.0, 0.0), (150, -3.0, 0.21), (600, -10.0, 0.72)],
    "echo_40us": [(0, 0.0, 0.0), (302, 0.0, 0.5)],
}


def noise_variance(signal, snr_db, sps=SPS, symbol_power=None):
    """Per-sample complex noise power for an Es/N0 of snr_db. Es is the given
    symbol power, or the signal's own mean power when none is given. The
    shaping pulse has unit energy, so the noise per sample is N0 at any
    oversampling."""
    if symbol_power is None:
        symbol_power = sps * np.mean(np.abs(signal) ** 2)
    return symbol_power * 10 ** (-snr_db / 10)


def awgn(signal, snr_db, rng, sps=SPS, symbol_power=None):
    var = noise_variance(signal, snr_db, sps, symbol_power)
    noise = rng.standard_normal(signal.size) + 1j * rng.standard_normal(signal.size)
    return signal + noise * np.sqrt(var / 2)


def multipath(signal, profile, sps=SPS, doppler_hz=0.0, rng=None):
    """Sum of delayed, scaled copies, with the path powers normalized to a
    total of one. A path fades when doppler_hz is set."""
    paths = PROFILES[profile] if isinstance(profile, str) else profile
    total = sum(10 ** (power_db / 10) for _, power_db, _ in paths)
    paths = [(delay, power_db - 10 * np.log10(total), phase) for delay, power_db, phase in paths]
    out = np.zeros(signal.size, dtype=complex)
    time = np.arange(signal.size) / (SYMBOL_RATE * sps)
    for delay, power_db, phase in paths:
        gain = 10 ** (power_db / 20) * np.exp(2j * np.pi * phase)
        shift = int(round(delay * sps))
        delayed = np.zeros(signal.size, dtype=complex)
        delayed[shift:] = signal[:signal.size - shift]
        if doppler_hz:
            delayed *= fading(time, doppler_hz, rng)
        out += gain * delayed
    return out


def fading(time, doppler_hz, rng, sinusoids=16):
    """Unit-power Rayleigh process with a Jakes spectrum, sum of sinusoids."""
    angles = rng.uniform(0, 2 * np.pi, sinusoids)
    phases = rng.uniform(0, 2 * np.pi, sinusoids)
    freqs = doppler_hz * np.cos(angles)
    return np.exp(1j * (2 * np.pi * np.outer(time, freqs) + phases)).sum(axis=1) / np.sqrt(sinusoids)


def carrier_offset(signal, offset_hz, sample_rate=SAMPLE_RATE, phase=0.0):
    n = np.arange(signal.size)
    return signal * np.exp(1j * (2 * np.pi * offset_hz * n / sample_rate + phase))


def carrier_steps(signal, steps, sample_rate=SAMPLE_RATE):
    """Steps of carrier phase and frequency, each (first sample, phase step
    in radians, frequency step in Hz) and held from its first sample on."""
    n = np.arange(signal.size)
    phase = np.zeros(signal.size)
    for first, phase_step, freq_step in steps:
        phase[first:] += phase_step + 2 * np.pi * freq_step * (n[first:] - first) / sample_rate
    return signal * np.exp(1j * phase)


def clock_offset(signal, ppm, taps=16):
    """Resample as seen by a tuner clock ppm fast (positive) or slow.
    A fast tuner takes more samples of the same signal."""
    ratio = 1.0 / (1.0 + ppm * 1e-6)
    count = int(np.floor((signal.size - taps) / ratio))
    times = np.arange(count) * ratio + taps / 2
    base = np.floor(times).astype(np.int64)
    frac = times - base
    offsets = np.arange(-taps // 2 + 1, taps // 2 + 1)
    x = offsets[None, :] - frac[:, None]
    window = 0.5 + 0.5 * np.cos(np.pi * x / (taps / 2 + 1))
    weights = np.sinc(x) * window
    weights /= weights.sum(axis=1, keepdims=True)
    index = np.clip(base[:, None] + offsets[None, :], 0, signal.size - 1)
    return (signal[index] * weights).sum(axis=1)


def apply(signal, rng, snr_db=None, profile="awgn", offset_hz=0.0, ppm=0.0,
          doppler_hz=0.0, symbol_power=1.0, steps=()):
    """Channel of a transmitter whose body has the given symbol power, so that
    snr_db is the Es/N0 of the data symbols. steps are carrier steps on top
    of the offset, at samples of the tuner's clock."""
    out = multipath(signal, profile, doppler_hz=doppler_hz, rng=rng)
    if ppm:
        out = clock_offset(out, ppm)
    if offset_hz:
        out = carrier_offset(out, offset_hz)
    if steps:
        out = carrier_steps(out, steps)
    if snr_db is not None:
        out = awgn(out, snr_db, rng, symbol_power=symbol_power)
    return out

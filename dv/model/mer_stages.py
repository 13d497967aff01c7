#!/usr/bin/env python3
# ============================================================================
# mer_stages.py : MER of the fixed-point chain with one stage made ideal
# ============================================================================

import argparse
import dataclasses
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from dld_model import chain, channel, chest, eq, rx_float, tables, tx, xform  # noqa: E402

RING_LEVEL = 440
SNR_DB = 25.0

# Channel, header mode, iterations and frames of each case. Each also runs
# in single carrier, named with _sc.
CASES = {
    "awgn":       ("awgn", 0, 0, 3),
    "two_path":   ("two_path", 0, 0, 3),
    "dense":      ("dense", 0, 0, 3),
    "echo_pn420": ("echo_40us", 0, 1, 4),
    "echo_40us":  ("echo_40us", 2, 1, 4),
    "long":       ("long", 2, 1, 4),
}

# Carrier cases on the 0 dB echo at PN420, 16QAM with two iterations: a
# phase step in degrees at the start of header 2, or a residual offset in Hz
CARRIER = {
    "none":      (0.0, 0.0),
    "step_62":   (62.0, 0.0),
    "offset_50": (0.0, 50.0),
    "offset_100": (0.0, 100.0),
}


# ============================================================================
# Stage substitutions
# ============================================================================
def genie_taps(profile):
    """The channel's own paths as taps, 8 h in 1/8 ring LSB."""
    paths = channel.PROFILES[profile]
    total = sum(10 ** (power / 10) for _, power, _ in paths)
    taps = []
    for delay, power, phase in paths:
        gain = np.sqrt(10 ** (power / 10) / total) * np.exp(2j * np.pi * phase) * RING_LEVEL * 8
        taps.append((delay, int(round(gain.real)), int(round(gain.imag))))
    return sorted(taps)


def float_taps(receiver, received, frame):
    """The floating-point chain's estimate from the ring window of header
    `frame`, at the tap scale."""
    cir = receiver.estimate(receiver.window(received, frame))
    return [(int(d), int(round(cir[d].real * RING_LEVEL * 8)),
             int(round(cir[d].imag * RING_LEVEL * 8))) for d in np.flatnonzero(cir)]


def patch_taps(source):
    """Replace every tap list of the estimator by source(frame_num)."""
    original = chest.ChannelEstimator.correlate

    def correlate(self, ring, hdr_mode, frame_num, *args, **kwargs):
        step = original(self, ring, hdr_mode, frame_num, *args, **kwargs)
        taps = source(frame_num)
        self.last_taps = taps
        return dataclasses.replace(step, taps=taps)

    chest.ChannelEstimator.correlate = correlate
    return lambda: setattr(chest.ChannelEstimator, "correlate", original)


def patch_noise(value):
    original = chest.ChannelEstimator.correlate

    def correlate(self, *args, **kwargs):
        step = original(self, *args, **kwargs)
        self.noise_var = value
        return dataclasses.replace(step, noise_var=value)

    chest.ChannelEstimator.correlate = correlate
    return lambda: setattr(chest.ChannelEstimator, "correlate", original)


def patch_equalizer():
    """Floating-point MMSE on the fixed-point spectrum and H store."""
    original = eq.equalize

    def equalize(y, h, n_m, e_y, e_h, out_bits=14):
        fixed = original(y, h, n_m, e_y, e_h, out_bits)
        y_value = complex(*y) * 2.0 ** e_y
        h_value = complex(*h) * 2.0 ** e_h
        noise = n_m * 2.0 ** (2 * e_h)
        value = 4096 * y_value * np.conj(h_value) / (np.sqrt(tables.BODY_LEN) *
                                                      (abs(h_value) ** 2 + noise))
        return int(round(value.real)), int(round(value.imag)), fixed[2]

    eq.equalize = equalize
    return lambda: setattr(eq, "equalize", original)


def patch_engine():
    """Every engine job an exact DFT, rounded once to the words and the
    result exponent of the fixed-point job."""
    original = xform.engine_job
    locations = xform.output_location(np.arange(tables.BODY_LEN))

    def engine_job(words, exponent, inverse=False):
        fixed, result_exp = original(words, exponent, inverse)
        words = np.asarray(words, dtype=np.int64)
        values = words[:, 0] + 1j * words[:, 1]
        scale = 2.0 ** (exponent - result_exp)
        if inverse:
            spectrum = np.zeros(tables.BODY_LEN, dtype=complex)
            spectrum[:] = values[locations]
            out = np.fft.ifft(spectrum) * tables.BODY_LEN * scale
        else:
            out = np.zeros(tables.BODY_LEN, dtype=complex)
            out[locations] = np.fft.fft(values) * scale
        exact = np.stack([np.round(out.real), np.round(out.imag)], axis=1).astype(np.int64)
        return np.clip(exact, -32768, 32767), result_exp

    xform.engine_job = engine_job
    return lambda: setattr(xform, "engine_job", original)


# ============================================================================
# Runs
# ============================================================================
def run_case(name, stage, seed=7, carrier=None):
    single = name.endswith("_sc")
    profile, hdr_mode, two_iter, frames = CASES[name.removesuffix("_sc")]
    mode = tx.TxMode(tdi_m=1, hdr_mode=hdr_mode, carrier=int(single))
    sender = tx.Transmitter(mode, seed=seed)
    symbols = sender.symbols(frames)
    rng = np.random.default_rng(seed)
    received = channel.awgn(channel.multipath(symbols, profile, sps=1), SNR_DB, rng, sps=1,
                            symbol_power=1.0)
    if carrier is not None:
        degrees, offset_hz = carrier
        n = np.arange(received.size)
        length = tables.HDR_LEN[hdr_mode] + tables.BODY_LEN
        turn = 2 * np.pi * offset_hz * n / channel.SYMBOL_RATE
        turn += np.where(n >= 2 * length, np.deg2rad(degrees), 0.0)
        received = received * np.exp(1j * turn)
    samples = np.clip(np.round(np.stack([received.real, received.imag], axis=1) * RING_LEVEL),
                      -2048, 2047).astype(int)
    sent = [sender.interleaved[f * 3744:(f + 1) * 3744] for f in range(frames)]
    noise_var = 10 ** (-SNR_DB / 10)
    receiver = rx_float.FloatReceiver(mode)
    if stage == "float":
        _, mers = receiver.run(received, frames, noise_var, iterations=1 + two_iter, sent=sent)
        return list(mers)

    undo = None
    if stage == "genie_taps":
        taps = genie_taps(profile)
        undo = patch_taps(lambda frame_num: taps)
    elif stage == "float_taps":
        undo = patch_taps(lambda frame_num: float_taps(receiver, received, frame_num))
    elif stage == "true_noise":
        undo = patch_noise(int(round(noise_var * RING_LEVEL ** 2)))
    elif stage == "float_engine":
        undo = patch_engine()
    elif stage == "float_eq":
        undo = patch_equalizer()
    try:
        factor = 64 if stage == "thresh_64" else chain.ChainConfig.thresh_factor
        config = chain.ChainConfig(thresh_factor=factor, iir_shift=3, track_enable=0,
                                   two_iter=two_iter, qam=mode.qam, carrier=mode.carrier)
        fixed = chain.FrameChain(hdr_mode, config)
        mers = []
        length = tables.HDR_LEN[hdr_mode] + tables.BODY_LEN
        for f in range(frames):
            result = fixed.frame(samples, f * length, f)
            data = np.array([re + 1j * im for re, im, _ in result.symbols[tables.SI_LEN:]]) / 4096
            mers.append(10 * np.log10(np.mean(np.abs(sent[f]) ** 2) /
                                      np.mean(np.abs(data - sent[f]) ** 2)))
        return mers
    finally:
        if undo:
            undo()


def tap_counts(profile, hdr_mode, factors, seeds, frames=3):
    """Per threshold factor, taps at lags where the profile has no path and
    paths with no tap, summed over the ring windows of every frame and seed,
    from the floating-point chain's estimator."""
    paths = {delay for delay, _, _ in channel.PROFILES[profile]}
    counts = {factor: [0, 0] for factor in factors}
    for seed in seeds:
        mode = tx.TxMode(tdi_m=1, hdr_mode=hdr_mode)
        sender = tx.Transmitter(mode, seed=seed)
        rng = np.random.default_rng(seed)
        received = channel.awgn(channel.multipath(sender.symbols(frames), profile, sps=1),
                                SNR_DB, rng, sps=1, symbol_power=1.0)
        for factor in factors:
            receiver = rx_float.FloatReceiver(mode, thresh_factor=factor)
            for frame in range(frames):
                window = receiver.window(received, frame)
                lags = set(np.flatnonzero(receiver.estimate(window)).tolist())
                counts[factor][0] += len(lags - paths)
                counts[factor][1] += len(paths - lags)
    return counts


STAGES = ["fixed", "genie_taps", "float_taps", "thresh_64", "true_noise", "float_engine",
          "float_eq", "float"]


def main():
    parser = argparse.ArgumentParser()
    names = [name + suffix for name in CASES for suffix in ("", "_sc")]
    parser.add_argument("--cases", nargs="*", default=names)
    parser.add_argument("--stages", nargs="*", default=STAGES)
    parser.add_argument("--carrier", nargs="*", default=list(CARRIER))
    parser.add_argument("--factors", nargs="*", type=int, default=[48, 52, 56, 64])
    parser.add_argument("--seeds", type=int, default=24)
    args = parser.parse_args()

    if args.factors:
        print(f"{'channel':13} {'factor':>6} {'frames':>6} {'false':>6} {'missed':>6}")
    for name in ("awgn", "two_path", "dense") if args.factors else ():
        profile, hdr_mode, _, frames = CASES[name]
        counts = tap_counts(profile, hdr_mode, args.factors, range(1, args.seeds + 1), frames)
        for factor, (false, missed) in counts.items():
            print(f"{name:13} {factor:6} {frames * args.seeds:6} {false:6} {missed:6}", flush=True)

    print(f"{'channel':13} {'stage':12} {'mean':>6}  frames (MER dB; frames from 1 for two iterations)")
    for name in args.cases:
        skip = CASES[name.removesuffix("_sc")][2]
        for stage in args.stages:
            mers = run_case(name, stage)
            mean = np.mean(mers[skip:])
            print(f"{name:13} {stage:12} {mean:6.2f}  " + " ".join(f"{m:.2f}" for m in mers),
                  flush=True)
    CASES["echo_carrier"] = ("echo_40us", 0, 1, 5)
    for name in args.carrier:
        mers = run_case("echo_carrier", "fixed", carrier=CARRIER[name])
        print(f"{'carrier':13} {name:12} {np.mean(mers[1:]):6.2f}  " +
              " ".join(f"{m:.2f}" for m in mers), flush=True)


if __name__ == "__main__":
    main()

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

from dld_model import chain, channel, chest, eq, rx_float, tables, tx  # noqa: E402

RING_LEVEL = 440
SNR_DB = 25.0
MAX_TAPS = 128

# Channel, header mode, iterations and frames of each case
CASES = {
    "awgn":      ("awgn", 0, 0, 3),
    "two_path":  ("two_path", 0, 0, 3),
    "dense":     ("dense", 0, 0, 3),
    "echo_40us": ("echo_40us", 2, 1, 4),
    "long":      ("long", 2, 1, 4),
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


def float_taps(receiver, received, frame, noise_var):
    """Least-squares estimate from header `frame` alone, thresholded on the
    true noise and limited to the strongest MAX_TAPS taps."""
    length = receiver.cir_len
    start = frame * receiver.frame_len
    window = received[start:start + receiver.hdr_len + length - 1]
    energy = np.sum(np.abs(receiver.header) ** 2)
    corr = np.correlate(window, receiver.header, mode="valid")[:length] / energy
    auto = np.correlate(np.concatenate([receiver.header, np.zeros(length)]),
                        receiver.header, mode="valid")[:length] / energy
    lags = np.arange(length)[:, None] - np.arange(length)[None, :]
    matrix = np.where(lags >= 0, auto[np.abs(lags)], np.conj(auto[np.abs(lags)]))
    cir = receiver.threshold(np.linalg.solve(matrix, corr), noise_var)
    keep = np.argsort(-np.abs(cir))[:MAX_TAPS]
    return sorted((int(d), int(round(cir[d].real * RING_LEVEL * 8)),
                   int(round(cir[d].imag * RING_LEVEL * 8))) for d in keep if cir[d] != 0)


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


# ============================================================================
# Runs
# ============================================================================
def run_case(name, stage, seed=7, carrier=None):
    profile, hdr_mode, two_iter, frames = CASES[name]
    mode = tx.TxMode(tdi_m=1, hdr_mode=hdr_mode)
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
        undo = patch_taps(lambda frame_num: float_taps(receiver, received, frame_num, noise_var))
    elif stage == "true_noise":
        undo = patch_noise(int(round(noise_var * RING_LEVEL ** 2)))
    elif stage == "float_eq":
        undo = patch_equalizer()
    try:
        factor = 48 if stage == "thresh_48" else 64
        config = chain.ChainConfig(thresh_factor=factor, iir_shift=3, track_enable=0,
                                   two_iter=two_iter, qam=mode.qam)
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


STAGES = ["fixed", "genie_taps", "float_taps", "thresh_48", "true_noise", "float_eq", "float"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", nargs="*", default=list(CASES))
    parser.add_argument("--stages", nargs="*", default=STAGES)
    parser.add_argument("--carrier", nargs="*", default=list(CARRIER))
    args = parser.parse_args()
    print(f"{'channel':10} {'stage':11} {'mean':>6}  frames (MER dB; frames from 1 for two iterations)")
    for name in args.cases:
        skip = CASES[name][2]
        for stage in args.stages:
            mers = run_case(name, stage)
            mean = np.mean(mers[skip:])
            print(f"{name:10} {stage:11} {mean:6.2f}  " + " ".join(f"{m:.2f}" for m in mers),
                  flush=True)
    CASES["echo_pn420"] = ("echo_40us", 0, 1, 5)
    for name in args.carrier:
        mers = run_case("echo_pn420", "fixed", carrier=CARRIER[name])
        print(f"{'carrier':10} {name:11} {np.mean(mers[1:]):6.2f}  " +
              " ".join(f"{m:.2f}" for m in mers), flush=True)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# ============================================================================
# bounds.py : floating-point MER bounds over the channel set
# ============================================================================
"""Prints the equalized MER of the floating-point chain at 25 dB for each
channel profile in both carrier modes, as the bound that the fixed-point
chain must meet within 0.5 dB. With two iterations the first frame, whose
window is not cleaned, is left out of the mean."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from dld_model import channel, rx_float, tables, tx  # noqa: E402

# Profile, header mode and iterations, as make mer runs them
CASES = [
    ("awgn", 0, 1), ("two_path", 0, 1), ("dense", 0, 1), ("long", 2, 1), ("echo_40us", 0, 2),
    ("echo_40us", 2, 2),
]


def measure(profile, hdr_mode, iterations, carrier, snr_db, frames, seed):
    mode = tx.TxMode(hdr_mode=hdr_mode, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1,
                     carrier=carrier)
    sender = tx.Transmitter(mode, seed=seed)
    symbols = sender.symbols(frames)
    rng = np.random.default_rng(seed)
    received = channel.awgn(channel.multipath(symbols, profile, sps=1), snr_db, rng, sps=1,
                            symbol_power=1.0)
    noise_var = 10 ** (-snr_db / 10)
    sent = [sender.interleaved[f * 3744:(f + 1) * 3744] for f in range(frames)]
    _, mer = rx_float.FloatReceiver(mode).run(received, frames, noise_var, iterations=iterations,
                                               sent=sent)
    return float(np.mean(mer[iterations - 1:]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--snr", type=float, default=25.0)
    parser.add_argument("--frames", type=int, default=4)
    parser.add_argument("--seed", type=int, default=3)
    args = parser.parse_args()
    print(f"{'profile':<12} {'header':<7} {'iter':>4} {'multi':>7} {'single':>7}")
    for profile, hdr_mode, iterations in CASES:
        mers = [measure(profile, hdr_mode, iterations, carrier, args.snr, args.frames, args.seed)
                for carrier in (0, 1)]
        print(f"{profile:<12} {['PN420', 'PN595', 'PN945'][hdr_mode]:<7} {iterations:4} "
              f"{mers[0]:7.2f} {mers[1]:7.2f}")


if __name__ == "__main__":
    main()

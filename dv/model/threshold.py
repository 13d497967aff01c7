#!/usr/bin/env python3
# ============================================================================
# threshold.py : decoding threshold of the floating-point chain
# ============================================================================
"""Finds the lowest SNR at which the floating-point chain, followed by
max-log LLRs and the floating-point layered min-sum decoder, decodes every
codeword of a set run. The scan steps down from a start SNR and stops at the
first step with a failed codeword, so the threshold is the last step at
which every codeword decoded."""

import argparse
import dataclasses
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from dld_model import channel, constellation, ldpc_code, rx_float, tables, tx  # noqa: E402

LDPC_MAX_ITERS = 15
STEP_DB = 0.25
FRAMES = 10
SEED = 81


@dataclasses.dataclass
class Case:
    hdr_mode: int
    carrier: int
    qam: int
    rate: int
    start_db: float


# Start SNRs lie above the threshold, so that the scan opens with a decoding step
CASES = {
    "mc_4qam_04_pn945":  Case(2, 0, tables.QAM_4, tables.RATE_04, 5.0),
    "mc_16qam_06_pn420": Case(0, 0, tables.QAM_16, tables.RATE_06, 12.0),
    "mc_64qam_08_pn420": Case(0, 0, tables.QAM_64, tables.RATE_08, 21.0),
    "sc_4qam_04_pn945":  Case(2, 1, tables.QAM_4, tables.RATE_04, 5.0),
}


def mode_of(case):
    return tx.TxMode(hdr_mode=case.hdr_mode, carrier=case.carrier, qam=case.qam,
                     rate=case.rate, tdi_m=1)


# ============================================================================
# Codeword order
# ============================================================================
def interleaved_positions(count, m):
    """Position in the interleaved stream of each symbol in codeword order,
    -1 for a symbol still held by the interleaver."""
    order = tx.TimeInterleaver(m, fill=lambda n: np.full(n, -1.0 + 0j))
    placed = order.push(np.arange(count).astype(complex)).real.astype(np.int64)
    positions = np.full(count, -1, dtype=np.int64)
    kept = placed >= 0
    positions[placed[kept]] = np.flatnonzero(kept)
    return positions


def max_log_llrs(symbols, variance, qam):
    """LLRs of every bit, bit 0 of each label first, positive for a 0."""
    points = constellation.unit_points(qam)
    bits = constellation.BITS[qam]
    labels = np.arange(points.size)
    distance = np.abs(symbols[:, None] - points[None, :]) ** 2 / variance[:, None]
    llrs = np.empty((symbols.size, bits))
    for bit in range(bits):
        one = ((labels >> bit) & 1).astype(bool)
        llrs[:, bit] = distance[:, one].min(axis=1) - distance[:, ~one].min(axis=1)
    return llrs.reshape(-1)


def sent_bits(symbols, qam):
    points = constellation.unit_points(qam)
    labels = np.argmin(np.abs(symbols[:, None] - points[None, :]), axis=1)
    bits = constellation.BITS[qam]
    return ((labels[:, None] >> np.arange(bits)) & 1).astype(np.uint8).reshape(-1)


# ============================================================================
# One run
# ============================================================================
def decode_run(case, snr_db, frames=FRAMES, seed=SEED):
    """(codewords decoded, codewords whole in the run, MER in dB) at one SNR.
    The channel output is the one that the top-level stream of the same
    seed plays, without carrier offset, through an ideal matched filter.
    One more frame is played and left out, because the end of the stream
    cuts the filter span of the last body."""
    mode = mode_of(case)
    sender = tx.Transmitter(mode, seed=seed)
    played = frames + 1
    samples = sender.samples(played)
    rng = np.random.default_rng(seed + 1000)
    received = channel.apply(samples, rng, snr_db=snr_db)
    receiver = rx_float.FloatReceiver(mode)
    sent = [sender.interleaved[f * tables.DATA_LEN:(f + 1) * tables.DATA_LEN]
            for f in range(played)]
    _, mers = receiver.run(rx_float.matched_filter(received), played, 10 ** (-snr_db / 10),
                           iterations=1, sent=sent)
    mers = mers[:frames]
    symbols = np.concatenate([data for data, _ in receiver.soft_frames])
    variance = np.concatenate([var for _, var in receiver.soft_frames])

    per_codeword = ldpc_code.CODE_LEN // constellation.BITS[case.qam]
    total = frames * tables.DATA_LEN
    positions = interleaved_positions(total, mode.tdi_m)
    code = sender.code(case.rate)
    decoded = whole = 0
    for first in range(0, total - per_codeword + 1, per_codeword):
        where = positions[first:first + per_codeword]
        if (where < 0).any():
            continue
        whole += 1
        llrs = max_log_llrs(symbols[where], variance[where], case.qam)
        hard, converged, _ = ldpc_code.decode_minsum(code, llrs, max_iters=LDPC_MAX_ITERS)
        expected = sent_bits(sender.interleaved[where], case.qam)
        if converged and np.array_equal(hard[code.kept], expected):
            decoded += 1
    return decoded, whole, float(np.mean(mers))


def find_threshold(case, step_db=STEP_DB, log=print):
    """Steps down from the start SNR until a codeword fails. Returns the
    last SNR at which every codeword decoded and the rows of the scan."""
    snr = case.start_db
    rows = []
    threshold = None
    while True:
        decoded, whole, mer = decode_run(case, snr)
        rows.append((snr, decoded, whole, mer))
        log(f"  {snr:6.2f} dB  {decoded:3}/{whole:<3} codewords  MER {mer:6.2f} dB")
        if decoded < whole:
            break
        threshold = snr
        snr -= step_db
    if threshold is None:
        raise RuntimeError(f"codewords fail at the start SNR of {case.start_db} dB")
    return threshold, rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", action="append", choices=sorted(CASES))
    parser.add_argument("--out", type=pathlib.Path)
    args = parser.parse_args()
    lines = []
    for name in args.case or CASES:
        print(name)
        threshold, rows = find_threshold(CASES[name])
        line = f"{name} threshold {threshold:.2f} dB over {rows[0][2]} codewords"
        print(line)
        lines.append(line)
    if args.out:
        args.out.parent.mkdir(parents=True, exist_ok=True)
        args.out.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()

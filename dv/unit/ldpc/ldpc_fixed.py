# ============================================================================
# ldpc_fixed.py : fixed-point layered decoder written from the unit spec
# ============================================================================
"""Layered decoder of the LDPC decoder specification, sections 5 and 6,
that also records the flags of every iteration. The tests compare decoded
words with the team model; this copy finds and confirms the crafted words
whose layers all check clean in an iteration that must not count as
converged. Run it as a script to repeat the search that found their seeds."""

import os
import sys

import numpy as np

# The team model package sits under dv/model.
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from dld_model.ldpc_code import BLOCK_COLS, CIRC  # noqa: E402

APP_MAX = 127
MAG_MAX = 31


def sat(values, limit):
    return np.clip(values, -limit, limit)


class Result:
    def __init__(self, bits, converged, iters, naive_iter, trace):
        self.bits = bits
        self.converged = converged
        self.iters = iters
        self.naive_iter = naive_iter
        self.trace = trace


def decode(code, llr, max_iters, offset, stop_after=None):
    """llr: 7,488 signed 6-bit channel values in stream order.
    stop_after(iters) returns True where the real-time rule ends decoding.
    naive_iter is the first iteration whose layers all had zero syndrome when
    read, the rule that the termination rule replaces."""
    limit = max(int(max_iters), 1)
    app = code.depuncture(np.asarray(llr, dtype=np.int64)).reshape(BLOCK_COLS, CIRC).copy()
    layers = code.layers
    rows = np.arange(CIRC)
    cmp = [None] * len(layers)
    sgn = [None] * len(layers)
    naive_iter = None
    trace = []
    for iteration in range(limit):
        parity_fail = changed = zero = False
        for number, row in enumerate(layers):
            count = len(row)
            gathered = np.array([app[col][(rows + shift) % CIRC] for col, shift in row])
            if iteration == 0:
                old = np.zeros_like(gathered)
            else:
                min1, min2, idx = cmp[number]
                mag = np.where(np.arange(count)[:, None] == idx[None, :], min2, min1)
                mag = np.maximum(mag - offset, 0)
                old = np.where(sgn[number], -mag, mag)
            q = sat(gathered - old, APP_MAX)
            hard = gathered < 0
            parity_fail |= bool(np.bitwise_xor.reduce(hard, axis=0).any())

            mag = np.minimum(np.abs(q), MAG_MAX)
            order = np.argsort(mag, axis=0, kind="stable")
            idx = order[0]
            min1 = mag[idx, rows]
            min2 = mag[order[1], rows] if count > 1 else np.full(CIRC, MAG_MAX)
            negative = q < 0
            product = np.bitwise_xor.reduce(negative, axis=0)
            sign = negative ^ product[None, :]
            new = np.where(np.arange(count)[:, None] == idx[None, :], min2, min1)
            new = np.maximum(new - offset, 0)
            new = np.where(sign, -new, new)
            updated = sat(q + new, APP_MAX)
            changed |= bool(((updated < 0) != hard).any())
            zero |= bool((updated == 0).any())
            for index, (col, shift) in enumerate(row):
                app[col][(rows + shift) % CIRC] = updated[index]
            cmp[number] = (min1, min2, idx)
            sgn[number] = sign
        iters = iteration + 1
        converged = not (parity_fail or changed or zero)
        trace.append((parity_fail, changed, zero))
        if naive_iter is None and not parity_fail:
            naive_iter = iters
        if converged or iters >= limit or (stop_after is not None and stop_after(iters)):
            break
    bits = (app.reshape(-1)[:code.info_bits] < 0).astype(np.uint8)
    return Result(bits, converged, iters, naive_iter, trace)


def channel(code_bits, snr_db, rng, scale=10.0):
    """BPSK over AWGN at Es/N0 snr_db, quantized to 6-bit LLRs (bit 0 positive)."""
    sigma = np.sqrt(0.5 / 10 ** (snr_db / 10))
    y = 1.0 - 2.0 * code_bits + sigma * rng.standard_normal(code_bits.size)
    return np.clip(np.round(y * scale), -31, 31).astype(np.int64)


def search(seeds, rate=0, offsets=(0, 1, 2), max_iters=20, base=78):
    """Yields words whose first clean-layer iteration is not their last."""
    from dld_model.ldpc_code import LdpcCode

    code = LdpcCode(rate)
    snrs = {0: (-3.5, -3.0, -2.5), 1: (-1.5, -1.0, -0.5), 2: (1.5, 2.0, 2.5)}[rate]
    for seed in seeds:
        for offset in offsets:
            rng = np.random.default_rng([base, rate, seed])
            info = rng.integers(0, 2, code.info_bits).astype(np.uint8)
            snr = snrs[seed % 3]
            result = decode(code, channel(code.encode(info), snr, rng), max_iters, offset)
            if result.naive_iter is not None and result.naive_iter != result.iters:
                yield (rate, seed, snr, offset, result.naive_iter, result.iters,
                       result.trace[result.naive_iter - 1])


if __name__ == "__main__":
    for found in search(range(150)):
        print(found, flush=True)

# ============================================================================
# ldpc.py : layered offset min-sum decoder, fixed point
# ============================================================================
"""Bit-exact to the LDPC decoder specification, sections 3, 5 and 6.1 rules 1
and 2. The real-time abort of rule 3 depends on input timing and is not
modelled."""

import numpy as np

from .ldpc_code import BLOCK_COLS, CIRC

APP_LIMIT = 127
MSG_LIMIT = 31


def saturate(value, limit=APP_LIMIT):
    return np.clip(value, -limit, limit)


def _message(min1, min2, index, sign, offset, count):
    """Check messages of every edge from the compressed row state."""
    edge = np.arange(count)[:, None]
    magnitude = np.where(edge == index[None, :], min2[None, :], min1[None, :])
    magnitude = np.maximum(magnitude - offset, 0)
    return np.where(sign == 1, -magnitude, magnitude)


def decode(code, llr, max_iters, offset):
    """Returns (7,493 hard bits, converged, iterations run) for 7,488 6-bit
    LLRs in transmission order."""
    llr = np.asarray(llr, dtype=np.int64)
    assert llr.size == code.kept.size and llr.min() >= -32 and llr.max() <= 31
    app = code.depuncture(llr).reshape(BLOCK_COLS, CIRC).copy()
    limit = max(1, max_iters)

    # Compressed state per layer: min1, min2, idx per row, sign per edge
    state = [None] * len(code.layers)
    iteration = 0
    converged = False
    while True:
        iteration += 1
        failed = False
        for layer, row in enumerate(code.layers):
            count = len(row)
            shifts = [shift % CIRC for _, shift in row]
            read = np.array([np.roll(app[col], -shift) for (col, _), shift in zip(row, shifts)])

            if state[layer] is None:
                old = np.zeros_like(read)
            else:
                old = _message(*state[layer], offset, count)
            q = saturate(read - old)
            magnitude = np.minimum(np.abs(q), MSG_LIMIT)

            index = np.argmin(magnitude, axis=0)
            min1 = magnitude[index, np.arange(CIRC)]
            others = magnitude.copy()
            others[index, np.arange(CIRC)] = MSG_LIMIT + 1
            min2 = np.minimum(others.min(axis=0), MSG_LIMIT)

            hard_q = (q < 0).astype(np.int64)
            product = np.bitwise_xor.reduce(hard_q, axis=0)
            sign = hard_q ^ product[None, :]
            new = _message(min1, min2, index, sign, offset, count)
            written = saturate(q + new)
            state[layer] = (min1, min2, index, sign)

            hard_read = read < 0
            if (np.bitwise_xor.reduce(hard_read.astype(np.int64), axis=0).any()
                    or ((written < 0) != hard_read).any() or (written == 0).any()):
                failed = True
            for (col, _), shift, values in zip(row, shifts, written):
                app[col] = np.roll(values, shift)

        if not failed:
            converged = True
            break
        if iteration >= limit:
            break
    return (app.reshape(-1) < 0).astype(np.uint8), converged, iteration


def output_beats(code, hard):
    """Information bits as 32-bit beats, bits[0] first: (value, nbits)."""
    bits = hard[:code.info_bits]
    beats = []
    for start in range(0, bits.size, 32):
        chunk = bits[start:start + 32]
        beats.append((int(sum(int(b) << i for i, b in enumerate(chunk))), chunk.size))
    return beats


def channel_llr(bits, snr_db, rng, scale=8.0):
    """BPSK over AWGN, LLRs scaled and rounded to 6 bits."""
    symbols = 1 - 2.0 * np.asarray(bits)
    sigma = 10 ** (-snr_db / 20)
    received = symbols + sigma * rng.standard_normal(symbols.size)
    llr = np.round(scale * received / (4 * sigma ** 2))
    return np.clip(llr.astype(np.int64), -32, 31)

# ============================================================================
# ldpc.py : layered offset min-sum decoder, fixed point
# ============================================================================
"""Bit-exact to the LDPC decoder specification, sections 3, 5 and 6.1. The
real-time abort of rule 3 depends on input timing, so the caller passes it as
stop_after, built by realtime_stop from the cycles of that timing."""

import numpy as np

from .ldpc_code import BLOCK_COLS, CIRC

APP_LIMIT = 127
MSG_LIMIT = 31
RT_BUDGET_UNIT = 1024


def saturate(value, limit=APP_LIMIT):
    return np.clip(value, -limit, limit)


def _message(min1, min2, index, sign, offset, count):
    """Check messages of every edge from the compressed row state."""
    edge = np.arange(count)[:, None]
    magnitude = np.where(edge == index[None, :], min2[None, :], min1[None, :])
    magnitude = np.maximum(magnitude - offset, 0)
    return np.where(sign == 1, -magnitude, magnitude)


class Result:
    """hard: 7,493 hard decisions. bits: the information bits of them.
    naive_iter is the first iteration whose layers all had zero syndrome when
    read, which rule 1 alone would not count as converged. trace holds, per
    iteration, whether a layer failed its parity when read, a hard decision
    changed, and an APP value was zero."""

    def __init__(self, hard, info_bits, converged, iters, naive_iter, trace):
        self.hard = hard
        self.bits = hard[:info_bits]
        self.converged = converged
        self.iters = iters
        self.naive_iter = naive_iter
        self.trace = trace


def decode_traced(code, llr, max_iters, offset, stop_after=None):
    """Decodes 7,488 6-bit LLRs in transmission order. stop_after(iters)
    returns True where the real-time rule ends decoding after that
    iteration."""
    llr = np.asarray(llr, dtype=np.int64)
    assert llr.size == code.kept.size and llr.min() >= -32 and llr.max() <= 31
    app = code.depuncture(llr).reshape(BLOCK_COLS, CIRC).copy()
    limit = max(1, int(max_iters))

    # Compressed state per layer: min1, min2, idx per row, sign per edge
    state = [None] * len(code.layers)
    iteration = 0
    converged = False
    naive_iter = None
    trace = []
    while True:
        iteration += 1
        parity_fail = changed = zero = False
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
            parity_fail |= bool(np.bitwise_xor.reduce(hard_read.astype(np.int64), axis=0).any())
            changed |= bool(((written < 0) != hard_read).any())
            zero |= bool((written == 0).any())
            for (col, _), shift, values in zip(row, shifts, written):
                app[col] = np.roll(values, shift)

        trace.append((parity_fail, changed, zero))
        if naive_iter is None and not parity_fail:
            naive_iter = iteration
        if not (parity_fail or changed or zero):
            converged = True
            break
        if iteration >= limit or (stop_after is not None and stop_after(iteration)):
            break
    hard = (app.reshape(-1) < 0).astype(np.uint8)
    return Result(hard, code.info_bits, converged, iteration, naive_iter, trace)


def realtime_stop(budget, taken, decisions, next_complete):
    """stop_after for rule 3 with RT_ABORT set. taken is the cycle in which
    the codeword was taken, decisions[k - 1] the cycle of the decision after
    iteration k, and next_complete the cycle in which the last beat of the
    next codeword was accepted, or None when none follows."""

    def stop_after(iteration):
        cycle = decisions[iteration - 1]
        return (next_complete is not None and cycle >= next_complete + 2
                and cycle - taken > budget * RT_BUDGET_UNIT)

    return stop_after


def decode(code, llr, max_iters, offset):
    """Returns (7,493 hard bits, converged, iterations run) for 7,488 6-bit
    LLRs in transmission order."""
    result = decode_traced(code, llr, max_iters, offset)
    return result.hard, result.converged, result.iters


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


# ============================================================================
# Unit test stimulus
# ============================================================================
def channel(code_bits, snr_db, rng, scale=10.0):
    """BPSK over AWGN at Es/N0 snr_db, quantized to 6-bit LLRs (bit 0 positive)."""
    sigma = np.sqrt(0.5 / 10 ** (snr_db / 10))
    y = 1.0 - 2.0 * code_bits + sigma * rng.standard_normal(code_bits.size)
    return np.clip(np.round(y * scale), -31, 31).astype(np.int64)


def search(seeds, rate=0, offsets=(0, 1, 2), max_iters=20, base=78):
    """Yields words whose first clean-layer iteration is not their last. The
    crafted words of the unit tests were found with search(range(150))."""
    from .ldpc_code import LdpcCode

    code = LdpcCode(rate)
    snrs = {0: (-3.5, -3.0, -2.5), 1: (-1.5, -1.0, -0.5), 2: (1.5, 2.0, 2.5)}[rate]
    for seed in seeds:
        for offset in offsets:
            rng = np.random.default_rng([base, rate, seed])
            info = rng.integers(0, 2, code.info_bits).astype(np.uint8)
            snr = snrs[seed % 3]
            result = decode_traced(code, channel(code.encode(info), snr, rng), max_iters, offset)
            if result.naive_iter is not None and result.naive_iter != result.iters:
                yield (rate, seed, snr, offset, result.naive_iter, result.iters,
                       result.trace[result.naive_iter - 1])

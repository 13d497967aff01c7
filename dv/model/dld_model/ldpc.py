# ============================================================================
# ldpc.py : layered offset min-sum decoder, fixed point
# ============================================================================
"""Integer model of the layered decoder. Channel LLRs are 6-bit, APP values
8-bit and check messages 6-bit (sign and 5-bit magnitude). Each layer reads
the APP word of every circulant, rotates it by the shift, subtracts the
layer's old check message (Q), finds min1, min2, the index of min1 and the
sign product over the layer, and writes APP = Q + new message. The offset is
subtracted from the magnitude with a floor at zero. Where the decoder
specification fixes a width or an order differently, the parameters below
change and nothing else."""

import dataclasses

import numpy as np

from .ldpc_code import BLOCK_COLS, CIRC


@dataclasses.dataclass
class LdpcParams:
    llr_bits: int = 6
    app_bits: int = 8
    q_bits: int = 8
    msg_bits: int = 6


def saturate(value, bits):
    limit = (1 << (bits - 1)) - 1
    return np.clip(value, -limit, limit)


def decode(code, llr, max_iters, offset, params=None):
    """Returns (7,493 hard bits, converged, iterations used)."""
    params = params or LdpcParams()
    llr = saturate(np.asarray(llr, dtype=np.int64), params.llr_bits)
    app = code.depuncture(llr).reshape(BLOCK_COLS, CIRC).copy()
    messages = [np.zeros((len(row), CIRC), dtype=np.int64) for row in code.layers]
    msg_limit = (1 << (params.msg_bits - 1)) - 1

    hard = (app.reshape(-1) < 0).astype(np.uint8)
    for iteration in range(1, max_iters + 1):
        for layer, row in enumerate(code.layers):
            gathered = np.array([np.roll(app[col], -shift) for col, shift in row])
            q = saturate(gathered - messages[layer], params.q_bits)
            magnitude = np.minimum(np.abs(q), msg_limit)
            sign = np.where(q < 0, -1, 1)
            order = np.argsort(magnitude, axis=0, kind="stable")
            min1 = np.take_along_axis(magnitude, order[:1], axis=0)[0]
            min2 = np.take_along_axis(magnitude, order[1:2], axis=0)[0]
            product = np.prod(sign, axis=0)
            chosen = np.where(np.arange(len(row))[:, None] == order[0][None, :], min2, min1)
            new = np.maximum(chosen - offset, 0) * product * sign
            messages[layer] = new
            for index, (col, shift) in enumerate(row):
                app[col] = np.roll(saturate(q[index] + new[index], params.app_bits), shift)
        hard = (app.reshape(-1) < 0).astype(np.uint8)
        if not code.syndrome(hard).any():
            return hard, True, iteration
    return hard, False, max_iters


def channel_llr(bits, snr_db, rng, scale=4.0, bits_llr=6):
    """BPSK over AWGN, LLRs scaled and rounded to the decoder's input width."""
    symbols = 1 - 2.0 * np.asarray(bits)
    sigma = 10 ** (-snr_db / 20)
    received = symbols + sigma * rng.standard_normal(symbols.size)
    llr = np.round(scale * 2 * received / sigma ** 2 / 8)
    return saturate(llr.astype(np.int64), bits_llr)

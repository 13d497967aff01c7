# ============================================================================
# tdi.py : convolutional time deinterleaver ordering
# ============================================================================

import numpy as np

BRANCHES = 52


class TimeDeinterleaver:
    """Branch i is a FIFO of (51 - i) x M words. Each visit writes one word
    and returns the word written (51 - i) x M visits earlier, or the fill
    value while the branch is still filling."""

    def __init__(self, m, fill=0):
        self.m = m
        self.lines = [np.full((BRANCHES - 1 - i) * m, fill, dtype=complex)
                      for i in range(BRANCHES)]
        self.heads = [0] * BRANCHES
        self.visits = [0] * BRANCHES
        self.branch = 0

    def push(self, symbols):
        """Deinterleaved symbols and, per symbol, whether its branch was full."""
        out = np.empty(len(symbols), dtype=complex)
        valid = np.zeros(len(symbols), dtype=bool)
        for n, sym in enumerate(symbols):
            branch = self.branch
            line = self.lines[branch]
            if line.size:
                head = self.heads[branch]
                out[n] = line[head]
                line[head] = sym
                self.heads[branch] = (head + 1) % line.size
            else:
                out[n] = sym
            valid[n] = self.visits[branch] >= line.size
            self.visits[branch] += 1
            self.branch = (branch + 1) % BRANCHES
        return out, valid

    def frame_start(self):
        self.branch = 0


def delay(m):
    """End-to-end delay of interleaver and deinterleaver in symbols."""
    return (BRANCHES - 1) * BRANCHES * m

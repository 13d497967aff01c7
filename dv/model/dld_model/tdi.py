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


# ============================================================================
# Unit model of one fill
# ============================================================================
FRAME_LEN = 3744
M_MAX     = 720


def fill_depth(tdi_m, small=False):
    if small:
        return 240
    return min(max(tdi_m, 1), M_MAX)


class TdiModel:
    """Transaction model of one fill. Input items are (word, mode) of the
    accepted visits from the fill's first frame start on. Output items are
    (word, frame_start, mode, disc)."""

    def __init__(self, first_mode, small=False):
        self.m = fill_depth(first_mode["tdi_m"], small)
        self.branches = [[] for _ in range(BRANCHES)]
        self.visit = 0
        self.first_mode = first_mode
        self.changes = []               # (input frame, mode)
        self.current = first_mode
        self.outputs = 0

    def push(self, word, mode):
        n = self.visit
        if n % FRAME_LEN == 0 and n and mode != self.current:
            self.changes.append((n // FRAME_LEN, mode))
            self.current = mode
        branch = n % BRANCHES
        round_index = n // BRANCHES
        self.visit += 1

        if round_index >= branch * self.m:
            self.branches[branch].append(word)
        if round_index < (BRANCHES - 1) * self.m:
            return None
        out = self.branches[branch].pop(0)
        j = self.outputs
        self.outputs += 1
        frame = j // FRAME_LEN
        mode_out = self.first_mode
        for number, changed in self.changes:
            if number <= frame:
                mode_out = changed
        return out, j % FRAME_LEN == 0, mode_out, j == 0

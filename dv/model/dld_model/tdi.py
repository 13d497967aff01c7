# ============================================================================
# tdi.py : convolutional time deinterleaver ordering
# ============================================================================
"""Ordering of the time deinterleaver specification: a streaming form with
filled branches for the floating-point chain, and the unit model of one fill
that starts at a frame start."""

import collections

import numpy as np

BRANCHES = 52
FRAME_LEN = 3744
M_MAX     = 720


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


def delay(m, branches=BRANCHES):
    """End-to-end delay of interleaver and deinterleaver in symbols, which is
    also the number of visits from the first of a fill to its first output."""
    return (branches - 1) * branches * m


def mode_word(m, qam=2, rate=1, carrier=0):
    """Packed dld_data_mode_t: carrier, qam, rate, tdi_m from the top."""
    return (carrier << 15) | (qam << 12) | (rate << 10) | m


class Interleaver:
    """Transmit side, one symbol at a time: branch i delays its symbols by
    i x M visits and starts filled with fill."""

    def __init__(self, m, fill, branches=BRANCHES):
        self.branches = branches
        self.lines = [collections.deque([fill] * (i * m)) for i in range(branches)]
        self.branch = 0

    def push(self, sym):
        line = self.lines[self.branch]
        self.branch = (self.branch + 1) % self.branches
        if not line:
            return sym
        line.append(sym)
        return line.popleft()


# ============================================================================
# Unit model of one fill
# ============================================================================
class Deinterleaver:
    """Receive side from a fill that starts at a frame start. Branch i takes
    the symbols of its visits from round i x M on and, from round (B - 1) x M
    on, gives back at every visit the word it took (B - 1 - i) x M visits
    earlier."""

    def __init__(self, m, branches=BRANCHES):
        self.m = m
        self.branches = branches
        self.lines = [collections.deque() for _ in range(branches)]
        self.visit = 0

    def push(self, sym):
        branch = self.visit % self.branches
        rnd = self.visit // self.branches
        self.visit += 1
        if rnd >= branch * self.m:
            self.lines[branch].append(sym)
        if rnd >= (self.branches - 1) * self.m:
            return [self.lines[branch].popleft()]
        return []


def fill_depth(tdi_m, small=False):
    if small:
        return 240
    return min(max(tdi_m, 1), M_MAX)


class TdiModel:
    """Deinterleaver of one fill with the mode tags. Input items are (word,
    mode) of the accepted visits from the fill's first frame start on.
    Output items are (word, frame_start, mode, disc)."""

    def __init__(self, first_mode, small=False):
        self.m = fill_depth(first_mode["tdi_m"], small)
        self.deinterleaver = Deinterleaver(self.m)
        self.first_mode = first_mode
        self.changes = []               # (input frame, mode)
        self.current = first_mode
        self.outputs = 0

    def push(self, word, mode):
        n = self.deinterleaver.visit
        if n % FRAME_LEN == 0 and n and mode != self.current:
            self.changes.append((n // FRAME_LEN, mode))
            self.current = mode
        out = self.deinterleaver.push(word)
        if not out:
            return None
        j = self.outputs
        self.outputs += 1
        frame = j // FRAME_LEN
        mode_out = self.first_mode
        for number, changed in self.changes:
            if number <= frame:
                mode_out = changed
        return out[0], j % FRAME_LEN == 0, mode_out, j == 0


def split_at_depth(items, mode_of):
    """Input items in lists, a new one at every frame start whose M or carrier
    mode differs from that of the frame start that opened the list, since
    each such frame restarts the deinterleaver. mode_of(item) gives the
    item's mode as a dict with tdi_m and carrier."""
    parts = []
    opened = None
    for item in items:
        if item["frame_start"]:
            mode = mode_of(item)
            key = (fill_depth(mode["tdi_m"]), mode["carrier"])
            if opened is not None and key != opened:
                parts.append([])
            opened = key
        if not parts:
            parts.append([])
        parts[-1].append(item)
    return parts

# ============================================================================
# tdi_ref.py : reference convolutional interleaver and deinterleaver
# ============================================================================
"""Written from the time deinterleaver specification, without the RTL."""

import collections

BRANCHES = 52
FRAME_LEN = 3744


def mode_word(m, qam=2, rate=1, carrier=0):
    """Packed dld_data_mode_t: carrier, qam, rate, tdi_m from the top."""
    return (carrier << 15) | (qam << 12) | (rate << 10) | m


class Interleaver:
    """Transmit side: branch i delays its symbols by i x M visits."""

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


class Deinterleaver:
    """Receive side from a fill that starts at a frame start.

    Branch i takes the symbols of its visits from round i x M on and, from
    round (B - 1) x M on, gives back at every visit the word it took
    (B - 1 - i) x M visits earlier."""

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


def delay(m, branches=BRANCHES):
    """Symbols from the first visit of a fill to its first output."""
    return (branches - 1) * branches * m

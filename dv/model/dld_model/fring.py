# ============================================================================
# fring.py : frame ring records, announcements and overrun
# ============================================================================
"""Frame ring of the frame ring specification. RingModel takes one cycle at a
time: write() for the cycle's sample, then announce_taken() and release()
for the same cycle. FrameRing takes writes and releases in cycle order and
lists every announcement and overrun, for replays of recorded streams."""

RING_WORDS = 12288
CIR_SPAN = 945
RECORDS = 4
MAX_RECORDS = RECORDS


class Record:
    def __init__(self, base, mode, num, lost, frame_mode=(0, 0)):
        self.base = base
        self.next_base = 0
        self.mode = mode
        self.num = num
        self.lost = lost
        self.frame_mode = frame_mode
        self.done = False

    def announcement(self):
        """(base, next base, header mode, number, lost, (two_iter, data
        mode word)), the last as tagged on the frame's first header symbol."""
        return (self.base, self.next_base, self.mode, self.num, int(self.lost), self.frame_mode)


class RingModel:
    """Cycle-ordered model: call write() for the cycle's sample, then
    announce_taken() and release() for the same cycle."""

    def __init__(self):
        self.mem = {}
        self.clear()

    def clear(self):
        self.records = []          # unreleased, oldest first
        self.announced = 0         # records at the front already announced
        self.wr = 0
        self.cur = None            # record being written, or None
        self.stopped = False
        self.count = 0

    def _prev(self):
        if self.cur is None or len(self.records) < 2:
            return None
        prev = self.records[-2]
        return None if prev.done else prev

    def ring_full(self):
        return bool(self.records) and self.wr == self.records[0].base

    def write(self, sample, hdr_start, mode, num, lost, frame_mode=(0, 0)):
        """Returns (written, overrun). frame_mode is (two_iter, data mode
        word) and is taken only with hdr_start."""
        full = self.ring_full()
        prev = self._prev()
        if hdr_start:
            refused = full or len(self.records) == RECORDS
            if self.cur is not None:
                contiguous = num == (self.cur.num + 1) & 0xFFFF
                if not contiguous or refused:
                    self.cur.done = True
                    self.cur.lost = True
                    self.cur.next_base = self.wr
                if prev is not None and self.count < CIR_SPAN:
                    prev.done = True
                    prev.lost = True
                    prev.next_base = self.cur.base
            if refused:
                self.cur = None
                return False, True
            rec = Record(self.wr, mode, num, lost, frame_mode)
            self.records.append(rec)
            self.cur = rec
            self.stopped = False
            self.count = 1
            self._store(sample)
            return True, False
        if self.cur is None or self.stopped:
            return False, False
        if full:
            self.cur.lost = True
            self.stopped = True
            if prev is not None and self.count < CIR_SPAN:
                prev.done = True
                prev.lost = True
                prev.next_base = self.cur.base
            return False, True
        self.cur.lost = self.cur.lost or bool(lost)
        if prev is not None and self.count == CIR_SPAN - 1:
            prev.done = True
            prev.next_base = self.cur.base
        self.count = min(self.count + 1, CIR_SPAN)
        self._store(sample)
        return True, False

    def _store(self, sample):
        self.mem[self.wr] = sample
        self.wr = 0 if self.wr == RING_WORDS - 1 else self.wr + 1

    def pending(self):
        """The announcement the ring must offer now, or None."""
        if self.announced < len(self.records) and self.records[self.announced].done:
            return self.records[self.announced].announcement()
        return None

    def announce_taken(self):
        self.announced += 1

    def release(self):
        if self.announced > 0:
            self.records.pop(0)
            self.announced -= 1

    def read(self, addr):
        if addr >= 3 * 4096:
            addr -= 3 * 4096
        return self.mem.get(addr)


class RamImage:
    """RAM contents by address, None where nothing was written."""

    def __init__(self, mem):
        self.mem = mem

    def __getitem__(self, address):
        return self.mem.get(address)


class FrameRing:
    """RingModel with every announcement taken as soon as it is offered. A
    write is (sample, tag) with tag a dict of hdr_start, hdr_mode, frame_num
    and lost, and optionally two_iter and mode. overruns lists the write
    indices that overran."""

    def __init__(self):
        self.ring = RingModel()
        self.ram = RamImage(self.ring.mem)
        self.stop()

    def stop(self):
        self.ring.clear()
        self.announcements = []
        self.overruns = []
        self.events = 0

    def _take(self):
        while True:
            offered = self.ring.pending()
            if offered is None:
                return
            base, next_base, mode, num, lost, frame_mode = offered
            self.announcements.append((base, next_base, mode, num, bool(lost), frame_mode))
            self.ring.announce_taken()

    def write(self, sample, tag):
        index = self.events
        self.events += 1
        frame_mode = (tag.get("two_iter", 0), tag.get("mode", 0))
        _, overrun = self.ring.write(sample, bool(tag["hdr_start"]), tag["hdr_mode"],
                                     tag["frame_num"], bool(tag["lost"]), frame_mode)
        if overrun:
            self.overruns.append(index)
        self._take()

    def release(self):
        if self.ring.announced == 0:
            return False
        self.ring.release()
        return True

    def read(self, address):
        return self.ring.read(address)

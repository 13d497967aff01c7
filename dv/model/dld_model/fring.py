# ============================================================================
# fring.py : frame ring records, announcements and overrun
# ============================================================================
"""Transaction model of the frame ring's writer side. Events are taken in
cycle order. A write is (sample, tag) with tag a dict of hdr_start, hdr_mode,
frame_num and lost. The model keeps the RAM image, so reads can be checked
against it, and lists every announcement and overrun in order."""

import dataclasses

RING_WORDS   = 12288
MAX_RECORDS  = 4
CIR_SPAN     = 945


@dataclasses.dataclass
class Record:
    base: int
    hdr_mode: int
    frame_num: int
    lost: bool = False
    next_base: int = None
    length: int = 0
    closed: bool = False      # no more samples belong to it
    ready: bool = False
    announced: bool = False


class FrameRing:

    def __init__(self):
        self.ram = [None] * RING_WORDS
        self.stop()

    def stop(self):
        self.write_addr = 0
        self.records = []         # oldest unreleased first, frame in progress last
        self.discarding = False
        self.announcements = []
        self.overruns = []
        self.events = 0

    # ------------------------------------------------------------------------
    def _current(self):
        if self.records and not self.records[-1].closed:
            return self.records[-1]
        return None

    def _waiting(self):
        """Closed frame still waiting for 945 samples of its successor."""
        for record in self.records:
            if record.closed and not record.ready:
                return record
        return None

    def _full(self):
        return bool(self.records) and self.write_addr == self.records[0].base

    def _make_ready(self, record, lost, next_base):
        record.lost |= lost
        record.next_base = next_base
        record.ready = True
        self._announce()

    def _announce(self):
        for record in self.records:
            if not record.ready:
                return
            if not record.announced:
                record.announced = True
                self.announcements.append((record.base, record.next_base, record.hdr_mode,
                                           record.frame_num, record.lost))

    def _close_current_lost(self):
        current = self._current()
        if current is None:
            return
        current.closed = True
        current.lost = True
        waiting = self._waiting_before(current)
        if waiting is not None:
            self._make_ready(waiting, True, current.base)
        self._make_ready(current, True, self.write_addr)

    def _waiting_before(self, record):
        index = self.records.index(record)
        if index and self.records[index - 1].closed and not self.records[index - 1].ready:
            return self.records[index - 1]
        return None

    # ------------------------------------------------------------------------
    def write(self, sample, tag):
        index = self.events
        self.events += 1
        if tag["hdr_start"]:
            if self._full() or len(self.records) >= MAX_RECORDS:
                self._close_current_lost()
                self.discarding = True
                self.overruns.append(index)
                return
            self.discarding = False
            last = self.records[-1] if self.records and not self.records[-1].ready else None
            if last is not None:
                if not last.closed:
                    last.closed = True
                    waiting = self._waiting_before(last)
                    if waiting is not None:
                        self._make_ready(waiting, True, last.base)
                if tag["frame_num"] != (last.frame_num + 1) & 0xFFFF:
                    self._make_ready(last, True, self.write_addr)
            self.records.append(Record(self.write_addr, tag["hdr_mode"], tag["frame_num"]))
        elif self.discarding or self._current() is None:
            return
        elif self._full():
            current = self._current()
            current.closed = True
            current.lost = True
            waiting = self._waiting_before(current)
            if waiting is not None:
                self._make_ready(waiting, True, current.base)
            self.discarding = True
            self.overruns.append(index)
            return

        current = self._current()
        current.lost |= bool(tag["lost"])
        self.ram[self.write_addr] = sample
        self.write_addr = (self.write_addr + 1) % RING_WORDS
        current.length += 1
        if current.length == CIR_SPAN:
            waiting = self._waiting_before(current)
            if waiting is not None:
                self._make_ready(waiting, False, current.base)

    def release(self):
        for position, record in enumerate(self.records):
            if record.announced:
                del self.records[position]
                return True
            break
        return False

    def read(self, address):
        return self.ram[address & 0xFFF if address >= RING_WORDS else address]

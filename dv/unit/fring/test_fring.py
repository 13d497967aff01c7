# ============================================================================
# test_fring.py : frame ring against its reference model
# ============================================================================

import os
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

# The reference model package sits under dv/model.
sys.path.insert(0, os.path.join(os.environ.get("DLD_ROOT", "."), "dv", "model"))

from dld_model.fring import CIR_SPAN, RING_WORDS, RingModel  # noqa: E402

CLOCK_NS = 2


def pack_acq(sample, hdr_start, mode, num, lost, frame_mode):
    two_iter, data_mode = frame_mode
    return ((sample << 37) | (two_iter << 36) | (data_mode << 20) | (hdr_start << 19)
            | (mode << 17) | (num << 1) | lost)


def unpack_frame(value):
    return (
        (value >> 33) & 0x3FFF,
        (value >> 19) & 0x3FFF,
        (value >> 17) & 0x3,
        (value >> 1) & 0xFFFF,
        value & 1,
        ((value >> 63) & 1, (value >> 47) & 0xFFFF),
    )


class FrameWriter:
    """Symbol stream with frame tags: frames of a given length, a duty cycle,
    and scripted tag.lost marks, frame-number jumps and short frames."""

    def __init__(self, rng, length, duty, mode=0):
        self.rng = rng
        self.length = length
        self.duty = duty
        self.mode = mode
        self.num = 0
        self.pos = 0
        self.lost_at = set()       # (frame_num, position)
        self.jump_after = set()    # frame numbers followed by a jump of 5
        self.short = {}            # frame_num -> length
        self.enabled = True

    def restart(self, num=0):
        self.num = num
        self.pos = 0

    def next(self):
        if not self.enabled or self.rng.random() >= self.duty:
            return None
        hdr = int(self.pos == 0)
        lost = int((self.num, self.pos) in self.lost_at)
        # Every sample has its own random frame mode, and only the header's
        # copy may reach the announcement
        frame_mode = (self.rng.getrandbits(1), self.rng.getrandbits(16))
        item = (self.rng.getrandbits(24), hdr, self.mode, self.num, lost, frame_mode)
        self.pos += 1
        if self.pos >= self.short.get(self.num, self.length):
            step = 5 if self.num in self.jump_after else 1
            self.num = (self.num + step) & 0xFFFF
            self.pos = 0
        return item


class Input:
    """A testbench input written only when its value changes."""

    def __init__(self, handle):
        self.handle = handle
        self.last = None

    def set(self, value):
        if value != self.last:
            self.handle.value = value
            self.last = value


class Reader:
    def __init__(self, rng, name, rate):
        self.rng = rng
        self.name = name
        self.rate = rate
        self.valid = 0
        self.addr = 0
        self.expect = None
        self.served = 0

    def attach(self, dut):
        self.rd_valid = Input(getattr(dut, f"{self.name}_fring_rd_valid"))
        self.rd_addr = Input(getattr(dut, f"{self.name}_fring_rd_addr"))
        self.rd_ready = getattr(dut, f"fring_{self.name}_rd_ready")
        self.rd_data_valid = getattr(dut, f"fring_{self.name}_rd_data_valid")
        self.rd_data = getattr(dut, f"fring_{self.name}_rd_data")


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = RingModel()
        self.readers = [Reader(self.rng, "chest", 0.5), Reader(self.rng, "hdrrm", 0.5)]
        for r in self.readers:
            r.attach(dut)
        self.ready_rate = 0.7
        self.release_hold = False
        self.release_delay = (0, 2000)
        self.release_due = []
        self.enable = 1
        self.announced = []
        self.overruns = 0
        self.expect_overrun = False
        self.last_grant = None

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.cfg_rx.value = 1 << (len(dut.cfg_rx) - 1)
        dut.acq_ring_valid.value = 0
        dut.acq_ring_data.value = 0
        dut.fseq_fring_frame_ready.value = 0
        dut.fseq_fring_release.value = 0
        for port in ("chest", "hdrrm"):
            getattr(dut, f"{port}_fring_rd_valid").value = 0
            getattr(dut, f"{port}_fring_rd_addr").value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        self.model.clear()
        self.clear_side_state()

    def clear_side_state(self):
        self.release_due = []
        self.expect_overrun = False
        self.last_grant = None
        self.reads_open = False
        for r in self.readers:
            r.valid = 0
            r.expect = None

    def set_enable(self, value):
        self.enable = value
        self.dut.cfg_rx.value = value << (len(self.dut.cfg_rx) - 1)

    async def run(self, writer, cycles):
        dut = self.dut
        # The tests also write these ports between runs, so every run starts
        # by writing each of them.
        ring_valid = Input(dut.acq_ring_valid)
        ring_data = Input(dut.acq_ring_data)
        frame_ready_port = Input(dut.fseq_fring_frame_ready)
        release_port = Input(dut.fseq_fring_release)
        for r in self.readers:
            r.rd_valid.last = r.rd_addr.last = None
        settled = ReadOnly()
        edge = RisingEdge(dut.clk)
        for _ in range(cycles):
            item = writer.next()
            ring_valid.set(int(item is not None))
            ring_data.set(pack_acq(*item) if item else 0)

            # The model's write address only counts up from 0, so the written
            # words are range(len(mem)) in write order. choice() draws the
            # same address from that range as from a list of them, at no cost.
            written = range(len(self.model.mem))
            for r in self.readers:
                if not r.valid and written and self.rng.random() < r.rate:
                    addr = self.rng.choice(written)
                    if addr < 4096 and self.rng.random() < 0.2:
                        addr += RING_WORDS
                    r.valid, r.addr = 1, addr
                r.rd_valid.set(r.valid)
                r.rd_addr.set(r.addr)

            frame_ready = int(self.rng.random() < self.ready_rate)
            frame_ready_port.set(frame_ready)
            release = 0
            if not self.release_hold and self.release_due and self.release_due[0] <= 0:
                release = 1
                self.release_due.pop(0)
            self.release_due = [d - 1 for d in self.release_due]
            release_port.set(release)

            await settled
            self.check_outputs(item)

            # Model update in the order the ring resolves one cycle
            self.expect_overrun = False
            if item is not None and self.enable:
                _, self.expect_overrun = self.model.write(*item)
            if release:
                self.model.release()
            if int(dut.fring_fseq_frame_valid.value) and frame_ready:
                self.announced.append(unpack_frame(int(dut.fring_fseq_frame.value)))
                self.model.announce_taken()
                lo, hi = self.release_delay
                self.release_due.append(self.rng.randint(lo, hi))
            await edge

    def check_outputs(self, item):
        dut = self.dut
        expected = self.model.pending() if self.enable else None
        valid = int(dut.fring_fseq_frame_valid.value)
        assert valid == int(expected is not None), f"announce valid {valid}, model {expected}"
        if valid:
            got = unpack_frame(int(dut.fring_fseq_frame.value))
            assert got == expected, f"announcement {got}, model {expected}"

        overrun = int(dut.fring_acq_overrun.value)
        assert overrun == int(self.expect_overrun), "overrun pulse differs from model"
        self.overruns += overrun

        readys = [int(r.rd_ready.value) for r in self.readers]
        grants = []
        for r, ready in zip(self.readers, readys):
            dv = int(r.rd_data_valid.value)
            assert dv == int(r.expect is not None), f"{r.name} data valid"
            if dv:
                data = int(r.rd_data.value)
                assert data == r.expect, f"{r.name} read {data:06x}, model {r.expect:06x}"
                r.served += 1
            r.expect = None
            if r.valid and ready:
                grants.append(r)
        if item is not None:
            assert readys == [0, 0], "read accepted in a write cycle"
        elif not self.reads_open:
            assert readys == [0, 0], "read accepted in the first cycle after reset"
        elif all(r.valid for r in self.readers):
            assert len(grants) == 1, "both requests pending, one must be taken"
            if self.last_grant is not None:
                assert grants[0] is not self.last_grant, "round robin not kept"
        elif any(r.valid for r in self.readers):
            assert len(grants) == 1, "lone request not taken"
        for r in grants:
            r.expect = self.model.read(r.addr)
            r.valid = 0
            self.last_grant = r
        self.reads_open = True


def checker_clean(dut):
    failures = int(dut.u_fring_checker.failures.value)
    assert failures == 0, f"{failures} bound assertion failures"


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns", impl="gpi").start())
    bench = Bench(dut, seed)
    await bench.reset()
    return bench


@cocotb.test()
async def stream_and_reads(dut):
    """Frames of 4,200 symbols with prompt releases: every frame is announced
    intact, reads return the written words in order, writes win the RAM."""
    bench = await start(dut, 1)
    writer = FrameWriter(bench.rng, 4200, 0.5)
    await bench.run(writer, 40000)
    nums = [a[3] for a in bench.announced]
    assert len(nums) >= 3, f"only {len(nums)} frames announced"
    assert nums == list(range(len(nums))), f"frame numbers {nums}"
    assert not any(a[4] for a in bench.announced), "a frame was lost"
    for a in bench.announced:
        assert (a[1] - a[0]) % RING_WORDS == 4200, f"frame length in {a}"
    assert bench.overruns == 0
    assert all(r.served > 1000 for r in bench.readers), [r.served for r in bench.readers]
    checker_clean(dut)


@cocotb.test()
async def overrun_and_recovery(dut):
    """Releases withheld until the writer reaches the oldest frame: the
    overrun pulses, the frame is announced lost, and service resumes."""
    bench = await start(dut, 2)
    writer = FrameWriter(bench.rng, 4200, 0.9)
    bench.release_hold = True
    await bench.run(writer, 20000)
    assert bench.overruns >= 1, "no overrun while nothing was released"
    lost = [a for a in bench.announced if a[4]]
    assert lost, "overrun gave no lost announcement"
    bench.release_hold = False
    bench.release_delay = (0, 200)
    before = len(bench.announced)
    await bench.run(writer, 30000)
    tail = bench.announced[before:]
    assert any(not a[4] for a in tail), "no intact frame after recovery"
    checker_clean(dut)


@cocotb.test()
async def tags_jumps_and_short_frames(dut):
    """tag.lost, a frame-number jump and a frame shorter than a CIR span each
    give exactly the lost announcements of the model."""
    bench = await start(dut, 3)
    writer = FrameWriter(bench.rng, 2500, 0.8)
    writer.lost_at = {(1, 700)}
    writer.jump_after = {2}
    writer.short = {8: CIR_SPAN - 100}
    await bench.run(writer, 35000)
    by_num = {a[3]: a for a in bench.announced}
    assert by_num[1][4] == 1, "tag.lost not carried"
    assert by_num[2][4] == 1 and by_num[2][1] - by_num[2][0] == 2500, "jump not marked"
    assert 3 not in by_num and 7 in by_num, "frame numbers after the jump"
    assert by_num[7][4] == 1, "predecessor of a short frame not lost"
    assert by_num[8][4] == 0 and by_num[8][1] - by_num[8][0] == CIR_SPAN - 100
    assert by_num[9][4] == 0
    checker_clean(dut)


@cocotb.test()
async def record_limit(dut):
    """Short frames and no release: the fifth header is refused before the
    ring fills, and the refused frame is never announced."""
    bench = await start(dut, 4)
    writer = FrameWriter(bench.rng, 1200, 1.0)
    bench.release_hold = True
    await bench.run(writer, 7000)
    nums = [a[3] for a in bench.announced]
    assert bench.overruns >= 1
    assert nums[:3] == [0, 1, 2] and nums[3] == 3 and bench.announced[3][4] == 1, nums
    checker_clean(dut)


@cocotb.test()
async def reset_and_stop_under_traffic(dut):
    """rst_n and a cleared rx_enable in mid-traffic, each followed by a header
    and a read request in the first cycle after."""
    bench = await start(dut, 5)
    writer = FrameWriter(bench.rng, 3000, 0.7)
    await bench.run(writer, 5000)

    # Core reset mid-frame, header and requests in the first cycle after. The
    # clients share the reset, so their requests drop with it.
    for r in bench.readers:
        getattr(dut, f"{r.name}_fring_rd_valid").value = 0
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    dut.rst_n.value = 1
    bench.model.clear()
    bench.clear_side_state()
    bench.announced = []
    writer.restart(0)
    writer.duty = 1.0
    for r in bench.readers:
        r.rate = 1.0
    await bench.run(writer, 1)
    for r in bench.readers:
        r.rate = 0.5
    assert bench.model.wr == 1, "first sample after reset not written"
    writer.duty = 0.7
    await bench.run(writer, 12000)
    assert [a[3] for a in bench.announced][:2] == [0, 1]

    # Stop mid-frame, then restart
    bench.set_enable(0)
    bench.model.clear()
    await bench.run(writer, 50)
    bench.set_enable(1)
    bench.announced = []
    bench.release_due = []
    writer.restart(0)
    writer.duty = 1.0
    await bench.run(writer, 1)
    writer.duty = 0.7
    await bench.run(writer, 12000)
    assert [a[3] for a in bench.announced][:2] == [0, 1]
    checker_clean(dut)

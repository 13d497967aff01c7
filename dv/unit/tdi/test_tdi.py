# ============================================================================
# test_tdi.py : time deinterleaver against the reference interleaver pair
# ============================================================================

import collections
import logging
import os
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import (ClockCycles, Edge, Event, FallingEdge, First, ReadOnly, RisingEdge,
                             Timer)
from cocotbext.axi import AxiBus, AxiRam

# The reference model package sits under dv/model.
sys.path.insert(0, os.path.join(os.environ.get("DLD_ROOT", "."), "dv", "model"))

from dld_model import tdi as ref  # noqa: E402

# Simulated-time watchdog per test, about ten times the longest test
WATCHDOG_MS = 3

PERIOD_PS = 2000
FILL = 0xFFFFFFFF          # interleaver contents before the source starts
RAM_SIZE = 1 << 22
DRAM_BASE = 0x00010        # 64 KB, in units of 4 KB
EVENTS = ("modeq_overflow", "restart", "axi_timeout", "axi_rd_err", "axi_wr_err", "axi_hung")


# ============================================================================
# Bench
# ============================================================================
class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ram = AxiRam(AxiBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n,
                          reset_active_level=False, size=RAM_SIZE)
        self.ram.write_if.log.setLevel(logging.WARNING)
        self.ram.read_if.log.setLevel(logging.WARNING)
        self.events = collections.Counter()
        self.out = []
        self.wake = Event()
        self.changed = Event()
        self.sleeping = False
        self.feed = iter(())
        self.pending = None
        self.sent = 0
        self.origin = None
        self.in_prob = 1.0
        self.out_prob = 1.0
        self.watch_axi = False
        self.open_wr = 0
        self.open_rd = 0
        self.in_reset = False
        self.accept_cycles = None
        self.nap_cycles = 0
        self.nap_done = Event()
        self.aw_start = None
        self.aw_issued = collections.deque()
        self.b_taken = 0
        self.r_taken = 0
        cocotb.start_soon(self._clock())

    async def _clock(self):
        # The DRAM model's handshake outputs and the reset are driven before
        # the first edge, 1 ns in. The interpreted simulator takes no
        # immediate write, so the model would otherwise sample them undriven.
        dut = self.dut
        for name in ("rst_n", "s_axi_awready", "s_axi_wready", "s_axi_arready", "s_axi_bvalid",
                     "s_axi_rvalid"):
            getattr(dut, name).value = 0
        await Timer(1, "ns")
        await Clock(dut.clk, 2, unit="ns", impl="gpi").start()

    @property
    def feed(self):
        return self._feed

    @feed.setter
    def feed(self, symbols):
        self._feed = symbols
        self.feeding = True
        self.wake.set()

    @property
    def cycle(self):
        """Cycles since the bench loop started, as it counted them when it
        woke at every edge."""
        if self.origin is None:
            return 0
        return (round(get_sim_time("ps")) - self.origin) // PERIOD_PS

    def pause_ram(self, prob):
        """Random stalls on every channel of the DRAM model. One coroutine
        draws the five channels' stalls at each edge, in the order and from
        the generator that one coroutine per channel used."""
        rng = random.Random(self.rng.random())
        channels = (self.ram.write_if.aw_channel, self.ram.write_if.w_channel,
                    self.ram.write_if.b_channel, self.ram.read_if.ar_channel,
                    self.ram.read_if.r_channel)

        async def run():
            clock_edge = RisingEdge(self.dut.clk)
            while True:
                for chan in channels:
                    chan.pause = rng.random() < prob
                await clock_edge

        cocotb.start_soon(run())

    async def reset(self, cycles=4):
        dut = self.dut
        self.in_reset = True
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, cycles)
        dut.rst_n.value = 1
        self.in_reset = False

    def configure(self, enable=1, timeout=0, wr_retries=0, rd_retries=0, latency=0):
        dut = self.dut
        dut.rx_enable.value = enable
        dut.dram_base.value = DRAM_BASE
        dut.timeout.value = timeout
        dut.wr_retries.value = wr_retries
        dut.rd_retries.value = rd_retries
        dut.latency.value = latency

    def idle_inputs(self):
        dut = self.dut
        for name in ("in_valid", "in_sym", "in_frame_start", "in_mode", "in_disc", "hold",
                     "b_hold", "b_err_force", "b_err_set", "r_err_set", "err_count", "out_ready",
                     "rx_enable", "timeout", "wr_retries", "rd_retries", "latency", "dram_base",
                     "gen_enable", "gen_m", "gen_total", "cfg_m"):
            getattr(dut, name).value = 0

    async def start(self):
        self.idle_inputs()
        await self.reset()
        self.loop = cocotb.start_soon(self._loop())

    async def _loop(self):
        # Inputs are written only when they change. While nothing is offered
        # or coming out, no event is raised, the unit is out of reset and no
        # AXI count is kept, no check can fail and no draw has an effect, so
        # the loop sleeps until one of those changes.
        dut = self.dut
        clock_edge = RisingEdge(dut.clk)
        self.origin = round(get_sim_time("ps"))
        self.offered = self.ready_driven = None
        self.sleeping = False
        while True:
            if self.nap_cycles:
                await self._nap()
            if (self.pending is None and self.feeding and not self.in_reset
                    and self.rng.random() < self.in_prob):
                self.pending = next(self.feed, None)
                self.feeding = self.pending is not None
            if self.pending is not self.offered:
                if self.pending is not None:
                    sym, start, mode, disc = self.pending
                    dut.in_valid.value = 1
                    dut.in_sym.value = sym
                    dut.in_frame_start.value = start
                    dut.in_mode.value = mode
                    dut.in_disc.value = disc
                else:
                    dut.in_valid.value = 0
                self.offered = self.pending
            ready = int(self.rng.random() < self.out_prob)
            if ready != self.ready_driven:
                dut.out_ready.value = ready
                self.ready_driven = ready
            await ReadOnly()
            self.wake.clear()
            if self.in_reset or not int(dut.rst_n.value):
                self._check_reset_outputs()
            elif self._sample() or self.watch_axi or self.pending is not None or self.feeding:
                pass
            elif not self.nap_cycles:
                self.sleeping = True
                await First(RisingEdge(dut.out_valid), Edge(dut.evt), FallingEdge(dut.rst_n),
                            self.wake.wait())
                self.sleeping = False

                # A new feed or nap is taken from the next edge on, as when the
                # loop woke at every edge and had already drawn for this one
                if self.wake.is_set():
                    await ReadOnly()
                    if self.in_reset or not int(dut.rst_n.value):
                        self._check_reset_outputs()
                    else:
                        self._sample()
                    await clock_edge
                continue
            await clock_edge

    async def _nap(self):
        """Idle input and a ready output for many cycles without Python per cycle.
        Only taken while nothing is offered, so no handshake is missed."""
        dut = self.dut
        cycles, self.nap_cycles = self.nap_cycles, 0
        dut.in_valid.value = 0
        dut.out_ready.value = 1
        self.offered = None
        self.ready_driven = 1
        await Timer(2 * cycles - 1, "ns")
        await RisingEdge(dut.clk)
        self.nap_done.set()

    async def nap(self, cycles):
        assert self.pending is None, "nap with a symbol on offer"
        self.nap_done.clear()
        self.nap_cycles = cycles
        self.wake.set()
        await self.nap_done.wait()

    def _check_reset_outputs(self):
        dut = self.dut
        for name in ("in_ready", "out_valid", "m_awvalid", "m_wvalid", "m_bready",
                     "m_arvalid", "m_rready"):
            assert int(getattr(dut, name).value) == 0, f"{name} high during reset"
        self.open_wr = self.open_rd = 0

    def _sample(self):
        """Records the cycle's handshakes and events, and returns whether the
        outputs were active."""
        dut = self.dut
        active = recorded = self.watch_axi
        if self.pending is not None and int(dut.in_ready.value):
            recorded = True
            self.sent += 1
            self.pending = None
            if self.accept_cycles is not None:
                self.accept_cycles.append(self.cycle)
        out_valid = int(dut.out_valid.value)
        active |= bool(out_valid)
        if out_valid and int(dut.out_ready.value):
            recorded = True
            self.out.append((int(dut.out_sym.value), int(dut.out_frame_start.value),
                             int(dut.out_mode.value), int(dut.out_disc.value)))
        evt = int(dut.evt.value)
        if evt:
            active = recorded = True
            for bit, name in enumerate(EVENTS):
                if evt >> bit & 1:
                    self.events[name] += 1
        if self.watch_axi:
            if int(dut.m_awvalid.value) and int(dut.m_awready.value):
                self.open_wr += 1
            if int(dut.m_bvalid.value) and int(dut.m_bready.value):
                self.open_wr -= 1
            if int(dut.m_arvalid.value) and int(dut.m_arready.value):
                self.open_rd += 1
            if int(dut.m_rvalid.value) and int(dut.m_rready.value) and int(dut.m_rlast.value):
                self.open_rd -= 1
                self.r_taken += 1
            # Issue cycle of each write address: the first cycle of its valid
            aw_valid = int(dut.m_awvalid.value)
            if aw_valid and self.aw_start is None:
                self.aw_start = self.cycle
            if aw_valid and int(dut.m_awready.value):
                self.aw_issued.append(self.aw_start)
                self.aw_start = None
            if int(dut.m_bvalid.value) and int(dut.m_bready.value):
                self.b_taken += 1
                if self.aw_issued:
                    self.aw_issued.popleft()
        if recorded:
            self.changed.set()
        return active

    def checker_clean(self):
        fails = int(self.dut.u_dut.u_checker.fail_count.value)
        assert fails == 0, f"{fails} assertion failures in the bound checker"
        fails = int(self.dut.u_dut.u_order_checker.fail_count.value)
        assert fails == 0, f"{fails} assertion failures in the order checker"
        fails = int(self.dut.u_dut.u_visit_checker.fail_count.value)
        assert fails == 0, f"{fails} assertion failures in the visit checker"

    async def wait_for(self, cond, limit, what, each_cycle=False):
        """Waits until cond holds at an edge. While the bench loop sleeps,
        nothing that it records can change, so unless each_cycle is set the
        wait then sleeps too, until the loop records something. cond must
        then depend on the bench's records only."""
        start = self.cycle
        clock_edge = RisingEdge(self.dut.clk)
        while not cond():
            assert self.loop.done() is False, "bench loop ended"
            left = limit - (self.cycle - start)
            assert left > 0, (
                f"timed out waiting for {what}: {self.sent} taken, {len(self.out)} given")
            if self.sleeping and not each_cycle:
                self.changed.clear()
                await First(self.changed.wait(), Timer(PERIOD_PS * left - 1, "ps"))
            await clock_edge

    async def wait_outputs(self, count, limit):
        await self.wait_for(lambda: len(self.out) >= count, limit, f"{count} outputs")


async def cycles(dut, count):
    """Returns at the count-th rising edge, as ClockCycles does when called at
    an edge, without waking at every edge on the way."""
    await Timer(PERIOD_PS * count - 1, "ps")
    await RisingEdge(dut.clk)


# ============================================================================
# Stimulus and checks
# ============================================================================
def stream(m, frames, modes=None, first=0, disc_at=()):
    """Interleaved source symbols k + 1, framed, with a mode per frame."""
    inter = ref.Interleaver(m, FILL)
    for n in range(frames * ref.FRAME_LEN):
        frame = n // ref.FRAME_LEN
        mode = modes[frame] if modes else ref.mode_word(m)
        sym = inter.push(n + 1)
        if n < first:
            continue
        yield (sym, int(n % ref.FRAME_LEN == 0), mode, int(n in disc_at))


def expected_after(m, out, first_source, modes=None):
    """Outputs must be source symbols first_source + 1 on, in order, tagged."""
    for j, (sym, start, mode, disc) in enumerate(out):
        k = first_source + j
        assert sym == k + 1, f"output {j}: symbol {sym:#x}, expected {k + 1:#x}"
        assert start == int(k % ref.FRAME_LEN == 0), f"output {j}: frame_start {start}"
        want = modes[k // ref.FRAME_LEN] if modes else ref.mode_word(m)
        assert mode == want, f"output {j}: mode {mode:#x}, expected {want:#x}"
        assert disc == int(j == 0), f"output {j}: disc {disc}"


def model_outputs(m, inputs):
    deint = ref.Deinterleaver(m)
    out = []
    for item in inputs:
        out.extend(deint.push(item[0]))
    return out


async def run_order(dut, m, frames, seed, latency=0, stalls=0.0, in_prob=0.9, out_prob=0.8,
                    modes=None):
    bench = Bench(dut, seed)
    await bench.start()
    bench.configure(latency=latency)
    bench.in_prob = in_prob
    bench.out_prob = out_prob
    if stalls:
        bench.pause_ram(stalls)
    inputs = list(stream(m, frames, modes))
    bench.feed = iter(inputs)
    want = len(inputs) - ref.delay(m)
    # The order tests end within three cycles an input, latency included
    await bench.wait_for(lambda: bench.sent == len(inputs), 6 * len(inputs) + 30_000,
                         "input accepted")
    await bench.wait_outputs(want, 200_000)
    await cycles(dut, 2_000)
    assert len(bench.out) == want, f"{len(bench.out)} outputs, expected {want}"
    expected_after(m, bench.out, 0, modes)
    assert [o[0] for o in bench.out] == model_outputs(m, inputs)
    assert not bench.events, f"unexpected events {dict(bench.events)}"
    assert int(dut.status_filled.value) == 1
    bench.checker_clean()
    return bench


# ============================================================================
# Ordering
# ============================================================================
@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def order_m1(dut):
    """M = 1 with input gaps, output backpressure and DRAM stalls."""
    await run_order(dut, 1, 3, seed=11, stalls=0.3)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def order_m2(dut):
    """M = 2 with DRAM stalls."""
    await run_order(dut, 2, 3, seed=12, stalls=0.3)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def order_m3_latency_1000(dut):
    """M = 3 with a fixed 1,000-cycle DRAM latency."""
    await run_order(dut, 3, 4, seed=13, latency=1000)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def order_m52_latency_250(dut):
    """M = 52 with a fixed 250-cycle latency and a long output stall."""
    bench = Bench(dut, 14)
    await bench.start()
    m = 52
    bench.configure(latency=250)
    bench.in_prob = 0.95
    inputs = list(stream(m, 39))
    bench.feed = iter(inputs)
    want = len(inputs) - ref.delay(m)
    await bench.wait_outputs(500, 40 * len(inputs))
    bench.out_prob = 0.0
    await cycles(dut, 5_000)
    bench.out_prob = 0.7
    await bench.wait_for(lambda: bench.sent == len(inputs), 40 * len(inputs), "input accepted")
    await bench.wait_outputs(want, 100_000)
    await cycles(dut, 1_000)
    assert len(bench.out) == want
    expected_after(m, bench.out, 0)
    assert not bench.events, f"unexpected events {dict(bench.events)}"
    bench.checker_clean()


# ============================================================================
# Mode tags
# ============================================================================
@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def mode_tags_m2(dut):
    """Constellation and rate change every frame; each symbol keeps its frame's mode."""
    m = 2
    modes = [ref.mode_word(m, qam=1 + f % 4, rate=f % 3) for f in range(8)]
    await run_order(dut, m, 8, seed=21, modes=modes, stalls=0.2)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def modeq_overflow_m20(dut):
    """More pending mode changes than the queue holds restart the deinterleaver."""
    bench = Bench(dut, 22)
    await bench.start()
    m = 20
    bench.configure()
    modes = [ref.mode_word(m, qam=1 + f % 4, rate=f % 3) for f in range(11)]
    inputs = list(stream(m, 11, modes))
    bench.feed = iter(inputs)
    await bench.wait_for(lambda: bench.sent == len(inputs), 4 * len(inputs), "input accepted")
    await cycles(dut, 1_000)
    # Frames 1 to 8 fill the queue; the change of frame 9 overflows it.
    assert bench.events["modeq_overflow"] == 1, dict(bench.events)
    assert bench.events["restart"] == 1, dict(bench.events)
    assert not bench.out, "no symbol may leave before the branches fill"
    bench.checker_clean()


# ============================================================================
# Restarts
# ============================================================================
def segments(out):
    """Split outputs at every disc flag."""
    segs = []
    for item in out:
        if item[3] or not segs:
            segs.append([])
        segs[-1].append(item)
    return segs


def check_refill(m, seg, first_input, total_inputs, modes=None):
    """A refill starts at a frame start taken after the restart and runs in order."""
    first_source = seg[0][0] - 1
    assert first_source % ref.FRAME_LEN == 0, f"refill starts at source {first_source}"
    assert first_source >= first_input, f"refill at {first_source} before restart {first_input}"
    expected_after(m, seg, first_source, modes)
    want = total_inputs - first_source - ref.delay(m)
    assert len(seg) == want, f"refill gave {len(seg)} outputs, expected {want}"


def check_two_fills(m, out, first_input, total_inputs):
    """One fill in order from the start, then a refill after the restart."""
    segs = segments(out)
    assert len(segs) == 2, f"{len(segs)} fills"
    expected_after(m, segs[0], 0)
    check_refill(m, segs[1], first_input, total_inputs)


async def run_fault(dut, seed, m, frames, fault, settle=2_000, watch=False, **cfg):
    bench = Bench(dut, seed)
    bench.watch_axi = watch
    await bench.start()
    bench.configure(**cfg)
    bench.in_prob = 0.95
    bench.out_prob = 0.9
    inputs = list(stream(m, frames))
    bench.feed = iter(inputs)
    await bench.wait_outputs(200, 40 * len(inputs))
    mark = await fault(bench)
    await bench.wait_for(lambda: bench.sent == len(inputs), 60 * len(inputs), "input accepted")
    await cycles(dut, settle)
    bench.checker_clean()
    return bench, inputs, mark


def inject(bench, which, count):
    dut = bench.dut
    dut.err_count.value = count
    getattr(dut, which).value = 1

    async def drop():
        await RisingEdge(dut.clk)
        getattr(dut, which).value = 0

    cocotb.start_soon(drop())


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def write_slverr_retried(dut):
    """One SLVERR on a write with retries allowed: no loss, no restart."""
    m = 3

    async def fault(bench):
        inject(bench, "b_err_set", 1)
        return bench.sent

    bench, inputs, _ = await run_fault(dut, 31, m, 5, fault, wr_retries=2)
    assert bench.events["axi_wr_err"] == 1, dict(bench.events)
    assert bench.events["restart"] == 0, dict(bench.events)
    assert len(bench.out) == len(inputs) - ref.delay(m)
    expected_after(m, bench.out, 0)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def write_slverr_restart(dut):
    """An SLVERR on a write with no retries left restarts and refills cleanly."""
    m = 2

    async def fault(bench):
        inject(bench, "b_err_set", 1)
        return bench.sent

    bench, inputs, mark = await run_fault(dut, 32, m, 8, fault, wr_retries=0)
    assert bench.events["axi_wr_err"] == 1, dict(bench.events)
    assert bench.events["restart"] == 1, dict(bench.events)
    check_two_fills(m, bench.out, mark, len(inputs))


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def read_slverr_retried(dut):
    """One SLVERR on a read with a retry allowed: no erasure, no restart."""
    m = 3

    async def fault(bench):
        inject(bench, "r_err_set", 1)
        return bench.sent

    bench, inputs, _ = await run_fault(dut, 33, m, 5, fault, rd_retries=1)
    assert bench.events["axi_rd_err"] == 1, dict(bench.events)
    assert bench.events["restart"] == 0, dict(bench.events)
    assert len(bench.out) == len(inputs) - ref.delay(m)
    expected_after(m, bench.out, 0)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def read_slverr_erased(dut):
    """A read that fails with no retries left gives one burst of erased words."""
    m = 3

    async def fault(bench):
        inject(bench, "r_err_set", 1)
        return bench.sent

    bench, inputs, _ = await run_fault(dut, 34, m, 5, fault, rd_retries=0)
    assert bench.events["axi_rd_err"] == 1, dict(bench.events)
    assert bench.events["restart"] == 0, dict(bench.events)
    assert len(bench.out) == len(inputs) - ref.delay(m)
    erased = [j for j, item in enumerate(bench.out) if item[0] == 0]
    assert len(erased) == 16, f"{len(erased)} erased words"
    assert all(b - a == ref.BRANCHES for a, b in zip(erased, erased[1:])), erased
    kept = [item for j, item in enumerate(bench.out) if j not in set(erased)]
    for j, item in enumerate(bench.out):
        if j in erased:
            continue
        assert item[0] == j + 1, f"output {j}: {item[0]:#x}"
    assert len(kept) == len(bench.out) - 16


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def timeout_restart(dut):
    """A long DRAM stall times out, drains every response and refills cleanly."""
    m = 2

    async def fault(bench):
        dut = bench.dut
        bench.watch_axi = True
        dut.hold.value = 1
        await bench.wait_for(lambda: bench.events["axi_timeout"] > 0, 20_000, "timeout")
        mark = bench.sent
        await cycles(dut, 3_000)
        assert int(dut.status_idle.value) == 0
        dut.hold.value = 0
        return mark

    bench, inputs, mark = await run_fault(dut, 35, m, 9, fault, timeout=32, latency=100)
    assert bench.events["axi_timeout"] == 1, dict(bench.events)
    assert bench.events["restart"] == 1, dict(bench.events)
    check_two_fills(m, bench.out, mark, len(inputs))


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def m_change_restart(dut):
    """A new M at a frame start restarts, and that frame begins the new fill."""
    bench = Bench(dut, 36)
    await bench.start()
    bench.configure()
    bench.in_prob = 0.95
    inputs = list(stream(2, 3)) + [
        (s, f, ref.mode_word(3), d) for s, f, _, d in
        ((sym + 3 * ref.FRAME_LEN if sym != FILL else FILL, f, mo, d)
         for sym, f, mo, d in stream(3, 5))]
    bench.feed = iter(inputs)
    await bench.wait_for(lambda: bench.sent == len(inputs), 40 * len(inputs), "input accepted")
    await cycles(dut, 2_000)
    assert bench.events["restart"] == 1, dict(bench.events)
    segs = segments(bench.out)
    assert len(segs) == 2, f"{len(segs)} fills"
    expected_after(2, segs[0], 0)
    assert len(segs[0]) == 3 * ref.FRAME_LEN - ref.delay(2)
    check_refill(3, segs[1], 3 * ref.FRAME_LEN, len(inputs))
    bench.checker_clean()


# ============================================================================
# Restart or stop in the cycle of an address load
# ============================================================================
ST_DRAIN = 4
TRIES_W = 4                # the tries field ends each queued burst


def load_ready(dut, side):
    """The burst selected on this side is settled and its address channel is
    free, so the address is loaded in this cycle unless the unit leaves."""
    if side == "aw":
        unit = dut.u_dut.u_wr
        selected = int(unit.sel_held.value) and int(unit.sel_settled.value)
        free = not int(dut.m_awvalid.value) or int(dut.m_awready.value)
    else:
        unit = dut.u_dut.u_rd
        selected = int(unit.sel_valid.value) and int(unit.sel_settled.value)
        free = not int(dut.m_arvalid.value) or int(dut.m_arready.value)
    return bool(int(dut.u_dut.active.value) and selected and free)


def take_now(dut, side):
    """A burst is selected on this side in this cycle, so its address is
    loaded two cycles later."""
    unit = dut.u_dut.u_wr if side == "aw" else dut.u_dut.u_rd
    return bool(int(unit.sel_take_new.value) or int(unit.sel_take_retry.value))


def watch_drain(bench):
    """Logs and keeps every address that the master raises while draining. An
    address counts as new unless its valid was high and not taken in the
    cycle before."""
    dut = bench.dut
    raised = []

    async def run():
        held = {"aw": False, "ar": False}
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            draining = int(dut.u_dut.state.value) == ST_DRAIN
            for side in ("aw", "ar"):
                valid = int(getattr(dut, f"m_{side}valid").value)
                ready = int(getattr(dut, f"m_{side}ready").value)
                if draining and valid and not held[side]:
                    addr = int(getattr(dut, f"m_{side}addr").value)
                    dut._log.error("cycle %d: %sVALID raised in the drain, address %#010x",
                                   bench.cycle, side.upper(), addr)
                    raised.append((bench.cycle, side, addr))
                held[side] = bool(valid and not ready)

    cocotb.start_soon(run())
    return raised


async def fail_last_write_at_load(bench, side, retries, limit=20_000):
    """Fails every attempt of one write burst and holds the response of its
    last attempt until a cycle in which the side's next address would be
    loaded, then lets it through. Returns that cycle."""
    dut = bench.dut
    wr = dut.u_dut.u_wr
    target = None
    start = bench.cycle
    while True:
        await FallingEdge(dut.clk)
        assert bench.cycle - start < limit, f"no {side} load beside the last write response"
        head = int(wr.b_head.value) if int(wr.bq_valid.value) else None
        offered = int(dut.s_axi_bvalid.value)
        if target is None and head is not None and offered and head % (1 << TRIES_W) == 0:
            target = head >> TRIES_W
        if head is None or head >> TRIES_W != target:
            dut.b_err_force.value = 0
            dut.b_hold.value = 0
            continue
        dut.b_err_force.value = 1
        last = head % (1 << TRIES_W) == retries
        placed = last and offered and load_ready(dut, side)
        dut.b_hold.value = int(last and not placed)
        if placed:
            cycle = bench.cycle
            await RisingEdge(dut.clk)
            dut.b_err_force.value = 0
            return cycle


async def time_out_at_load(bench, side, ticks=2, limit=20_000):
    """Sets the timeout in the cycle in which a burst is selected, while the
    oldest burst of a direction is older than the limit, so that the timeout
    restarts the unit in the cycle of that burst's load. Returns that cycle."""
    dut = bench.dut
    ages = (dut.u_dut.u_watch.u_wr_age, dut.u_dut.u_watch.u_rd_age)
    counts = (dut.u_dut.u_wr.outstanding, dut.u_dut.u_rd.outstanding)
    start = bench.cycle
    while True:
        await FallingEdge(dut.clk)
        assert bench.cycle - start < limit, f"no {side} selection beside an old burst"
        # With the timeout off the head margin is the age of the oldest burst
        old = any(int(count.value) and int(age.head_margin.value) >= ticks + 2
                  for age, count in zip(ages, counts))
        if int(dut.u_dut.active.value) and old and take_now(dut, side):
            break
    dut.timeout.value = ticks
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.u_dut.timeout_fire.value), "the timeout did not fire two cycles later"
    assert load_ready(dut, side), f"no {side} load in the cycle of the timeout"
    cycle = bench.cycle

    # Off again, so that the refill through the slow DRAM does not time out
    dut.timeout.value = 0
    return cycle


async def stop_at_load(bench, side, limit=20_000):
    """Clears the enable in a cycle in which the side's next address would be
    loaded. Returns that cycle."""
    dut = bench.dut
    start = bench.cycle
    while True:
        await FallingEdge(dut.clk)
        assert bench.cycle - start < limit, f"no {side} load"
        if load_ready(dut, side):
            dut.rx_enable.value = 0
            return bench.cycle


async def run_at_load(dut, seed, side, place, restarts, resume=None, **cfg):
    """Places a restart or a stop beside a load on one side with place, then
    checks that no address was raised in the drain and that the unit refills.
    resume, where given, brings the unit back after a stop and returns the
    input count from which the refill may start."""
    m = 2
    found = {}

    async def fault(bench):
        found["raised"] = watch_drain(bench)
        found["cycle"] = await place(bench, side)
        dut._log.info("%s load beside the decision in cycle %d", side.upper(), found["cycle"])
        return await resume(bench) if resume else bench.sent

    bench, inputs, mark = await run_fault(dut, seed, m, 8, fault, watch=True, **cfg)
    assert not found["raised"], f"addresses raised in the drain: {found['raised']}"
    assert bench.events["restart"] == restarts, dict(bench.events)
    check_two_fills(m, bench.out, mark, len(inputs))
    return bench


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def write_error_last_at_aw_load(dut):
    """The third failed attempt of a write burst restarts the unit in a cycle
    in which the next write address is settled. No address is raised after
    that response."""
    bench = await run_at_load(
        dut, 71, "aw", lambda bench, side: fail_last_write_at_load(bench, side, 2), 1,
        wr_retries=2, latency=20)
    assert bench.events["axi_wr_err"] == 3, dict(bench.events)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def write_error_last_at_ar_load(dut):
    """As write_error_last_at_aw_load, in a cycle in which the next read
    address is settled."""
    bench = await run_at_load(
        dut, 72, "ar", lambda bench, side: fail_last_write_at_load(bench, side, 2), 1,
        wr_retries=2, latency=20)
    assert bench.events["axi_wr_err"] == 3, dict(bench.events)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def timeout_at_aw_load(dut):
    """A timeout restarts the unit in the cycle in which a write address is
    settled. No address is raised after it."""
    bench = await run_at_load(dut, 73, "aw", time_out_at_load, 1, latency=200)
    assert bench.events["axi_timeout"] == 1, dict(bench.events)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def timeout_at_ar_load(dut):
    """As timeout_at_aw_load, with a read address settled."""
    bench = await run_at_load(dut, 74, "ar", time_out_at_load, 1, latency=200)
    assert bench.events["axi_timeout"] == 1, dict(bench.events)


async def resume_after_stop(bench):
    """Waits for idle after a stop and sets the enable again. Returns the
    input count at the new enable."""
    dut = bench.dut
    await bench.wait_for(lambda: int(dut.idle.value) == 1, 20_000, "idle", each_cycle=True)
    await RisingEdge(dut.clk)
    mark = bench.sent
    dut.rx_enable.value = 1
    return mark


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def stop_at_aw_load(dut):
    """The enable is cleared in a cycle in which a write address is settled.
    No address is raised after it."""
    await run_at_load(dut, 75, "aw", stop_at_load, 0, resume_after_stop, latency=20)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def stop_at_ar_load(dut):
    """As stop_at_aw_load, with a read address settled."""
    await run_at_load(dut, 76, "ar", stop_at_load, 0, resume_after_stop, latency=20)


# ============================================================================
# Enable and reset
# ============================================================================
@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def enable_cleared_drains(dut):
    """Enable cleared mid-traffic completes every burst, then reports idle
    while it takes and drops every symbol offered."""
    m = 2

    async def fault(bench):
        dut = bench.dut
        await ClockCycles(dut.clk, 50)
        dut.rx_enable.value = 0
        await bench.wait_for(lambda: int(dut.idle.value) == 1, 20_000, "idle", each_cycle=True)
        assert int(dut.status_idle.value) == 1
        assert bench.open_wr == 0 and bench.open_rd == 0, (bench.open_wr, bench.open_rd)
        for _ in range(500):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert not int(dut.m_awvalid.value) and not int(dut.m_arvalid.value)
            assert not int(dut.m_wvalid.value)
            assert int(dut.in_ready.value), "a stopped unit must take and drop its input"
        await RisingEdge(dut.clk)
        mark = bench.sent
        dut.rx_enable.value = 1
        return mark

    bench, inputs, mark = await run_fault(dut, 41, m, 8, fault, watch=True, latency=200)
    assert bench.events["restart"] == 0, dict(bench.events)
    check_two_fills(m, bench.out, mark, len(inputs))


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def reset_mid_traffic(dut):
    """Reset under traffic, then a frame start in the first cycle after it."""
    bench = Bench(dut, 42)
    await bench.start()
    m = 2
    bench.configure(latency=100)
    bench.in_prob = 0.95
    inputs = list(stream(m, 8))
    bench.feed = iter(inputs)
    await bench.wait_outputs(300, 200_000)
    bench.watch_axi = True
    await RisingEdge(dut.clk)

    # Resume the stream at the next frame start. It is presented during reset
    # and so is on the input in the first cycle after it.
    resume = (bench.sent // ref.FRAME_LEN + 1) * ref.FRAME_LEN
    bench.feed = iter(inputs[resume:])
    bench.pending = next(bench.feed)
    bench.sent = resume
    before = len(bench.out)
    await bench.reset(cycles=5)
    await bench.wait_for(lambda: bench.sent == len(inputs), 60 * len(inputs), "input accepted")
    await cycles(dut, 2_000)
    expected_after(m, bench.out[:before], 0)
    check_refill(m, bench.out[before:], resume, len(inputs))
    bench.checker_clean()


# ============================================================================
# Transaction age and the drain limit
# ============================================================================
@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def timeout_oldest_age(dut):
    """A DRAM that answers one write every 200 cycles times out once a write
    waits longer than the limit, though responses never pause that long."""
    bench = Bench(dut, 41)
    await bench.start()
    m = 3
    bench.configure(timeout=16)
    bench.in_prob = 0.95

    def slow():
        cycle = 0
        while True:
            yield cycle % 200 != 0
            cycle += 1

    bench.ram.write_if.b_channel.set_pause_generator(slow())
    bench.feed = iter(list(stream(m, 4)))
    await bench.wait_for(lambda: bench.events["axi_timeout"] > 0, 150_000, "timeout")
    assert bench.events["restart"] >= 1, dict(bench.events)
    await cycles(dut, 5_000)
    assert bench.events["axi_hung"] == 0, dict(bench.events)
    assert int(dut.status_hung.value) == 0
    segs = segments(bench.out)
    if segs:
        expected_after(m, segs[0], 0)
    bench.checker_clean()


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def dram_never_answers(dut):
    """A DRAM that stops answering times out, the drain is abandoned after 16
    timeouts, the unit reports hung and stays so until reset. A reset and a
    new enable then give a new fill in order."""
    bench = Bench(dut, 42)
    await bench.start()
    m = 3
    timeout = 8
    bench.configure(timeout=timeout)
    bench.in_prob = 0.95
    bench.feed = iter(list(stream(m, 4)))
    await bench.wait_for(lambda: bench.sent > 3_000, 100_000, "DRAM traffic")
    dut.hold.value = 1
    await bench.wait_for(lambda: bench.events["axi_timeout"] > 0, 20 * 16 * timeout, "timeout")
    start = bench.cycle
    await bench.wait_for(lambda: bench.events["axi_hung"] > 0, 20 * 16 * 16 * timeout, "hung")
    waited = bench.cycle - start
    # The drain lasts 16 timeouts, give or take one tick
    assert 16 * 16 * (timeout - 1) <= waited <= 16 * 16 * timeout + 64, f"drain took {waited}"
    assert bench.events["axi_timeout"] == 1 and bench.events["restart"] == 1, dict(bench.events)
    for _ in range(2_000):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.status_hung.value) == 1
        assert int(dut.status_idle.value) == 0
        assert int(dut.in_ready.value) == 0
    assert bench.events["axi_hung"] == 1, dict(bench.events)
    await RisingEdge(dut.clk)
    bench.checker_clean()
    # Enable stays clear through the reset, so that the unit rests in idle
    dut.hold.value = 0
    dut.rx_enable.value = 0
    bench.feed = iter(())
    bench.pending = None
    await bench.reset()
    await ClockCycles(dut.clk, 2)
    assert int(dut.status_hung.value) == 0
    assert int(dut.status_idle.value) == 1

    # Software's recovery: enable set again after the reset, and a new fill
    bench.events.clear()
    bench.configure(timeout=timeout)
    done = len(bench.out)
    inputs = list(stream(m, 3))
    sent = bench.sent
    bench.feed = iter(inputs)
    await bench.wait_for(lambda: bench.sent == sent + len(inputs), 40 * len(inputs), "refill")
    want = len(inputs) - ref.delay(m)
    await bench.wait_outputs(done + want, 20_000)
    await cycles(dut, 500)
    assert len(bench.out) == done + want, f"{len(bench.out) - done} outputs, expected {want}"
    expected_after(m, bench.out[done:], 0)
    assert not bench.events, dict(bench.events)
    bench.checker_clean()


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def m_from_frame_mode(dut):
    """M comes from the mode word of each frame, never from the mode register:
    frames tagged M = 3 are deinterleaved at M = 3 while the register says 5,
    a register change alone restarts nothing, and a frame tagged M = 2 (with
    its constellation changed too) restarts the deinterleaver and begins the
    new fill."""
    bench = Bench(dut, 43)
    await bench.start()
    m = 3
    bench.configure()
    dut.cfg_m.value = 5
    bench.in_prob = 0.9
    bench.out_prob = 0.8
    inputs = list(stream(m, 4))
    bench.feed = iter(inputs)
    want = len(inputs) - ref.delay(m)
    await bench.wait_for(lambda: bench.sent == len(inputs), 40 * len(inputs) + 200_000,
                         "input accepted")
    await bench.wait_outputs(want, 200_000)
    await cycles(dut, 500)
    assert len(bench.out) == want, f"{len(bench.out)} outputs, expected {want}"
    expected_after(m, bench.out, 0)
    assert not bench.events, f"unexpected events {dict(bench.events)}"

    # Register change alone, then a frame of M = 3 and two of M = 2
    dut.cfg_m.value = 4
    tag = ref.mode_word(2, qam=4)
    more = list(stream(m, 5, first=4 * ref.FRAME_LEN))
    more += [(s + 5 * ref.FRAME_LEN if s != FILL else FILL, f, tag, d)
             for s, f, _, d in stream(2, 2)]
    sent = bench.sent
    bench.feed = iter(more)
    await bench.wait_for(lambda: bench.sent == sent + len(more), 40 * len(more) + 200_000,
                         "second input accepted")
    await cycles(dut, 2_000)
    assert bench.events["restart"] == 1, dict(bench.events)
    segs = segments(bench.out)
    assert len(segs) == 2, f"{len(segs)} fills"
    assert len(segs[0]) == 5 * ref.FRAME_LEN - ref.delay(m), f"{len(segs[0])} outputs at M = 3"
    check_refill(2, segs[1], 5 * ref.FRAME_LEN, 7 * ref.FRAME_LEN, modes=[tag] * 7)
    bench.checker_clean()


# ============================================================================
# Rate at small M with a long DRAM latency
# ============================================================================
FRAME_CYCLES = 336_000     # PN420 frame at 80 cycles per symbol
READOUT_CYCLES = 3_780     # the equalizer's final readout, one carrier per cycle
RATE_GAP = 60_000          # idle cycles between the frames of the burst phase


async def run_rate(dut, m, seed, latency=1_000, burst_frames=2):
    """Frames back to back until two frames past the fill, then single frames
    offered one symbol per cycle after an idle gap, as the equalizer's final
    readout delivers them. Order is checked over the whole stream."""
    bench = Bench(dut, seed)
    await bench.start()
    bench.configure(latency=latency)
    bench.in_prob = 1.0
    bench.out_prob = 1.0
    fill_frames = -(-ref.delay(m) // ref.FRAME_LEN)
    steady_frames = fill_frames + 2
    inputs = list(stream(m, steady_frames + burst_frames))
    per_frame = ref.FRAME_LEN

    # Back to back
    bench.accept_cycles = []
    bench.feed = iter(inputs[:steady_frames * per_frame])
    await bench.wait_for(lambda: bench.sent == steady_frames * per_frame,
                         40 * len(inputs) + 200_000, "back-to-back input")
    filled = bench.accept_cycles[ref.delay(m):]
    steady = (filled[-1] - filled[0]) / (len(filled) - 1)

    # One frame per burst
    bursts = []
    for f in range(burst_frames):
        await ClockCycles(dut.clk, 64)
        await bench.nap(RATE_GAP)
        first = (steady_frames + f) * per_frame
        bench.accept_cycles = []
        start = bench.cycle
        bench.feed = iter(inputs[first:first + per_frame])
        await bench.wait_for(lambda: bench.sent == first + per_frame, FRAME_CYCLES, "frame burst")
        bursts.append(bench.accept_cycles[-1] - start + 1)

    want = len(inputs) - ref.delay(m)
    await bench.wait_outputs(want, 200_000)
    await cycles(dut, 500)
    assert len(bench.out) == want, f"{len(bench.out)} outputs, expected {want}"
    expected_after(m, bench.out, 0)
    assert not bench.events, f"unexpected events {dict(bench.events)}"
    bench.checker_clean()

    worst = max(bursts)
    dut._log.info("rate M = %d, latency %d: %.2f cycles per symbol back to back, "
                  "frame bursts of %s cycles, %d over the %d-cycle readout",
                  m, latency, steady, bursts, worst - READOUT_CYCLES, READOUT_CYCLES)
    # The requirement's figure: every frame is taken within the frame time
    assert steady * per_frame <= FRAME_CYCLES, f"{steady:.2f} cycles per symbol"
    assert worst <= FRAME_CYCLES, f"frame burst took {worst} cycles"
    return steady, worst


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def rate_m1_latency_1000(dut):
    """M = 1 with a fixed 1,000-cycle DRAM latency, rate measured."""
    await run_rate(dut, 1, 51)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def rate_m2_latency_1000(dut):
    """M = 2 with a fixed 1,000-cycle DRAM latency, rate measured."""
    await run_rate(dut, 2, 52)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def rate_m3_latency_1000(dut):
    """M = 3 with a fixed 1,000-cycle DRAM latency, rate measured."""
    await run_rate(dut, 3, 53)


# ============================================================================
# Age of each transaction against the timeout
# ============================================================================
@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def timeout_write_old_reads_return(dut):
    """Write responses stop while read bursts keep returning. The oldest write
    times out on its own age, within the bounds of the timeout, then the
    drain ends and the refill runs in order."""
    m = 3
    timeout = 40
    bench = Bench(dut, 61)
    bench.watch_axi = True
    await bench.start()
    bench.configure(timeout=timeout, latency=100)
    bench.in_prob = 0.95
    inputs = list(stream(m, 8))
    bench.feed = iter(inputs)
    await bench.wait_outputs(500, 200_000)

    stopped = [True]

    def b_pause():
        while True:
            yield stopped[0]

    bench.ram.write_if.b_channel.set_pause_generator(b_pause())
    reads_before = bench.r_taken
    await bench.wait_for(lambda: bench.events["axi_timeout"] > 0, 40 * 16 * timeout, "timeout")
    fired = bench.cycle
    reads_during = bench.r_taken - reads_before
    assert bench.aw_issued, "no write open at the timeout"
    age = fired - bench.aw_issued[0]
    mark = bench.sent
    assert 16 * (timeout - 1) + 2 <= age <= 16 * timeout + 1, f"timed out at age {age}"
    assert reads_during > 0, "no read burst returned while the write waited"
    stopped[0] = False

    await bench.wait_for(lambda: bench.sent == len(inputs), 60 * len(inputs), "input accepted")
    await cycles(dut, 2_000)
    assert bench.events["axi_timeout"] == 1, dict(bench.events)
    assert bench.events["restart"] == 1, dict(bench.events)
    assert bench.events["axi_hung"] == 0, dict(bench.events)
    check_two_fills(m, bench.out, mark, len(inputs))
    bench.checker_clean()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def timeout_set_with_old_bursts(dut):
    """Bursts issued with the timeout off stay open for more than 2^17 ticks,
    the span of the tick count. A timeout set then fires at once, because the
    age of the oldest burst is kept exactly. A timeout lowered below the age
    of bursts in flight fires too, and one set to 0 fires nothing."""
    m = 3
    bench = Bench(dut, 62)
    await bench.start()
    bench.configure(timeout=0, latency=20)
    bench.in_prob = 1.0
    dut.hold.value = 1
    bench.feed = iter(list(stream(m, 1))[:1_040])
    await bench.wait_for(lambda: bench.sent == 1_040, 20_000, "input accepted")
    await cycles(dut, 200)
    assert not bench.events, dict(bench.events)

    # Past the wrap of the tick count, ten ticks more
    await bench.nap(16 * ((1 << 17) + 10))
    assert not bench.events, dict(bench.events)
    dut.timeout.value = 100
    start = bench.cycle
    await bench.wait_for(lambda: bench.events["axi_timeout"] > 0, 16 * 100, "timeout")
    waited = bench.cycle - start
    assert waited <= 4, f"timeout fired {waited} cycles after it was set"
    assert bench.events["restart"] == 1, dict(bench.events)
    dut.hold.value = 0
    await cycles(dut, 3_000)

    # Lowered below the age of bursts in flight, then off
    bench.events.clear()
    dut.timeout.value = 1_000
    dut.hold.value = 1
    bench.feed = iter(list(stream(m, 1))[:1_040])
    await bench.wait_for(lambda: bench.sent == 2 * 1_040, 20_000, "input accepted")
    await cycles(dut, 16 * 200)
    assert not bench.events, dict(bench.events)
    dut.timeout.value = 150
    await bench.wait_for(lambda: bench.events["axi_timeout"] > 0, 8, "timeout")
    dut.timeout.value = 0
    await cycles(dut, 16 * 300)
    assert bench.events["axi_timeout"] == 1, dict(bench.events)
    assert bench.events["axi_hung"] == 0, dict(bench.events)
    dut.hold.value = 0
    await cycles(dut, 2_000)
    assert int(dut.status_hung.value) == 0
    bench.checker_clean()

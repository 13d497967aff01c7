# ============================================================================
# test_tdi.py : time deinterleaver against the reference interleaver pair
# ============================================================================

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import AxiBus, AxiRam

import tdi_ref as ref

FILL = 0xFFFFFFFF          # interleaver contents before the source starts
RAM_SIZE = 1 << 22
DRAM_BASE = 0x00010        # 64 KB, in units of 4 KB
EVENTS = ("modeq_overflow", "restart", "axi_timeout", "axi_rd_err", "axi_wr_err")


# ============================================================================
# Bench
# ============================================================================
class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ram = AxiRam(AxiBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n,
                          reset_active_level=False, size=RAM_SIZE)
        self.events = collections.Counter()
        self.out = []
        self.feed = iter(())
        self.pending = None
        self.sent = 0
        self.cycle = 0
        self.in_prob = 1.0
        self.out_prob = 1.0
        self.watch_axi = False
        self.open_wr = 0
        self.open_rd = 0
        self.in_reset = False
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())

    def pause_ram(self, prob):
        """Random stalls on every channel of the DRAM model."""
        rng = random.Random(self.rng.random())

        def gen():
            while True:
                yield rng.random() < prob

        for chan in (self.ram.write_if.aw_channel, self.ram.write_if.w_channel,
                     self.ram.write_if.b_channel, self.ram.read_if.ar_channel,
                     self.ram.read_if.r_channel):
            chan.set_pause_generator(gen())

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
                     "b_err_set", "r_err_set", "err_count", "out_ready", "rx_enable",
                     "timeout", "wr_retries", "rd_retries", "latency", "dram_base"):
            getattr(dut, name).value = 0

    async def start(self):
        self.idle_inputs()
        await self.reset()
        cocotb.start_soon(self._loop())

    async def _loop(self):
        dut = self.dut
        while True:
            if self.pending is None and self.rng.random() < self.in_prob:
                self.pending = next(self.feed, None)
            if self.pending is not None:
                sym, start, mode, disc = self.pending
                dut.in_valid.value = 1
                dut.in_sym.value = sym
                dut.in_frame_start.value = start
                dut.in_mode.value = mode
                dut.in_disc.value = disc
            else:
                dut.in_valid.value = 0
            dut.out_ready.value = int(self.rng.random() < self.out_prob)
            await ReadOnly()
            if self.in_reset or not int(dut.rst_n.value):
                self._check_reset_outputs()
            else:
                self._sample()
            await RisingEdge(dut.clk)
            self.cycle += 1

    def _check_reset_outputs(self):
        dut = self.dut
        for name in ("in_ready", "out_valid", "m_awvalid", "m_wvalid", "m_bready",
                     "m_arvalid", "m_rready"):
            assert int(getattr(dut, name).value) == 0, f"{name} high during reset"
        self.open_wr = self.open_rd = 0

    def _sample(self):
        dut = self.dut
        if self.pending is not None and int(dut.in_ready.value):
            self.sent += 1
            self.pending = None
        if int(dut.out_valid.value) and int(dut.out_ready.value):
            self.out.append((int(dut.out_sym.value), int(dut.out_frame_start.value),
                             int(dut.out_mode.value), int(dut.out_disc.value)))
        evt = int(dut.evt.value)
        if evt:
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

    async def wait_for(self, cond, limit, what):
        start = self.cycle
        while not cond():
            assert self.cycle - start < limit, f"timed out waiting for {what}"
            await RisingEdge(self.dut.clk)

    async def wait_outputs(self, count, limit):
        await self.wait_for(lambda: len(self.out) >= count, limit, f"{count} outputs")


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
    await bench.wait_for(lambda: bench.sent == len(inputs), 40 * len(inputs) + 200_000,
                         "input accepted")
    await bench.wait_outputs(want, 200_000)
    await ClockCycles(dut.clk, 2_000)
    assert len(bench.out) == want, f"{len(bench.out)} outputs, expected {want}"
    expected_after(m, bench.out, 0, modes)
    assert [o[0] for o in bench.out] == model_outputs(m, inputs)
    assert not bench.events, f"unexpected events {dict(bench.events)}"
    assert int(dut.status_filled.value) == 1
    return bench


# ============================================================================
# Ordering
# ============================================================================
@cocotb.test()
async def order_m1(dut):
    """M = 1 with input gaps, output backpressure and DRAM stalls."""
    await run_order(dut, 1, 3, seed=11, stalls=0.3)


@cocotb.test()
async def order_m2(dut):
    """M = 2 with DRAM stalls."""
    await run_order(dut, 2, 3, seed=12, stalls=0.3)


@cocotb.test()
async def order_m3_latency_1000(dut):
    """M = 3 with a fixed 1,000-cycle DRAM latency."""
    await run_order(dut, 3, 4, seed=13, latency=1000)

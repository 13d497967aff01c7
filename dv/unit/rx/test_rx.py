# ============================================================================
# test_rx.py : front end and acquisition from tuner samples
# ============================================================================

import os
import pathlib
import sys

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

# Stimulus and model helpers of the front end and acquisition suites
sys.path[:0] = [str(pathlib.Path(__file__).parent.parent / "acq"),
                str(pathlib.Path(__file__).resolve().parents[2] / "model")]

import dtmb_stim  # noqa: E402
import rx_stim  # noqa: E402
from dld_model.frontend import rrc_coefs  # noqa: E402

CLK_PS = 1654
TBL_HDR = 1
TBL_RRC = 2
THRESH = 0x4000              # reset value of SEARCH_THRESH
CARRIER_KP = 4               # reset values of the carrier loop shifts
CARRIER_KI = 8
MEDIUM_FRAMES = 1
TAPS = 65
TARGET = 1200
AGC_SHIFT = 8
TIMING_KP = 6               # reset values of the timing loop shifts
TIMING_KI = 10


def signed(value, bits):
    return value - (1 << bits) if value & (1 << (bits - 1)) else value


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.events = {"sync_found": [], "sync_lost": [], "overflow": 0, "frame_start": 0}
        self.headers = []        # (ring sample count, lost) of every header written
        self.integrators = []    # (tuner sample, integrator / 2^12) at every window end
        self.holds = []          # tuner sample at every rise of the burst hold

    async def table(self, sel, addr, data):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.tbl_req.value = (1 << 47) | (1 << 46) | (sel << 42) | (addr << 32) | data
        await FallingEdge(dut.clk)
        dut.tbl_req.value = 0

    async def start(self, adc_ps, hdr_auto=False, mode=0, target=TARGET, agc_shift=AGC_SHIFT):
        dut = self.dut
        # Both clocks toggle in the simulator interface, because a Python clock
        # wakes the interpreter at every edge
        Clock(dut.clk, CLK_PS, unit="ps", impl="gpi").start()
        Clock(dut.adc_clk, adc_ps, unit="ps", impl="gpi").start()
        dut.rst_n.value = 0
        dut.adc_rst_n.value = 0
        dut.cfg_rx.value = 0
        dut.cfg_fe.value = (target << 12) | (agc_shift << 8) | TAPS
        dut.cfg_acq.value = ((THRESH << 28) | (2 << 24) | (3 << 20) | (CARRIER_KP << 16)
                             | (CARRIER_KI << 12) | (MEDIUM_FRAMES << 8) | (TIMING_KP << 4) | TIMING_KI)
        dut.tbl_req.value = 0
        dut.player_load.value = 0
        dut.player_run.value = 0
        dut.player_count.value = 0
        await ClockCycles(dut.adc_clk, 3)
        dut.rst_n.value = 1
        dut.adc_rst_n.value = 1
        await ClockCycles(dut.clk, 10)
        for n, c in enumerate(rrc_coefs(TAPS)):
            await self.table(TBL_RRC, n, c & 0xFFFF)
        for m in range(3):
            for w, word in enumerate(dtmb_stim.table_words(m)):
                await self.table(TBL_HDR, m * 64 + w, word)
        dut.cfg_rx.value = (1 << 21) | (int(hdr_auto) << 19) | (mode << 17)
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        held = 0
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.monitor_hit.value):
                await RisingEdge(dut.monitor_hit)
                await FallingEdge(dut.clk)
            evt = int(dut.acq_ctrl_evt.value)
            sent = int(dut.player_sent.value)
            hold = int(dut.u_acq.burst_hold.value)
            if hold and not held:
                self.holds.append(sent)
            held = hold
            if evt & 1:
                self.events["sync_found"].append(sent)
            if evt & 2:
                self.events["sync_lost"].append(sent)
            if evt & 16:
                self.events["frame_start"] += 1
            if int(dut.fe_ctrl_evt.value) & 2:
                self.events["overflow"] += 1
            if int(dut.u_acq.window_tick.value):
                timing = dut.u_acq.u_timing
                self.integrators.append((sent, timing.integ.value.to_signed() >> 12))
                cocotb.log.info(f"window end at sample {sent}: frame error sum "
                                f"{timing.frame_error.value.to_signed()} of magnitude sum "
                                f"{int(timing.frame_magnitude.value)}, integrator / 2^12 "
                                f"{timing.integ.value.to_signed() >> 12}, AGC gain "
                                f"{int(dut.u_frontend.fe_ctrl_agc_gain.value)}")
            if int(dut.acq_ring_valid.value):
                tag = int(dut.acq_ring_data.value)
                if (tag >> 19) & 1:
                    self.headers.append((int(dut.ring_count.value), tag & 1))

    async def play(self, i, q):
        dut = self.dut
        # The player opens the file relative to the working folder, so the
        # load runs from the build folder and the folder is restored at once.
        build = os.environ.get("DLD_BUILD", ".")
        rx_stim.write_hex(os.path.join(build, "rx_samples.hex"), i, q)
        cwd = os.getcwd()
        os.chdir(build)
        dut.player_load.value = 1
        await Timer(1, "ns")
        os.chdir(cwd)
        dut.player_count.value = len(i)
        dut.player_run.value = 1
        # Timers from a falling edge, because ClockCycles wakes Python at every
        # edge. Every core register has settled at a falling edge.
        await FallingEdge(dut.clk)
        while int(dut.player_sent.value) < len(i):
            await Timer(20000 * CLK_PS, "ps")
        await Timer(2000 * CLK_PS, "ps")

    def status(self):
        v = int(self.dut.acq_ctrl_status.value)
        return {"signal": (v >> 29) & 1, "frame_sync": (v >> 28) & 1, "carrier": (v >> 27) & 1,
                "timing": (v >> 26) & 1, "mode": (v >> 24) & 3, "freq": signed(v & 0xFFFFFF, 24)}


async def run_rx(dut, ppm, offset_hz, frames, seed, start=700):
    rng = np.random.default_rng(seed)
    sym = rx_stim.symbols(0, frames, start, rng)
    i, q = rx_stim.tuner_samples(sym, ppm, offset_hz, 25, 600, rng)
    adc_ps = 2 * int(round(10 * CLK_PS * (1 - ppm * 1e-6)))
    bench = Bench(dut)
    await bench.start(adc_ps)
    await bench.play(i, q)
    st = bench.status()
    found = bench.events["sync_found"]
    frames_to_lock = (found[0] / 4 + start) / 4200 if found else None
    est = st["freq"] * 2 * dtmb_stim.SYMBOL_RATE / (1 << 24)
    cocotb.log.info(f"ppm {ppm} offset {offset_hz:.0f} Hz: frames to lock {frames_to_lock}, status {st}, "
                    f"NCO {est:.0f} Hz, events {bench.events}")
    # The step on the port carries the proportional term, which follows the
    # detector's self-noise, so the loop's frequency is read from its integrator.
    integ = dut.u_acq.u_timing.integ.value.to_signed()
    step = integ / 2 ** (TIMING_KI + 2)
    cocotb.log.info(f"timing step from the integrator {step:.0f}, expected {ppm * 1e-6 * (1 << 25):.0f}")
    return bench, st, est, step


def checker_clean(dut):
    failures = (int(dut.u_frontend.u_frontend_checker.failures.value)
                + int(dut.u_frontend.u_cdc.u_cdc_checker.failures.value)
                + int(dut.u_acq.u_acq_checker.failures.value)
                + int(dut.u_acq.u_sync.u_path.u_path_checker.failures.value)
                + int(dut.u_acq.u_corr.u_corr_checker.failures.value))
    assert failures == 0, f"{failures} bound assertion failures"


def check_step(step, ppm):
    expected = ppm * 1e-6 * (1 << 25)
    assert abs(step - expected) < 0.25 * abs(expected), f"timing step {step:.0f}, expected {expected:.0f}"


@cocotb.test()
async def lock_100ppm_fast_plus_150khz(dut):
    """PN420 frames, RRC at 4 samples per symbol, 25 dB, +150 kHz and a tuner
    100 ppm fast: no FIFO overflow, frame sync and carrier lock reached and
    held, the carrier within 200 Hz after the medium and fine stages, timing
    lock reached with the loop's frequency within 25% of the clock offset,
    and the burst hold never raised."""
    bench, st, est, step = await run_rx(dut, 100, 150e3, 9, 1)
    assert bench.events["overflow"] == 0, "FIFO overflow at 100 ppm fast"
    assert bench.events["sync_found"], "no frame sync"
    assert not bench.events["sync_lost"], "sync lost"
    assert st["frame_sync"] and st["carrier"], st
    assert abs(est - 150e3) < 200, f"NCO at {est:.0f} Hz"
    assert st["timing"], "no timing lock"
    assert not bench.holds, f"burst hold raised without a burst at tuner samples {bench.holds[:5]}"
    check_step(step, 100)
    checker_clean(dut)


@cocotb.test()
async def lock_100ppm_slow_minus_150khz(dut):
    """As above with -150 kHz and a tuner 100 ppm slow."""
    bench, st, est, step = await run_rx(dut, -100, -150e3, 9, 2)
    assert bench.events["overflow"] == 0
    assert bench.events["sync_found"], "no frame sync"
    assert not bench.events["sync_lost"], "sync lost"
    assert st["frame_sync"] and st["carrier"], st
    assert abs(est + 150e3) < 200, f"NCO at {est:.0f} Hz"
    assert st["timing"], "no timing lock"
    assert not bench.holds, f"burst hold raised without a burst at tuner samples {bench.holds[:5]}"
    check_step(step, -100)
    checker_clean(dut)


@cocotb.test()
async def no_hold_after_headers(dut):
    """PN420 at 0 Hz and 25 dB with the header 3 dB above a Gaussian body, as
    the multi-carrier signal arrives, and the AGC of the top-level streams.
    The header lies above the hold's ratio, yet the hold never rises, and
    the fine carrier stage runs to carrier lock."""
    start, frames = 700, 9
    rng = np.random.default_rng(4)
    sym = rx_stim.symbols(0, frames, start, rng, gaussian_body=True)
    i, q = rx_stim.tuner_samples(sym, 0, 0.0, 25, 500, rng)
    bench = Bench(dut)
    await bench.start(2 * 10 * CLK_PS, target=512, agc_shift=14)
    await bench.play(i, q)
    st = bench.status()
    cocotb.log.info(f"status {st}, events {bench.events}, burst holds at {bench.holds[:8]}")
    assert bench.events["sync_found"], "no frame sync"
    assert not bench.events["sync_lost"], "sync lost"
    assert not bench.holds, f"burst hold raised without a burst at tuner samples {bench.holds[:5]}"
    assert st["frame_sync"] and st["carrier"], st
    checker_clean(dut)


@cocotb.test()
async def burst_keeps_frame_timing(dut):
    """PN420 at 25 dB with the AGC of the top-level streams (target 512,
    shift 14) and a noise burst 20 dB above the signal over the body of
    frame 6. The burst hold keeps the AGC gain and the timing loop, so sync
    is held, every header written to the ring lies exactly one frame after
    the one before, the timing integrator stays within 60 ppm of zero at
    every window end from the burst on and ends within 10 ppm of it, the
    hold rises only inside the burst, and timing and carrier lock hold at
    the end."""
    start, frames = 700, 10
    rng = np.random.default_rng(3)
    sym = rx_stim.symbols(0, frames, start, rng)
    first = 4 * (6 * 4200 - start + 420) + 2
    i, q = rx_stim.tuner_samples(sym, 0, 0.0, 25, 600, rng, burst=(first, 4 * 3780, 100.0))
    bench = Bench(dut)
    await bench.start(2 * 10 * CLK_PS, target=512, agc_shift=14)
    await bench.play(i, q)
    st = bench.status()
    integ = dut.u_acq.u_timing.integ.value.to_signed()
    step = integ / 2 ** (TIMING_KI + 2)
    spacing = [b[0] - a[0] for a, b in zip(bench.headers, bench.headers[1:])]
    cocotb.log.info(f"status {st}, events {bench.events}, headers {bench.headers}, "
                    f"spacing {spacing}, timing step from the integrator {step:.0f}")
    assert bench.events["sync_found"], "no frame sync"
    assert not bench.events["sync_lost"], "sync lost"
    assert len(bench.headers) >= 5, f"only {len(bench.headers)} ring headers"
    assert all(gap == 4200 for gap in spacing), f"ring headers {spacing} symbols apart"
    after = [value for sample, value in bench.integrators if sample >= first]
    assert after, "no window end after the burst"
    worst = max(abs(value) for value in after)
    assert worst < 60e-6 * (1 << 25), f"timing integrator / 2^12 reached {worst} after the burst"
    assert abs(step) < 10e-6 * (1 << 25), f"timing step {step:.0f} after the burst"
    outside = [sample for sample in bench.holds if not first <= sample < first + 4 * 3780]
    assert not outside, f"burst hold raised outside the burst at tuner samples {outside[:5]}"
    assert st["frame_sync"] and st["timing"] and st["carrier"], st
    checker_clean(dut)

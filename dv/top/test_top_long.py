# ============================================================================
# test_top_long.py : top-level stream tests of many frames
# ============================================================================

import dataclasses

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, First, RisingEdge

import harness
import ledger
from harness import Cycles, tables, tx
from segments import Segment, run_segments
from stream import FRAME_CYCLES, configure, run_stream


@cocotb.test()
async def tuner_reset_mid_traffic(dut):
    """A tuner reset alone in mid-stream: samples are taken in the first cycle
    after it, the receiver reacquires and packets stay in order."""

    async def disturb(bench):
        # Late enough that frames have passed every unit before the reset
        await Cycles(dut, 9 * FRAME_CYCLES[0])
        await FallingEdge(dut.adc_clk)
        dut.adc_rst_n.value = 0
        await ClockCycles(dut.adc_clk, 8)
        dut.adc_rst_n.value = 1

    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    bench, monitor = await run_stream(dut, "tuner_reset_mid_traffic", mode, frames=18, seed=12, min_good=6,
                                      disturb=disturb)


@cocotb.test()
async def echo_0db_40us(dut):
    """A 0 dB echo at 40 us (302 symbols), PN945, 16QAM rate 0.6."""
    mode = tx.TxMode(hdr_mode=2, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    await run_stream(dut, "echo_0db_40us", mode, frames=12, seed=13, min_good=6, profile="echo_40us")


@cocotb.test()
async def core_reset_mid_traffic(dut):
    """A core reset alone in mid-stream, with the DRAM model reset with it.
    An APB access in the first cycle after it completes, the tables are
    reloaded, and decoding resumes in order."""

    async def disturb(bench):
        await Cycles(dut, 5 * FRAME_CYCLES[0])
        ledger.mark_reset(bench, await ledger.read_counts(bench))
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 16)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        data = await bench.apb.read(harness.UNMAPPED_REGION << 12, error_expected=True)
        assert data == 0
        await bench.load_tables(bch_t=bench.mode.bch_t, test_m=bench.mode.test_m)
        await configure(bench, bench.regs, bench.mode)

    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    await run_stream(dut, "core_reset_mid_traffic", mode, frames=16, seed=14, min_good=6,
                     disturb=disturb, core_restart=True)


@cocotb.test()
async def enable_cleared_mid_traffic(dut):
    """Clearing the enable bit drains AXI and reports idle. While idle no AXI
    valid is raised. Setting it again resumes decoding."""

    async def disturb(bench):
        regs = bench.regs
        await Cycles(dut, 5 * FRAME_CYCLES[0])
        await bench.apb.write(regs["DLD_REG_CTRL"], regs["DLD_CTRL_AUTO_MODE_MASK"])
        ledger.mark_event(bench)
        for _ in range(2000):
            status = await bench.apb.read(regs["DLD_REG_STATUS"])
            if status & regs["DLD_STATUS_IDLE_MASK"]:
                break
            await ClockCycles(dut.clk, 50)
        else:
            assert False, "no idle within 100,000 cycles of the enable cleared"
        for _ in range(2000):
            await RisingEdge(dut.clk)
            assert not int(dut.m_axi_awvalid.value) and not int(dut.m_axi_arvalid.value), \
                "AXI address raised while idle"
        await configure(bench, regs, bench.mode)

    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    await run_stream(dut, "enable_cleared_mid_traffic", mode, frames=16, seed=15, min_good=6,
                     disturb=disturb, core_restart=True)


@cocotb.test()
async def stop_after_packets(dut):
    """BCH t = 2, whose packet grid does not fall on codeword boundaries.
    The enable bit cleared once six packets have left, while packets flow,
    and set again at idle. The packets lost at the stop are excused by the
    packet ledger, every other loss must be counted, and the unit replays
    start again at the second enable."""

    async def disturb(bench):
        regs = bench.regs
        for _ in range(6):
            await RisingEdge(dut.ts_pkt_done)
        await bench.apb.write(regs["DLD_REG_CTRL"], regs["DLD_CTRL_AUTO_MODE_MASK"])
        ledger.mark_event(bench)
        for _ in range(2000):
            status = await bench.apb.read(regs["DLD_REG_STATUS"])
            if status & regs["DLD_STATUS_IDLE_MASK"]:
                break
            await ClockCycles(dut.clk, 50)
        else:
            assert False, "no idle within 100,000 cycles of the enable cleared"
        await configure(bench, regs, bench.mode)

    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1, bch_t=2)
    await run_stream(dut, "stop_after_packets", mode, frames=20, seed=26, min_good=12,
                     disturb=disturb, core_restart=True)


@cocotb.test()
async def mode_change_mid_stream(dut):
    """SI signals 64QAM from frame 6 on. Packets of both modes are correct
    and in order, and the last ones come from the new mode."""
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    changes = {6: dataclasses.replace(mode, qam=tables.QAM_64)}
    bench, monitor = await run_stream(dut, "mode_change_mid_stream", mode, frames=12, seed=16,
                                      min_good=12, changes=changes)
    sixteen_qam_packets = 6 * 2 * 3
    assert monitor.next_index > sixteen_qam_packets + 3, "no packet of the new mode"


@cocotb.test()
async def codeword_fails_are_flagged(dut):
    """A noise burst 20 dB above the signal over one body makes its codewords
    fail. Their packets are flagged, and every unflagged packet is correct."""
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    frame_samples = 4 * (420 + 3780)
    burst = (6 * frame_samples + 4 * 420, 4 * 3780, 100.0)
    await run_stream(dut, "codeword_fails_are_flagged", mode, frames=12, seed=17, min_good=12,
                     burst=burst, min_flagged=1)


@cocotb.test()
async def axi_write_slverr(dut):
    """SLVERR on one write in 50 is retried, and no data is lost."""
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=2)
    ram = harness.SvDram(dut, write_error_every=50)
    await run_stream(dut, "axi_write_slverr", mode, frames=12, seed=18, min_good=12, ram=ram)
    assert ram.errors_sent > 0, "no SLVERR was returned"


@cocotb.test()
async def axi_long_stall(dut):
    """Every AXI channel is held for 100,000 cycles mid-deinterleaving. Data
    is not lost, or its packets are flagged, and decoding recovers."""

    async def disturb(bench):
        await Cycles(dut, 5 * FRAME_CYCLES[0])
        bench.set_axi_stalls(1.0)
        await Cycles(dut, 100_000)
        bench.set_axi_stalls(0.2)

    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=2)
    await run_stream(dut, "axi_long_stall", mode, frames=14, seed=19, min_good=12,
                     disturb=disturb)


@cocotb.test()
async def tuner_100ppm_fast(dut):
    """Tuner clock 100 ppm fast against both transmitter and core for 30
    frames, with no FIFO overflow: packets stay in order and correct."""
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    await run_stream(dut, "tuner_100ppm_fast", mode, frames=30, seed=20, min_good=60,
                     ppm=100.0, adc_ppm=100.0)


@cocotb.test()
async def tuner_100ppm_slow(dut):
    """Tuner clock 100 ppm slow for 30 frames."""
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    await run_stream(dut, "tuner_100ppm_slow", mode, frames=30, seed=21, min_good=60,
                     ppm=-100.0, adc_ppm=-100.0)


@cocotb.test()
async def lock_at_150khz(dut):
    """Carrier offset of +150 kHz: lock, including SI, within 30 frames, and
    correct packets after it. The stream holds 14 frames, about twice what
    lock takes, so a lock after about 12 frames already fails here, and make
    lock measures the 30-frame bound over its ten cases."""
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    locked_at = []

    async def disturb(bench):
        start = int(dut.core_cycles.value)
        if not int(dut.lock.value):
            await First(RisingEdge(dut.lock), RisingEdge(dut.watchdog_expired))
        if int(dut.lock.value):
            locked_at.append((int(dut.core_cycles.value) - start) / FRAME_CYCLES[0])

    await run_stream(dut, "lock_at_150khz", mode, frames=14, seed=22, min_good=6,
                     offset_hz=150e3, disturb=disturb)
    assert locked_at, "lock never rose"
    dut._log.info(f"lock after {locked_at[0]:.1f} frames")
    assert locked_at[0] <= 30, f"lock after {locked_at[0]:.1f} frames"


@cocotb.test()
async def two_path_decode(dut):
    """Short two-path channel (a -6 dB path 23 symbols late) at 25 dB: every
    packet after lock is correct and every unit boundary matches the model."""
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    await run_stream(dut, "two_path_decode", mode, frames=8, seed=23, min_good=12,
                     profile="two_path")


@cocotb.test()
async def two_iterations_decode(dut):
    """Two reconstruction iterations on AWGN at 25 dB, PN420: the decode
    test's checks, with the unit replays modelling both iterations."""
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    await run_stream(dut, "two_iterations_decode", mode, frames=8, seed=24, min_good=12,
                     two_iter=1)


@cocotb.test()
async def echo_40us_two_iter(dut):
    """PN945 with a 0 dB echo at 302 symbols and two reconstruction
    iterations: no packet error after lock (the required corner case)."""
    mode = tx.TxMode(hdr_mode=2, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    await run_stream(dut, "echo_40us_two_iter", mode, frames=12, seed=13, min_good=6,
                     profile="echo_40us", two_iter=1)


# Lead-in of the two-iteration echo streams in the constellations that span
# frames. The 16QAM stream locked after 8.3 frames, so two more frames pass
# before the counted segment starts. None of these frames is counted on.
ECHO_LEAD_IN = Segment(tables.QAM_16, tables.RATE_06, 10, counted=False)
ECHO_TAIL = Segment(tables.QAM_4, tables.RATE_06, 2, counted=False)


# A -6 dB echo 944 symbols late, the last lag of the PN945 span (125 us)
ECHO_125US = [(0, 0.0, 0.0), (944, -6.0, 0.37)]


@cocotb.test()
async def echo_125us(dut):
    """PN945 with a -6 dB echo at the last lag of the span, one iteration:
    no packet error after lock and every unit replay."""
    mode = tx.TxMode(hdr_mode=2, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    await run_stream(dut, "echo_125us", mode, frames=12, seed=25, min_good=12,
                     profile=ECHO_125US)


@cocotb.test()
async def echo_125us_two_iter(dut):
    """The same echo with two reconstruction iterations."""
    mode = tx.TxMode(hdr_mode=2, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    await run_stream(dut, "echo_125us_two_iter", mode, frames=12, seed=25, min_good=12,
                     profile=ECHO_125US, two_iter=1)

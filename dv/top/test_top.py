# ============================================================================
# test_top.py : top-level tests from samples to transport stream
# ============================================================================

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, First, ReadOnly, RisingEdge

import harness
import replay
from harness import Bench, Registers, TsMonitor, tables, tx

FRAME_CYCLES = {0: 336_000, 1: 350_000, 2: 378_000}
LDPC_MAX_ITERS = 15
LDPC_OFFSET = 1
TDI_BASE = 0x0010_0000
TS_FLYWHEEL = 3
STATUS_RESET = 0x03FF0003


# ============================================================================
# Reset and APB
# ============================================================================
@cocotb.test()
async def outputs_quiet_in_reset(dut):
    """While rst_n is low an APB transfer is never completed and every output
    that starts a transfer stays low."""
    bench = Bench(dut)
    await ClockCycles(dut.clk, 5)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_paddr.value = 0
    dut.apb_pwrite.value = 0
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    for _ in range(20):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in ("apb_pready", "ts_valid", "m_axi_awvalid", "m_axi_wvalid",
                     "m_axi_arvalid", "m_axi_bready", "m_axi_rready", "irq", "lock"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    await FallingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    await bench.reset()


@cocotb.test()
async def apb_unmapped_first_cycle(dut):
    """An access in the first cycle after reset ends completes with the reset
    value, and an unmapped region gives PSLVERR with read data zero."""
    regs = Registers()
    bench = Bench(dut)
    await ClockCycles(dut.clk, 10)
    dut.rst_n.value = 1
    dut.adc_rst_n.value = 1
    await RisingEdge(dut.clk)
    data = await bench.apb.read(regs["DLD_REG_ID"])
    assert data == regs["DLD_ID_VALUE"], f"ID read {data:#x}"
    data = await bench.apb.read(harness.UNMAPPED_REGION << 12, error_expected=True)
    assert data == 0, f"unmapped read returned {data:#x}"
    await bench.apb.write((harness.UNMAPPED_REGION << 12) | 4, 0xA5A5A5A5, error_expected=True)
    data = await bench.apb.read((harness.UNMAPPED_REGION << 12) | 4, error_expected=True)
    assert data == 0


@cocotb.test()
async def status_reset_value(dut):
    """STATUS reads its reset value in the first access after reset."""
    regs = Registers()
    bench = Bench(dut)
    await ClockCycles(dut.clk, 10)
    dut.rst_n.value = 1
    dut.adc_rst_n.value = 1
    await RisingEdge(dut.clk)
    status = await bench.apb.read(regs["DLD_REG_STATUS"])
    assert status == STATUS_RESET, f"STATUS {status:#010x}, reset value {STATUS_RESET:#010x}"


@cocotb.test()
async def table_readback(dut):
    """Every table region of the large build reads back what was written
    while the receiver is stopped. Unused words of TBL_SI read zero."""
    bench = Bench(dut)
    await bench.reset()
    await bench.load_tables(bch_t=2)
    mismatches = []
    for region, words in harness.table_images(bch_t=2):
        words = np.array(words, dtype=np.int64)
        if region == harness.TBL_SI:
            words[3:256:4] = 0
            words[256:][words[256:] >> 31 == 0] = 0
        back = await bench.table_read(region, len(words))
        bad = [a for a, (w, b) in enumerate(zip(words, back)) if int(w) != b]
        if bad:
            mismatches.append(f"region {region}: {len(bad)} words differ, first at {bad[0]}")
    assert not mismatches, "; ".join(mismatches)


@cocotb.test()
async def table_access_refused(dut):
    """PSLVERR and no effect for a word past its region, a write with a strobe
    clear, and any table access while the receiver runs."""
    regs = Registers()
    bench = Bench(dut)
    await bench.reset()
    await bench.wait_tables_open(regs)
    outer_word = (harness.TBL_OUTER << 12) | (4 << 2)
    await bench.apb.write(outer_word, 0x123, error_expected=True)
    assert await bench.apb.read(outer_word, error_expected=True) == 0
    await bench.apb.write((harness.TBL_LDPC0 + 1) << 12 | (512 << 2), 0x1, error_expected=True)
    await bench.apb.write(harness.TBL_OUTER << 12, 0xABC)
    await bench.apb.write(harness.TBL_OUTER << 12, 0x555, strb=0x7, error_expected=True)
    assert await bench.apb.read(harness.TBL_OUTER << 12) == 0xABC

    await bench.apb.write(regs["DLD_REG_CTRL"], regs["DLD_CTRL_RX_ENABLE_MASK"])
    await bench.apb.write(harness.TBL_OUTER << 12, 0x777, error_expected=True)
    assert await bench.apb.read(harness.TBL_OUTER << 12, error_expected=True) == 0
    await bench.apb.write(regs["DLD_REG_CTRL"], 0)
    await bench.wait_tables_open(regs)
    assert await bench.apb.read(harness.TBL_OUTER << 12) == 0xABC


# ============================================================================
# Stream tests
# ============================================================================
async def configure(bench, regs, mode, two_iter=1):
    """Mode shadow, unit settings, then enable with the data mode from SI."""
    apb = bench.apb
    await apb.write(regs["DLD_REG_MODE"],
                    mode.carrier << regs["DLD_MODE_CARRIER_SHIFT"]
                    | 1 << regs["DLD_MODE_HDR_AUTO_SHIFT"]
                    | mode.qam << regs["DLD_MODE_QAM_SHIFT"]
                    | mode.rate << regs["DLD_MODE_RATE_SHIFT"]
                    | two_iter << regs["DLD_MODE_TWO_ITER_SHIFT"]
                    | mode.tdi_m << regs["DLD_MODE_TDI_M_SHIFT"])
    await apb.write(regs["DLD_REG_FE_RRC"], 129 << regs["DLD_FE_RRC_RRC_TAPS_SHIFT"])
    await apb.write(regs["DLD_REG_TDI_BASE"], TDI_BASE)
    await apb.write(regs["DLD_REG_LDPC"],
                    LDPC_MAX_ITERS << regs["DLD_LDPC_MAX_ITERS_SHIFT"]
                    | LDPC_OFFSET << regs["DLD_LDPC_OFFSET_SHIFT"])
    await apb.write(regs["DLD_REG_OUTER"],
                    (1 if mode.bch_t == 1 else 2) << regs["DLD_OUTER_BCH_T_SHIFT"]
                    | TS_FLYWHEEL << regs["DLD_OUTER_SYNC_FLYWHEEL_SHIFT"])
    await apb.write(regs["DLD_REG_CTRL"], regs["DLD_CTRL_RX_ENABLE_MASK"]
                    | regs["DLD_CTRL_AUTO_MODE_MASK"])


async def run_stream(dut, name, mode, frames, seed, min_good, snr_db=25.0, profile="awgn",
                     offset_hz=0.0, ppm=0.0, adc_ppm=0.0, axi_stall=0.2, ts_stall=32,
                     disturb=None, changes=None, burst=None, min_flagged=0, ram=None,
                     core_restart=False):
    regs = Registers()
    bench = Bench(dut, axi_stall=axi_stall, seed=seed, ram=ram)
    sender, i_samples, q_samples = harness.make_stream(mode, frames, seed, snr_db, profile,
                                                       offset_hz, ppm, changes, burst)
    harness.write_samples(seed, i_samples, q_samples)
    allow_gaps = disturb is not None or burst is not None or changes is not None
    monitor = TsMonitor(dut, sender.packets, allow_gaps=allow_gaps)
    dut.adc_ppm_milli.value = int(round(adc_ppm * 1000))
    bench.regs = regs
    bench.mode = mode

    await bench.reset()
    await bench.load_tables(bch_t=mode.bch_t, test_m=mode.test_m)
    await configure(bench, regs, mode)
    dut.ts_stall_level.value = ts_stall
    cocotb.start_soon(monitor.run())
    bench.arm_watchdog(int(1.5 * frames * FRAME_CYCLES[mode.hdr_mode]) + 200_000)
    await bench.play(seed)
    if disturb:
        await disturb(bench)
    await bench.wait_played()
    await ClockCycles(dut.clk, 2 * FRAME_CYCLES[mode.hdr_mode])

    cycles, rate = bench.throughput()
    dut._log.info(f"{cycles} core cycles at {rate:.0f} cycles per second")
    with (harness.build_dir() / "throughput.txt").open("a") as log:
        log.write(f"{name} {cycles} {rate:.0f}\n")
    assert not monitor.errors, monitor.errors[:10]
    assert monitor.good >= min_good, (
        f"{monitor.good} good packets of {monitor.received}, at least {min_good} expected")
    assert monitor.flagged >= min_flagged, (
        f"{monitor.flagged} flagged packets, at least {min_flagged} expected")

    # Unit replays. The models start from reset, so a run with a core reset or
    # a stop in it is not replayed. The deinterleaver replay holds for one
    # fill, so not across any disturbance either.
    end = int(dut.core_cycles.value)
    if not core_restart:
        compared, errors = replay.check_ldpc(bench.start_cycles, end, LDPC_MAX_ITERS,
                                             LDPC_OFFSET)
        assert not errors, errors
        assert compared > 0, "the LDPC decoder gave no codeword"
        compared, errors = replay.check_fring(bench.start_cycles, end)
        assert not errors, errors
        assert compared > 0, "the frame ring announced no frame"
        compared, errors = replay.check_demap(bench.start_cycles, end)
        assert not errors, errors
        assert compared > 0, "the demapper gave no codeword"
        compared, errors = replay.check_ts(monitor.seen, bench.start_cycles, end,
                                           mode.bch_t, TS_FLYWHEEL)
        assert not errors, errors
        assert compared > 0, "no TS packet compared with the outer model"
    if disturb is None and changes is None:
        compared, errors = replay.check_tdi(bench.start_cycles, end)
        assert not errors, errors
        assert compared > 0, "the deinterleaver gave no output"
    return bench, monitor


@cocotb.test()
async def decode_mc_16qam_pn420(dut):
    """Multi-carrier 16QAM rate 0.6 PN420 at 25 dB: every packet after the
    first correct one is the next one sent, unflagged."""
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    await run_stream(dut, "decode_mc_16qam_pn420", mode, frames=10, seed=11, min_good=12)


@cocotb.test()
async def tuner_reset_mid_traffic(dut):
    """A tuner reset alone in mid-stream: samples are taken in the first cycle
    after it, the receiver reacquires and packets stay in order."""

    async def disturb(bench):
        await ClockCycles(dut.clk, 5 * FRAME_CYCLES[0])
        await FallingEdge(dut.adc_clk)
        dut.adc_rst_n.value = 0
        await ClockCycles(dut.adc_clk, 8)
        dut.adc_rst_n.value = 1

    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    bench, monitor = await run_stream(dut, "tuner_reset_mid_traffic", mode, frames=14, seed=12, min_good=6,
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
        await ClockCycles(dut.clk, 5 * FRAME_CYCLES[0])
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
        await ClockCycles(dut.clk, 5 * FRAME_CYCLES[0])
        await bench.apb.write(regs["DLD_REG_CTRL"], regs["DLD_CTRL_AUTO_MODE_MASK"])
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
async def mode_change_mid_stream(dut):
    """SI signals 64QAM from frame 6 on. Packets of both modes are correct
    and in order, and the last ones come from the new mode."""
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    changes = {6: harness.dataclasses.replace(mode, qam=tables.QAM_64)}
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
    ram = harness.ErrorRam(dut, write_error_every=50)
    await run_stream(dut, "axi_write_slverr", mode, frames=12, seed=18, min_good=12, ram=ram)
    assert ram.errors_sent > 0, "no SLVERR was returned"


@cocotb.test()
async def axi_long_stall(dut):
    """Every AXI channel is held for 100,000 cycles mid-deinterleaving. Data
    is not lost, or its packets are flagged, and decoding recovers."""

    async def disturb(bench):
        await ClockCycles(dut.clk, 5 * FRAME_CYCLES[0])
        bench.set_axi_stalls(1.0)
        await ClockCycles(dut.clk, 100_000)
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
    """Carrier offset of +150 kHz: lock, including SI, within 30 frames."""
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    locked_at = []

    async def disturb(bench):
        start = int(dut.core_cycles.value)
        if not int(dut.lock.value):
            await First(RisingEdge(dut.lock), RisingEdge(dut.watchdog_expired))
        if int(dut.lock.value):
            locked_at.append((int(dut.core_cycles.value) - start) / FRAME_CYCLES[0])

    await run_stream(dut, "lock_at_150khz", mode, frames=34, seed=22, min_good=6,
                     offset_hz=150e3, disturb=disturb)
    assert locked_at, "lock never rose"
    dut._log.info(f"lock after {locked_at[0]:.1f} frames")
    assert locked_at[0] <= 30, f"lock after {locked_at[0]:.1f} frames"

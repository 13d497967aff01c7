# ============================================================================
# test_top_stall.py : DRAM stall absorbed without loss
# ============================================================================

import cocotb
from cocotb.triggers import First, RisingEdge

import counters
import harness
import ledger
import replay
from harness import Bench, Cycles, Registers, TimedMonitor, tables, tx
from stream import FRAME_CYCLES, LDPC_MAX_ITERS, LDPC_OFFSET, TS_FLYWHEEL, configure

STALL_CYCLES = 120_000

# Counters that any loss, restart or failure would move
LOSS_COUNTERS = ("CW_FAIL", "PKT_ERR", "RING_OVR", "FRAME_LOST", "SYNC_LOST", "AXI_TIMEOUT",
                 "TDI_RESTART", "CW_DROP", "PKT_DISCARD", "TS_DROP")


@cocotb.test()
async def axi_stall_without_loss(dut):
    """16QAM rate 0.6 PN420 at 25 dB and M = 2, with TDI_ERR.TIMEOUT 0. Once
    packets flow, every AXI channel of the DRAM model is held for 120,000
    cycles from the first write address of a frame's readout, which must
    hold the equalizer's output for at least half of it. A stall only
    backpressures the equalizer, and the frame ring absorbs about 150,000
    cycles of it, so nothing may be lost: after the first correct packet
    every packet is the next one sent and unflagged, at least 12 follow the
    stall, no loss, restart or failure counter moves across it, and the
    deinterleaver, demapper, LDPC and outer decoder replays agree."""
    regs = Registers()
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=2)
    frames = 13
    seed = 73
    bench = Bench(dut, seed=seed)
    bench.regs = regs
    sender, i_samples, q_samples = harness.make_stream(mode, frames, seed)
    harness.write_samples(seed, i_samples, q_samples)
    monitor = TimedMonitor(dut, sender.packets, allow_gaps=False)

    await bench.reset()
    await bench.load_tables(bch_t=mode.bch_t, test_m=mode.test_m)
    await configure(bench, regs, mode)
    await bench.apb.write(regs["DLD_REG_TDI_ERR"],
                          3 << regs["DLD_TDI_ERR_WR_RETRIES_SHIFT"]
                          | 3 << regs["DLD_TDI_ERR_RD_RETRIES_SHIFT"])
    dut.ts_stall_level.value = 32
    cocotb.start_soon(monitor.run())
    bench.arm_watchdog(int(1.5 * frames * FRAME_CYCLES[0]) + 200_000)
    await bench.play(seed)
    failures = []

    while not monitor.good and not int(dut.watchdog_expired.value):
        await Cycles(dut, 10_000)
    await Cycles(dut, 100_000)
    before = await counters.read_all_counters(bench.apb)
    await First(RisingEdge(dut.m_axi_awvalid), RisingEdge(dut.watchdog_expired))
    bench.set_axi_stalls(1.0)
    stalled = int(dut.core_cycles.value)
    await Cycles(dut, STALL_CYCLES)
    bench.set_axi_stalls(0.2)
    await bench.wait_played()
    await Cycles(dut, 2 * FRAME_CYCLES[0])

    failures += await ledger.check_stream(bench, monitor)
    after = await counters.read_all_counters(bench.apb)
    moved = {name: after[name] - before[name] for name in LOSS_COUNTERS
             if after[name] != before[name]}
    following = monitor.correct_after(stalled)
    dut._log.info(f"stall from cycle {stalled}. TS: {monitor.received} packets, {monitor.good} "
                  f"correct, {following} after the stall, {monitor.flagged} flagged. "
                  f"Counters moved: {moved}")
    failures += [f"TS: {error}" for error in monitor.errors[:5]]
    if following < 12:
        failures.append(f"{following} correct packets after the stall, at least 12 expected")
    failures += [f"CNT_{name} moved by {count} across the stall" for name, count in moved.items()]

    # The stall must have caught a readout, or nothing was tested
    window = [cycle for cycle, _ in replay.read_record("fdi_tdi", stalled - 10_000,
                                                       stalled + STALL_CYCLES + 10_000)]
    held = max((b - a for a, b in zip(window, window[1:])), default=0)
    dut._log.info(f"equalizer output held for {held} cycles in the stall")
    if held < STALL_CYCLES // 2:
        failures.append(f"the equalizer output was held for {held} cycles at most in the stall")

    start, end = bench.start_cycles, int(dut.core_cycles.value)
    checks = [
        ("deinterleaver", lambda: replay.check_tdi(start, end)),
        ("demapper", lambda: replay.check_demap(start, end)),
        ("LDPC decoder", lambda: replay.check_ldpc(start, end, LDPC_MAX_ITERS, LDPC_OFFSET)),
        ("outer decoder", lambda: replay.check_ts(monitor.seen, start, end, mode.bch_t,
                                                  TS_FLYWHEEL)),
    ]
    failures += replay.run_checks(dut._log, checks)[0]
    if int(dut.watchdog_expired.value):
        failures.append("watchdog expired")
    assert not failures, failures

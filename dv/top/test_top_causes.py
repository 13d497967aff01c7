# ============================================================================
# test_top_causes.py : interrupt causes raised by stream disturbances
# ============================================================================

import cocotb
from cocotb.triggers import First, RisingEdge

import counters
import harness
import ledger
from harness import Cycles, Registers, TimedMonitor, tables, tx
from dld_model import ctrl
from stream import FRAME_CYCLES, LDPC_MAX_ITERS, LDPC_OFFSET, configure

FRAME_SAMPLES = 4 * (tables.HDR_LEN[0] + tables.BODY_LEN)
TS_STALL_DEFAULT = 32


# ============================================================================
# Stream set-up and checks
# ============================================================================
async def start_stream(dut, mode, frames, seed, settings=(), changes=None, burst=None,
                       snr_db=25.0):
    """Reset, tables, configuration with some registers then rewritten, and
    a stream started with a TS monitor that allows whole packets to be
    missing. Returns the bench and the monitor."""
    regs = Registers()
    bench = harness.Bench(dut, seed=seed)
    bench.regs = regs
    sender, i_samples, q_samples = harness.make_stream(mode, frames, seed, snr_db=snr_db,
                                                       changes=changes, burst=burst)
    harness.write_samples(seed, i_samples, q_samples)
    monitor = TimedMonitor(dut, sender.packets, allow_gaps=True)
    await bench.reset()
    await bench.load_tables(bch_t=mode.bch_t, test_m=mode.test_m)
    await configure(bench, regs, mode)
    for name, value in settings:
        await bench.apb.write(regs[f"DLD_REG_{name}"], value)
    dut.ts_stall_level.value = TS_STALL_DEFAULT
    cocotb.start_soon(monitor.run())
    bench.arm_watchdog(int(1.5 * frames * FRAME_CYCLES[mode.hdr_mode]) + 500_000)
    await bench.play(seed)
    return bench, monitor


async def wait_lock(dut, frames):
    if not int(dut.lock.value):
        await First(RisingEdge(dut.lock), Cycles(dut, frames * FRAME_CYCLES[0]))
    return int(dut.lock.value)


async def finish(bench, causes, monitor):
    """Waits for the stream to end, checks the packets of the monitor
    against the counted losses, reads the counters and IRQ_STATUS, stops
    the receiver and checks masking and clearing of each cause. Returns the
    counters and a list of failures."""
    dut, apb, regs = bench.dut, bench.apb, bench.regs
    await bench.wait_played()
    await Cycles(dut, 2 * FRAME_CYCLES[0])
    losses = await ledger.check_stream(bench, monitor)
    counts = await counters.read_all_counters(apb)
    irq_status = await apb.read(regs["DLD_REG_IRQ_STATUS"])
    dut._log.info(f"IRQ_STATUS {irq_status:#010x}, counters "
                  + ", ".join(f"{n} {v}" for n, v in counts.items() if v))
    failures = losses + [f"IRQ_STATUS.{cause} clear" for cause in causes
                         if not irq_status & ctrl.irq_bit(cause)]
    failures += counters.irq_follows_counters(irq_status, counts)

    # Quiet receiver for the mask checks
    await apb.write(regs["DLD_REG_CTRL"], regs["DLD_CTRL_AUTO_MODE_MASK"])
    await Cycles(dut, FRAME_CYCLES[0] // 4)
    for cause in causes:
        if irq_status & ctrl.irq_bit(cause):
            failures += await counters.check_irq_mask(dut, apb, regs, cause)
    if int(dut.watchdog_expired.value):
        failures.append("watchdog expired")
    return counts, failures


def monitor_failures(monitor):
    failures = [f"TS: {error}" for error in monitor.errors[:5]]
    if not monitor.good:
        failures.append("TS: no correct packet")
    return failures


# ============================================================================
# TS consumer
# ============================================================================
@cocotb.test()
async def ts_consumer_stalls(dut):
    """64QAM at rate 0.8 and 30 dB, about 12 packets a frame. Once packets
    flow, the TS consumer takes one byte in 256 cycles, about 7 packets a
    frame, for eight frames, so the 24-packet output FIFO fills after about
    five. Whole packets are dropped, never part of one: every packet that
    leaves is correct and unflagged, and the packets missing from the sent
    sequence equal CNT_TS_DROP. TS_DROP is raised, masked and cleared."""
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_64, rate=tables.RATE_08, tdi_m=1)
    bench, monitor = await start_stream(dut, mode, frames=17, seed=51, snr_db=30.0)
    failures = []

    if not await wait_lock(dut, 8):
        failures.append("lock never rose")
    while monitor.received < 4 and not int(dut.watchdog_expired.value):
        await Cycles(dut, 10_000)
    dut.ts_stall_level.value = 255
    await Cycles(dut, 8 * FRAME_CYCLES[0])
    dut.ts_stall_level.value = TS_STALL_DEFAULT
    counts, errors = await finish(bench, ["TS_DROP"], monitor)
    failures += errors + monitor_failures(monitor)

    indices = [monitor.lookup[data] for data, error in monitor.seen
               if not error and data in monitor.lookup]
    missing = sum(b - a - 1 for a, b in zip(indices, indices[1:]))
    dut._log.info(f"{monitor.received} packets, {monitor.flagged} flagged, {missing} missing, "
                  f"CNT_TS_DROP {counts['TS_DROP']}")
    if not counts["TS_DROP"]:
        failures.append("no packet dropped with the consumer stalled")
    if monitor.flagged:
        failures.append(f"{monitor.flagged} packets flagged in a clean stream")
    if missing != counts["TS_DROP"]:
        failures.append(f"{missing} packets missing from the sequence, CNT_TS_DROP "
                        f"{counts['TS_DROP']}")
    assert not failures, failures


# ============================================================================
# LDPC real-time limit
# ============================================================================
@cocotb.test()
async def noise_burst_aborts(dut):
    """LDPC.RT_ABORT at its reset value of one, which the other stream tests
    clear. A noise burst 20 dB above the signal over the body of frame 6
    makes codewords fail. A failing codeword is stopped at the real-time
    limit once the next one is complete in the decoder, so RT_ABORT is
    raised and counted, every aborted codeword is also counted failed, and
    RT_ABORT is masked and cleared."""
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    regs = Registers()
    ldpc = (LDPC_MAX_ITERS << regs["DLD_LDPC_MAX_ITERS_SHIFT"]
            | LDPC_OFFSET << regs["DLD_LDPC_OFFSET_SHIFT"]
            | regs["DLD_LDPC_RT_ABORT_MASK"])
    burst = (harness.SAMPLE_DELAY + 6 * FRAME_SAMPLES + 4 * tables.HDR_LEN[0],
             4 * tables.BODY_LEN, 100.0)
    bench, monitor = await start_stream(dut, mode, frames=12, seed=53, burst=burst,
                                        settings=(("LDPC", ldpc),))
    counts, failures = await finish(bench, ["RT_ABORT", "CW_FAIL"], monitor)
    failures += monitor_failures(monitor)
    dut._log.info(f"{monitor.received} packets, {monitor.flagged} flagged")
    if not counts["RT_ABORT"]:
        failures.append("no codeword stopped at the real-time limit")
    if counts["CW_FAIL"] < counts["RT_ABORT"]:
        failures.append(f"CNT_CW_FAIL {counts['CW_FAIL']} below CNT_RT_ABORT "
                        f"{counts['RT_ABORT']}")
    if not monitor.flagged:
        failures.append("no packet flagged after the burst")
    assert not failures, failures


# ============================================================================
# DRAM that stalls the chain
# ============================================================================
@cocotb.test()
async def dram_stall_overruns_ring(dut):
    """With the AXI timeout off (TDI_ERR.TIMEOUT 0), the DRAM holds every
    response for four frames once locked at M = 2. The deinterleaver holds
    the equalizer, the frames back up and acquisition overruns the frame
    ring of about 2.9 PN420 frames.
    RING_OVR and FRAME_LOST are raised and counted, no timeout is counted,
    decoding resumes with correct packets after the stall, and RING_OVR is
    masked and cleared."""
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=2)
    regs = Registers()
    tdi_err = (3 << regs["DLD_TDI_ERR_WR_RETRIES_SHIFT"]
               | 3 << regs["DLD_TDI_ERR_RD_RETRIES_SHIFT"])
    bench, monitor = await start_stream(dut, mode, frames=16, seed=52,
                                        settings=(("TDI_ERR", tdi_err),))
    failures = []

    if not await wait_lock(dut, 8):
        failures.append("lock never rose")
    await Cycles(dut, FRAME_CYCLES[0])
    bench.hold_axi_responses()
    await Cycles(dut, 4 * FRAME_CYCLES[0])
    bench.set_axi_stalls(0.2)
    released = int(dut.core_cycles.value)
    counts, errors = await finish(bench, ["RING_OVR", "FRAME_LOST"], monitor)
    failures += errors + monitor_failures(monitor)

    after = monitor.correct_after(released)
    dut._log.info(f"{monitor.received} packets, {monitor.flagged} flagged, {after} correct "
                  f"after the stall")
    if not counts["RING_OVR"]:
        failures.append("no ring overrun with the chain stalled for four frames")
    if counts["FRAME_LOST"] < 1:
        failures.append("no frame counted lost at the overrun")
    if counts["AXI_TIMEOUT"]:
        failures.append(f"CNT_AXI_TIMEOUT {counts['AXI_TIMEOUT']} with the timeout off")
    if after < 6:
        failures.append(f"{after} correct packets after the stall, at least 6 expected")
    assert not failures, failures


# ============================================================================
# Mode-change queue
# ============================================================================
@cocotb.test()
async def mode_changes_fill_queue(dut):
    """At M = 16 a symbol leaves the deinterleaver about 11 frames after it
    enters, so its mode change waits in the queue that long. SI changes the
    constellation at every frame from frame 5 on, and the ninth change finds
    the 8-entry queue full: MODEQ_OVF is raised, the deinterleaver restarts
    and counts it, and MODEQ_OVF is masked and cleared. The restart comes
    before the first deinterleaver output, so no packet leaves."""
    test_m = (1, 16)
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=16,
                     test_m=test_m)
    other = tx.TxMode(hdr_mode=0, qam=tables.QAM_64, rate=tables.RATE_06, tdi_m=16,
                      test_m=test_m)
    changes = {frame: (other if frame % 2 else mode) for frame in range(5, 15)}
    bench, monitor = await start_stream(dut, mode, frames=16, seed=54, changes=changes)
    counts, failures = await finish(bench, ["MODEQ_OVF", "TDI_RESTART"], monitor)
    failures += [f"TS: {error}" for error in monitor.errors[:5]]
    dut._log.info(f"{monitor.received} packets, {monitor.flagged} flagged")
    if not counts["TDI_RESTART"]:
        failures.append("no deinterleaver restart counted at the queue overflow")
    assert not failures, failures

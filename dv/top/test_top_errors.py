# ============================================================================
# test_top_errors.py : DRAM errors, resets, counters and interrupts
# ============================================================================

import contextlib
import logging

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, First, ReadOnly, RisingEdge

import counters
import harness
import ledger
import replay
import stream
from harness import Cycles, Registers, TimedMonitor, tables, tx
from dld_model import ctrl, outer
from stream import FRAME_CYCLES, configure, run_stream

PN420 = tables.HDR_LEN[0] + tables.BODY_LEN
FRAME_SAMPLES = 4 * PN420
CORE_PER_SAMPLE = 20
LOSS_FRAMES = 4
TIMEOUT_TICKS = 0x400
RD_RETRIES = 3
STATUS_RESET = 0x03FF0003
QUIET_IN_RESET = ("apb_pready", "ts_valid", "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid",
                  "m_axi_bready", "m_axi_rready", "irq", "lock")

benches = []


# ============================================================================
# Stream set-up
# ============================================================================
@contextlib.contextmanager
def timed_stream(level_step=None, silent_frames=0):
    """run_stream with packet times kept, and with the played samples shaped:
    level_step = (frame, dB) scales every sample from that frame's header on,
    and silent_frames of zero samples follow the last frame."""
    saved = (stream.TsMonitor, harness.make_stream)
    make_stream = harness.make_stream

    def shaped(mode, frames, seed, *args, **kwargs):
        sender, i_samples, q_samples = make_stream(mode, frames, seed, *args, **kwargs)
        i_samples = i_samples.astype(np.int64)
        q_samples = q_samples.astype(np.int64)
        if level_step is not None:
            frame, step_db = level_step
            first = harness.SAMPLE_DELAY + frame * 4 * (tables.HDR_LEN[mode.hdr_mode]
                                                        + tables.BODY_LEN)
            gain = 10 ** (step_db / 20)
            i_samples[first:] = np.round(i_samples[first:] * gain)
            q_samples[first:] = np.round(q_samples[first:] * gain)
        silence = np.zeros(silent_frames * 4 * (tables.HDR_LEN[mode.hdr_mode]
                                                + tables.BODY_LEN), dtype=np.int64)

        # Lost frames of the silence still reach the decoder and leave as
        # flagged packets after the sent ones. Placeholders of zero bytes,
        # which no unflagged packet can equal because it starts with 0x47,
        # keep the monitor counting them.
        if silent_frames:
            sender.packets = np.concatenate([np.asarray(sender.packets),
                                             np.zeros((16 * silent_frames, harness.TS_LEN),
                                                      dtype=np.uint8)])
        return (sender, np.concatenate([i_samples, silence]),
                np.concatenate([q_samples, silence]))

    TimedMonitor.instances.clear()
    benches.clear()
    stream.TsMonitor = TimedMonitor
    harness.make_stream = shaped
    try:
        yield
    finally:
        stream.TsMonitor, harness.make_stream = saved


async def guarded_stream(dut, name, mode, frames, seed, min_good, **kwargs):
    """run_stream whose failures are returned, so that the checks after the
    stream still run."""
    try:
        await run_stream(dut, name, mode, frames, seed, min_good, **kwargs)
    except AssertionError as error:
        return [str(error)]
    return []


def bench_of(failures):
    if not benches:
        failures.append("the stream stopped before its disturbance started")
        return None
    return benches[-1]


async def wait_cycle(dut, cycle):
    now = int(dut.core_cycles.value)
    if cycle > now:
        await Cycles(dut, cycle - now)


async def wait_lock(dut, limit):
    if not int(dut.lock.value):
        await First(RisingEdge(dut.lock), Cycles(dut, limit))
    return int(dut.lock.value)


async def poll_status(bench, mask, want, limit, step=8192):
    """Core cycle of the first STATUS read whose masked bits equal want, or
    None within limit cycles."""
    regs = bench.regs
    end = int(bench.dut.core_cycles.value) + limit
    while int(bench.dut.core_cycles.value) < end:
        if (await bench.apb.read(regs["DLD_REG_STATUS"])) & mask == want:
            return int(bench.dut.core_cycles.value)
        await Cycles(bench.dut, step)
    return None


def expect_counts(failures, counts, want, where):
    for name, value in want.items():
        if counts[name] != value:
            failures.append(f"{where}: CNT_{name} reads {counts[name]}, expected {value}")


def expected_zero(except_names):
    return {name: 0 for name in ctrl.COUNTERS if name not in except_names}


async def hold_from_idle(bench):
    """Waits for a run of AXI bursts to start and end, then holds the
    responses. Returns the core cycle at which the next address valid rises,
    the first burst that will not be answered."""
    dut = bench.dut
    await First(RisingEdge(dut.m_axi_awvalid), RisingEdge(dut.m_axi_arvalid))
    await Cycles(dut, 40_000)
    bench.hold_axi_responses()
    await First(RisingEdge(dut.m_axi_awvalid), RisingEdge(dut.m_axi_arvalid))
    return int(dut.core_cycles.value)


# ============================================================================
# Core reset with an APB transfer held in it
# ============================================================================
async def core_reset_with_access(bench, failures, cycles=16, counts=None):
    """rst_n low for some cycles in mid-traffic with an APB read held on the
    bus: PREADY never rises and no output that starts or accepts a transfer
    is high. The DRAM model's port is reset with rst_n. In the first cycle
    after the release an access reads STATUS at its reset value, and every
    register reads its reset value. The packet ledger takes the counters
    read here, or those given when they were read earlier."""
    dut, regs = bench.dut, bench.regs
    ledger.mark_reset(bench, counts if counts is not None else await ledger.read_counts(bench))
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = regs["DLD_REG_ID"]
    active = set()
    for cycle in range(cycles):
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1
        await ReadOnly()
        active |= {name for name in QUIET_IN_RESET if int(getattr(dut, name).value)}
    await FallingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    bench.set_axi_stalls(0.2)
    dut.rst_n.value = 1
    if active:
        failures.append(f"high while rst_n was low: {sorted(active)}")

    await RisingEdge(dut.clk)
    reset_at = int(dut.core_cycles.value)
    status = await bench.apb.read(regs["DLD_REG_STATUS"])
    if status != STATUS_RESET:
        failures.append(f"first access after rst_n: STATUS {status:#010x}, "
                        f"expected {STATUS_RESET:#010x}")
    irq_status = await bench.apb.read(regs["DLD_REG_IRQ_STATUS"])
    if irq_status:
        failures.append(f"IRQ_STATUS {irq_status:#x} after rst_n")
    for name, (offset, _, _, reset) in ctrl.RW.items():
        value = await bench.apb.read(offset)
        if value != reset:
            failures.append(f"{name} reads {value:#010x} after rst_n, reset value {reset:#010x}")
    counts = await counters.read_all_counters(bench.apb)
    expect_counts(failures, counts, expected_zero(()), "after rst_n")
    return reset_at


# ============================================================================
# Counters, interrupts and lock in a clean stream
# ============================================================================
@cocotb.test()
async def counters_lock_and_frames(dut):
    """A clean PN420 stream whose input level steps down 6 dB at frame 6,
    followed by silence. Lock rises with frame sync and SI lock, and falls
    when LOSS_FRAMES headers have been missed. Every counter is checked
    against the models and the events of the stream, and the interrupt
    causes of the stream are masked and cleared. The frames across the step,
    whose body exponents differ, decode bit for bit with the model. No tap
    lies one PN period from the main path. The per-frame serial path is
    measured against the 336,000 cycles of a PN420 frame."""
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    frames, silent = 12, 6
    failures = []
    marks = {}

    async def disturb(bench):
        benches.append(bench)
        regs, apb = bench.regs, bench.apb
        start = bench.start_cycles
        bench.arm_watchdog(int(1.5 * (frames + silent) * FRAME_CYCLES[0]) + 200_000)
        marks["silence"] = int(dut.core_cycles.value) + CORE_PER_SAMPLE * (
            harness.SAMPLE_DELAY + frames * FRAME_SAMPLES)
        if not await wait_lock(dut, frames * FRAME_CYCLES[0]):
            failures.append("lock never rose")
            return
        marks["lock"] = int(dut.core_cycles.value)
        status = await apb.read(regs["DLD_REG_STATUS"])
        for field in ("LOCK", "FRAME_SYNC", "SI_LOCK"):
            if not status & regs[f"DLD_STATUS_{field}_MASK"]:
                failures.append(f"STATUS.{field} clear with lock high ({status:#010x})")
        irq_status = await apb.read(regs["DLD_REG_IRQ_STATUS"])
        for cause in ("SYNC_FOUND", "LOCK_CHANGE"):
            if not irq_status & ctrl.irq_bit(cause):
                failures.append(f"IRQ_STATUS.{cause} clear after lock rose ({irq_status:#x})")
        await apb.write(regs["DLD_REG_IRQ_STATUS"], ctrl.irq_bit("LOCK_CHANGE"))

        # Counters against the models half a frame before the silence
        await wait_cycle(dut, marks["silence"] - FRAME_CYCLES[0] // 2)
        if not int(dut.lock.value):
            failures.append("lock fell before the silence")
            return
        compared, errors = await counters.check_counters(
            dut, apb, regs, start, stream.LDPC_MAX_ITERS, stream.LDPC_OFFSET, mode.bch_t,
            stream.TS_FLYWHEEL)
        failures.extend(f"counters: {error}" for error in errors)
        counts = await counters.read_all_counters(apb)
        now = int(dut.core_cycles.value)
        marks["before_silence"] = (now, counts)
        dut._log.info("counters before the silence: "
                      + ", ".join(f"{n} {v}" for n, v in counts.items()))
        si_failed = replay.si_failures(start, now, stream.CHAIN_CONFIG, mode.hdr_mode)
        expect_counts(failures, counts, {"SI_FAIL": si_failed}, "before the silence")
        expect_counts(failures, counts, expected_zero(
            ("CW", "CW_FAIL", "PKT", "PKT_ERR", "BCH_FAIL", "PKT_DISCARD", "SI_FAIL")),
            "before the silence")
        irq_status = await apb.read(regs["DLD_REG_IRQ_STATUS"])
        failures.extend(counters.irq_follows_counters(irq_status, counts))

        # Lock falls once LOSS_FRAMES windows of silence have been missed
        await First(FallingEdge(dut.lock), Cycles(dut, (LOSS_FRAMES + 2)
                                                       * FRAME_CYCLES[0]))
        marks["unlock"] = int(dut.core_cycles.value)

    with timed_stream(level_step=(6, -6.0), silent_frames=silent):
        failures += await guarded_stream(dut, "counters_lock_and_frames", mode, frames, seed=31,
                                         min_good=12, disturb=disturb)
    bench = bench_of(failures)
    if bench is None or "unlock" not in marks:
        failures.append("the stream ended before the silence was checked")
        assert not failures, failures
    regs, apb = bench.regs, bench.apb
    start, end = bench.start_cycles, int(dut.core_cycles.value)
    monitor = TimedMonitor.instances[-1]

    # Packets before the silence: none missing, and every unflagged one the
    # next sent packet. The flags are checked against the outer decoder model.
    quiet_at, before = marks["before_silence"]
    packets = [seen for seen, at in zip(monitor.seen, monitor.cycles) if at <= quiet_at]
    first = next((n for n, (data, error) in enumerate(packets)
                  if not error and data in monitor.lookup), None)
    flagged = sum(1 for _, error in packets if error)
    dut._log.info(f"{len(packets)} packets before the silence, {flagged} flagged")
    if first is None:
        failures.append("no correct packet before the silence")
    else:
        origin = monitor.lookup[packets[first][0]] - first
        wrong = [n for n, (data, error) in enumerate(packets)
                 if not error and monitor.lookup.get(data) != origin + n]
        if wrong:
            failures.append(f"packets {wrong[:5]} before the silence are not the next sent")

    # Lock falls within the frame after the last missed window
    frames_after = (marks["unlock"] - marks["silence"]) / FRAME_CYCLES[0]
    dut._log.info(f"lock fell {frames_after:.2f} frames after the silence began")
    if int(dut.lock.value):
        failures.append("lock still high after the silence")
    elif not LOSS_FRAMES - 1 <= frames_after <= LOSS_FRAMES + 0.5:
        failures.append(f"lock fell {frames_after:.2f} frames after the silence began, "
                        f"expected {LOSS_FRAMES - 1} to {LOSS_FRAMES + 0.5}")
    status = await apb.read(regs["DLD_REG_STATUS"])
    if status & (regs["DLD_STATUS_LOCK_MASK"] | regs["DLD_STATUS_FRAME_SYNC_MASK"]):
        failures.append(f"STATUS {status:#010x} keeps LOCK or FRAME_SYNC after the silence")

    # Counters after the silence. Lost frames may still fail codewords, flag
    # packets, drop partial codewords or restart the deinterleaver. Their
    # failed sync bytes can lose TS sync, and CNT_TS_DROP follows the outer
    # decoder model on the decoder output.
    counts = await counters.read_all_counters(apb)
    decoded = replay.ldpc_outputs(start, int(dut.core_cycles.value))
    model = outer.outer_stream(decoded, mode.bch_t, stream.TS_FLYWHEEL)
    dut._log.info("counters after the silence: "
                  + ", ".join(f"{n} {v}" for n, v in counts.items())
                  + f", model TS sync losses {model.sync_lost} and drops {model.drops}")
    expect_counts(failures, counts, {"SYNC_LOST": 1, "FRAME_LOST": LOSS_FRAMES,
                                     "SI_FAIL": before["SI_FAIL"], "TS_DROP": model.drops},
                  "after the silence")
    expect_counts(failures, counts, expected_zero(
        ("CW", "CW_FAIL", "PKT", "PKT_ERR", "BCH_FAIL", "PKT_DISCARD", "SI_FAIL", "SYNC_LOST",
         "FRAME_LOST", "CW_DROP", "TDI_RESTART", "TS_DROP")), "after the silence")

    # Interrupt causes
    irq_status = await apb.read(regs["DLD_REG_IRQ_STATUS"])
    dut._log.info(f"IRQ_STATUS {irq_status:#010x}")
    for cause in ("SYNC_LOST", "FRAME_LOST", "LOCK_CHANGE", "SYNC_FOUND"):
        if not irq_status & ctrl.irq_bit(cause):
            failures.append(f"IRQ_STATUS.{cause} clear after the silence")
    failures += counters.irq_follows_counters(irq_status, counts)
    for cause in ("SYNC_LOST", "LOCK_CHANGE"):
        failures += await counters.check_irq_mask(dut, apb, regs, cause)
    failures += await counters.check_iteration_sum_clear(apb, regs)
    compared, errors = await counters.check_counter_clears(dut, apb, regs)
    failures += errors

    # Deinterleaver fill, which no disturbance broke
    compared, errors = replay.check_tdi(start, end)
    dut._log.info(f"replay of the deinterleaver: {compared} compared, {len(errors)} errors")
    failures += [f"deinterleaver: {error}" for error in errors[:3]]

    # No ghost one PN period from the main path
    lists, ghosts = replay.ghost_taps(start, end, mode.hdr_mode)
    dut._log.info(f"{lists} tap lists, ghosts {ghosts[:5]}")
    if not lists:
        failures.append("no tap list recorded")
    failures += [f"tap list {n}: tap at {ghost}, main path at {main}" for n, main, ghost in
                 ghosts[:3]]

    # Body exponents across the level step
    exponents = replay.body_exponents(start, end)
    dut._log.info(f"body exponents {exponents}")
    if len(set(exponents)) < 2:
        failures.append(f"body exponents {exponents} do not differ, so the step tests nothing")

    # Serial path per frame
    rows = replay.frame_timing(start, end)
    with (harness.build_dir() / "frame_timing.txt").open("w") as log:
        log.write("announced cir_load body_load cir_to_body body_to_symbols delivery "
                  "serial_path\n")
        for row in rows:
            log.write(" ".join(str(value) for value in row.values()) + "\n")
    if not rows:
        failures.append("no frame timed")
    else:
        worst = max(row["serial_path"] for row in rows)
        dut._log.info(f"{len(rows)} frames timed, worst serial path {worst} cycles, "
                      f"longest body load to first symbol "
                      f"{max(row['body_to_symbols'] for row in rows)} cycles")
        if worst > FRAME_CYCLES[0]:
            failures.append(f"serial path of {worst} cycles exceeds {FRAME_CYCLES[0]}")
    assert not failures, failures


# ============================================================================
# Deinterleaver in DRAM
# ============================================================================
@cocotb.test()
async def axi_read_slverr(dut):
    """SLVERR on every beat of one read burst in 40 is retried and loses
    nothing. After 5 frames one burst fails on every attempt, so its 16
    words leave erased (zero) and the branch goes on without a restart.
    CNT_AXI_RD_ERR counts every failed burst and AXI_RD_ERR is raised,
    masked and cleared."""
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=2)
    ram = harness.SvDram(dut, read_error_every=40)
    failures = []

    async def disturb(bench):
        benches.append(bench)
        await Cycles(dut, 5 * FRAME_CYCLES[0])
        ram.arm_erasure(1 + RD_RETRIES)

    with timed_stream():
        failures += await guarded_stream(dut, "axi_read_slverr", mode, frames=12, seed=23,
                                         min_good=12, ram=ram, disturb=disturb)
    bench = bench_of(failures)
    if bench is None:
        assert not failures, failures
    regs, apb = bench.regs, bench.apb
    start, end = bench.start_cycles, int(dut.core_cycles.value)

    counts = await counters.read_all_counters(apb)
    erasures, erased_cycle = ram.erasures
    dut._log.info(f"{ram.read_errors_sent} read bursts failed, {erasures} erased, the last at "
                  f"cycle {erased_cycle}")
    expect_counts(failures, counts, {"AXI_RD_ERR": ctrl.counter_after("AXI_RD_ERR", 0,
                                                                      ram.read_errors_sent),
                                     "AXI_WR_ERR": 0, "AXI_TIMEOUT": 0, "TDI_RESTART": 0,
                                     "CW_DROP": 0}, "read errors")
    if ram.read_errors_sent <= 1 + RD_RETRIES:
        failures.append("no retried read error was sent")

    # The erased burst leaves as 16 zero words
    if erasures != 1:
        failures.append(f"{erasures} bursts erased, expected 1")
    else:
        words = [replay.fields(v, replay.TDI_DEMAP)["sym"]
                 for _, v in replay.read_record("tdi_demap", erased_cycle, end)]
        zero = sum(1 for word in words if word == 0)
        dut._log.info(f"{zero} zero words of {len(words)} after the erasure")
        if zero != 16:
            failures.append(f"{zero} zero words left the deinterleaver after the erasure, "
                            f"expected 16")

    compared, errors = await counters.check_counters(dut, apb, regs, start, stream.LDPC_MAX_ITERS,
                                                     stream.LDPC_OFFSET, mode.bch_t,
                                                     stream.TS_FLYWHEEL)
    failures += [f"counters: {error}" for error in errors]
    irq_status = await apb.read(regs["DLD_REG_IRQ_STATUS"])
    failures += counters.irq_follows_counters(irq_status, counts)
    failures += await counters.check_irq_mask(dut, apb, regs, "AXI_RD_ERR")
    assert not failures, failures


@cocotb.test()
async def dram_never_answers(dut):
    """BCH t = 2. Once locked the DRAM holds its responses until three
    timeouts past the first burst that it holds: one restart, whose drain
    ends without TDI_HUNG, and decoding resumes with complete packets, none
    unflagged and wrong. Two frames later it holds them for good: the
    drain is abandoned 16 timeouts after the first timeout,
    STATUS.TDI_HUNG and its cause are set, BREADY and RREADY stay high, no
    address is issued, no packet leaves and the block never reports idle. A
    core reset with the DRAM port then restores reset values, and decoding
    resumes after the reload."""
    # At M = 1 every branch is held on chip and no burst reaches the DRAM
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=2, bch_t=2)
    # About 25 frames follow the core reset, inside the 30 frames that lock
    # may take, because the pull-in after a restart depends on the symbol
    # phase at which it comes
    frames = 40
    timeout_cycles = 16 * TIMEOUT_TICKS
    failures = []
    marks = {}

    async def disturb(bench):
        benches.append(bench)
        regs, apb = bench.regs, bench.apb
        start = bench.start_cycles
        hung_mask = regs["DLD_STATUS_TDI_HUNG_MASK"]

        # Responses held from an idle moment to three timeouts past the first
        # burst issued after it. The bursts of a frame come in short runs, so
        # a hold that starts at a fixed time may see no burst.
        if not await wait_lock(dut, 8 * FRAME_CYCLES[0]):
            failures.append("lock never rose")
            return
        await Cycles(dut, FRAME_CYCLES[0])
        issued = await hold_from_idle(bench)
        await wait_cycle(dut, issued + 3 * timeout_cycles)
        bench.set_axi_stalls(0.2)
        marks["restart"] = int(dut.core_cycles.value)
        await Cycles(dut, 17 * timeout_cycles)
        status = await apb.read(regs["DLD_REG_STATUS"])
        if status & hung_mask:
            failures.append("TDI_HUNG set after a drain whose responses returned")
        counts = await counters.read_all_counters(apb)
        marks["restart_counts"] = counts
        dut._log.info(f"after the first hold: {counts['AXI_TIMEOUT']} timeouts, "
                      f"{counts['TDI_RESTART']} restarts")
        if counts["AXI_TIMEOUT"] < 1 or counts["TDI_RESTART"] < 1:
            failures.append(f"after the first hold: {counts['AXI_TIMEOUT']} timeouts, "
                            f"{counts['TDI_RESTART']} restarts")
        irq_status = await apb.read(regs["DLD_REG_IRQ_STATUS"])
        for cause in ("AXI_TIMEOUT", "TDI_RESTART"):
            if not irq_status & ctrl.irq_bit(cause):
                failures.append(f"IRQ_STATUS.{cause} clear after a timeout restart")

        # Responses held for good: one timeout after the first burst, then a
        # drain of 16 timeouts
        await wait_cycle(dut, marks["restart"] + 2 * FRAME_CYCLES[0])
        issued = await hold_from_idle(bench)
        hung = await poll_status(bench, hung_mask, hung_mask, 2 * FRAME_CYCLES[0], step=4096)
        if hung is None:
            failures.append("TDI_HUNG not set within two frames of the DRAM holding")
            return
        marks["hung"] = hung
        earliest = issued + 16 * (TIMEOUT_TICKS - 1) + 2 + 16 * 16 * (TIMEOUT_TICKS - 1)
        latest = issued + 17 * timeout_cycles + 16 + 2 * 4096
        dut._log.info(f"TDI_HUNG seen {hung - issued} cycles after the first burst held")
        if not earliest <= hung <= latest:
            failures.append(f"TDI_HUNG seen {hung - issued} cycles after the first burst held, "
                            f"expected {earliest - issued} to {latest - issued}")
        counts = await counters.read_all_counters(apb)
        if counts["TDI_RESTART"] <= marks["restart_counts"]["TDI_RESTART"]:
            failures.append("no restart counted before TDI_HUNG")
        irq_status = await apb.read(regs["DLD_REG_IRQ_STATUS"])
        if not irq_status & ctrl.irq_bit("TDI_HUNG"):
            failures.append("IRQ_STATUS.TDI_HUNG clear with STATUS.TDI_HUNG set")

        # Packets and the outer decoder up to the hang against the models
        await Cycles(dut, FRAME_CYCLES[0] // 2)
        monitor = TimedMonitor.instances[-1]
        settled = len(monitor.seen)
        now = int(dut.core_cycles.value)
        for unit, check in (("demapper", lambda: replay.check_demap(start, now)),
                            ("LDPC decoder", lambda: replay.check_ldpc(
                                start, now, stream.LDPC_MAX_ITERS, stream.LDPC_OFFSET)),
                            ("outer decoder", lambda: replay.check_ts(
                                monitor.seen, start, now, mode.bch_t, stream.TS_FLYWHEEL))):
            compared, errors = check()
            dut._log.info(f"replay of the {unit} up to the hang: {compared} compared, "
                          f"{len(errors)} errors")
            failures.extend(f"{unit}: {error}" for error in errors[:3])
        compared, errors = await counters.check_counters(
            dut, apb, regs, start, stream.LDPC_MAX_ITERS, stream.LDPC_OFFSET, mode.bch_t,
            stream.TS_FLYWHEEL)
        failures.extend(f"counters up to the hang: {error}" for error in errors)

        # Hung: responses taken, no new address, no packet. An address whose
        # valid was high before stays high, because the DRAM model stops
        # taking addresses once two responses wait in its queue.
        raised = set()
        await RisingEdge(dut.clk)
        await ReadOnly()
        valid = (int(dut.m_axi_awvalid.value), int(dut.m_axi_arvalid.value))
        for _ in range(2000):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.m_axi_bready.value) or not int(dut.m_axi_rready.value):
                raised.add("BREADY or RREADY low")
            now = (int(dut.m_axi_awvalid.value), int(dut.m_axi_arvalid.value))
            if any(n and not v for n, v in zip(now, valid)):
                raised.add("address valid raised")
            if (now[0] and int(dut.m_axi_awready.value)) or \
                    (now[1] and int(dut.m_axi_arready.value)):
                raised.add("address accepted")
            valid = now
        failures.extend(f"hung: {what}" for what in sorted(raised))

        # The ledger's counters are read while hung, where no packet moves
        # them, beside the wait. A read just before the core reset would move
        # the reset, and the timing loop's pull-in after it depends on the
        # symbol phase at which it restarts.
        hung_counts = {}

        async def read_hung():
            hung_counts.update(await ledger.read_counts(bench))

        reader = cocotb.start_soon(read_hung())
        await Cycles(dut, FRAME_CYCLES[0])
        if not reader.done():
            failures.append("the ledger's counters were not read within a frame")
        if len(monitor.seen) != settled:
            failures.append(f"{len(monitor.seen) - settled} packets left the hung receiver")

        # Never idle, and the tables stay closed
        await apb.write(regs["DLD_REG_CTRL"], regs["DLD_CTRL_AUTO_MODE_MASK"])
        ledger.mark_event(bench)
        idle = regs["DLD_STATUS_IDLE_MASK"] | regs["DLD_STATUS_TBL_OPEN_MASK"]
        opened = await poll_status(bench, idle, idle, FRAME_CYCLES[0] // 2, step=4096)
        if opened is not None:
            failures.append("the hung receiver reported idle")
        status = await apb.read(regs["DLD_REG_STATUS"])
        if status & idle or not status & hung_mask:
            failures.append(f"STATUS {status:#010x} with the enable cleared while hung")
        data = await apb.read(harness.TBL_OUTER << 12, error_expected=True)
        if data:
            failures.append(f"table read while hung returned {data:#x}")
        failures.extend(await counters.check_irq_mask(dut, apb, regs, "TDI_HUNG"))

        # Core reset with the DRAM port, reload and restart
        marks["reset"] = await core_reset_with_access(bench, failures, counts=hung_counts)
        await bench.load_tables(bch_t=mode.bch_t, test_m=mode.test_m)
        await configure(bench, regs, mode)

    with timed_stream():
        failures += await guarded_stream(dut, "dram_never_answers", mode, frames, seed=24,
                                         min_good=6, disturb=disturb, core_restart=True)
    monitor = TimedMonitor.instances[-1] if TimedMonitor.instances else None
    if monitor is None or "reset" not in marks:
        failures.append("the stream ended before the core reset")
        assert not failures, failures
    between = monitor.correct_after(marks["restart"]) - monitor.correct_after(marks["hung"])
    after_reset = monitor.correct_after(marks["reset"])
    dut._log.info(f"{between} correct packets between the restart and the hang, "
                  f"{after_reset} after the core reset")
    if between < 3:
        failures.append(f"{between} correct packets after the timeout restart, at least 3 "
                        f"expected")
    if after_reset < 6:
        failures.append(f"{after_reset} correct packets after the core reset, at least 6 "
                        f"expected")
    assert not failures, failures


# ============================================================================
# Resets alone in mid-traffic
# ============================================================================
@cocotb.test()
async def resets_alone_mid_traffic(dut):
    """A tuner reset alone once locked: an APB access in the first core cycle
    after it reads the configuration unchanged, counters are kept, the
    sample gap is raised, lock falls and rises again. Then a core reset alone
    with an APB read held on the bus during it: nothing completes and every
    output quiet, reset values in the first access after it, and decoding
    resumes after the reload."""
    # The core reset falls in a run of AXI bursts, which M = 1 never issues
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=2)
    frames = 24
    failures = []
    marks = {}

    async def disturb(bench):
        benches.append(bench)
        regs, apb = bench.regs, bench.apb
        if not await wait_lock(dut, 8 * FRAME_CYCLES[0]):
            failures.append("lock never rose before the tuner reset")
            return
        await Cycles(dut, FRAME_CYCLES[0])
        names = [name for name in ctrl.RW if name != "IRQ_ENABLE"]
        config = {name: await apb.read(ctrl.RW[name][0]) for name in names}
        counts = await counters.read_all_counters(apb)
        irq_status = await apb.read(regs["DLD_REG_IRQ_STATUS"])
        if irq_status & ctrl.irq_bit("SAMPLE_GAP"):
            failures.append("SAMPLE_GAP pending before the tuner reset")

        # Tuner reset alone
        await FallingEdge(dut.adc_clk)
        dut.adc_rst_n.value = 0
        await ClockCycles(dut.adc_clk, 8)
        await FallingEdge(dut.adc_clk)
        dut.adc_rst_n.value = 1
        await RisingEdge(dut.clk)
        marks["tuner_reset"] = int(dut.core_cycles.value)
        first = await apb.read(ctrl.RW["FE_AGC"][0])
        if first != config["FE_AGC"]:
            failures.append(f"FE_AGC {first:#x} in the first access after adc_rst_n, "
                            f"{config['FE_AGC']:#x} before")
        for name in names:
            value = await apb.read(ctrl.RW[name][0])
            if value != config[name]:
                failures.append(f"{name} {value:#x} after adc_rst_n, {config[name]:#x} before")
        after = await counters.read_all_counters(apb)
        for name in ctrl.COUNTERS:
            if after[name] < counts[name]:
                failures.append(f"CNT_{name} fell from {counts[name]} to {after[name]} at "
                                f"adc_rst_n")

        # Sample gap, lock lost and found again
        await First(FallingEdge(dut.lock), Cycles(dut, 2 * FRAME_CYCLES[0]))
        if int(dut.lock.value):
            failures.append("lock held over a tuner reset")
        irq_status = await apb.read(regs["DLD_REG_IRQ_STATUS"])
        for cause in ("SAMPLE_GAP", "SYNC_LOST", "FRAME_LOST", "LOCK_CHANGE"):
            if not irq_status & ctrl.irq_bit(cause):
                failures.append(f"IRQ_STATUS.{cause} clear after the tuner reset")
        counts = await counters.read_all_counters(apb)
        if counts["SYNC_LOST"] != 1:
            failures.append(f"CNT_SYNC_LOST {counts['SYNC_LOST']} after one tuner reset")
        failures.extend(counters.irq_follows_counters(irq_status, counts))
        if not await wait_lock(dut, 8 * FRAME_CYCLES[0]):
            failures.append("lock did not rise again within 8 frames of the tuner reset")
        marks["relock"] = int(dut.core_cycles.value)

        # Core reset alone, 200 cycles into a run of AXI bursts
        await Cycles(dut, 2 * FRAME_CYCLES[0])
        await First(RisingEdge(dut.m_axi_awvalid), RisingEdge(dut.m_axi_arvalid))
        await ClockCycles(dut.clk, 200)
        marks["core_reset"] = await core_reset_with_access(bench, failures)
        await bench.load_tables(bch_t=mode.bch_t, test_m=mode.test_m)
        await configure(bench, regs, mode)

    with timed_stream():
        failures += await guarded_stream(dut, "resets_alone_mid_traffic", mode, frames, seed=25,
                                         min_good=6, disturb=disturb, core_restart=True)
    monitor = TimedMonitor.instances[-1] if TimedMonitor.instances else None
    if monitor is None or "core_reset" not in marks:
        failures.append("the stream ended before the core reset")
        assert not failures, failures
    relocked = monitor.correct_after(marks["relock"]) - monitor.correct_after(marks["core_reset"])
    after_reset = monitor.correct_after(marks["core_reset"])
    dut._log.info(f"{relocked} correct packets after the tuner reset, {after_reset} after the "
                  f"core reset")
    if after_reset < 6:
        failures.append(f"{after_reset} correct packets after the core reset, at least 6 "
                        f"expected")
    assert not failures, failures


# ============================================================================
# Register events without a stream
# ============================================================================
@cocotb.test()
async def apb_error_count_saturates(dut):
    """CNT_APB_ERR, a 16-bit counter, counts refused accesses up to 0xFFFF
    and stays there. A write clears it and it counts again from zero."""
    regs = Registers()
    bench = harness.Bench(dut, axi_stall=0)
    bench.regs = regs
    await bench.reset()
    bench.arm_watchdog(1_500_000)
    bench.apb.log.setLevel(logging.WARNING)
    offset = ctrl.counter_offset("APB_ERR")
    unmapped = harness.UNMAPPED_REGION << 12
    failures = []

    refused = 0
    for target in (0xFFFE, 0xFFFF, 0x10002):
        while refused < target:
            await bench.apb.read(unmapped, error_expected=True)
            refused += 1
        value = await bench.apb.read(offset)
        want = ctrl.counter_after("APB_ERR", 0, refused)
        dut._log.info(f"{refused} refused accesses, CNT_APB_ERR {value:#x}")
        if value != want:
            failures.append(f"CNT_APB_ERR {value:#x} after {refused} refused, expected {want:#x}")

    await bench.apb.write(offset, 0)
    value = await bench.apb.read(offset)
    if value:
        failures.append(f"CNT_APB_ERR {value:#x} after a write")
    await bench.apb.write(unmapped, 0, error_expected=True)
    value = await bench.apb.read(offset)
    if value != 1:
        failures.append(f"CNT_APB_ERR {value:#x} after one refused write, expected 1")
    assert not dut.watchdog_expired.value, "watchdog expired"
    assert not failures, failures


def table_entries(layer_sizes):
    """Shift table words of one rate with layers of the given sizes."""
    words = []
    for layer, size in enumerate(layer_sizes):
        for index in range(size):
            last_layer = index == size - 1
            last_rate = last_layer and layer == len(layer_sizes) - 1
            words.append((index % 127) | ((layer + index) % 59) << 8 | last_layer << 16
                         | last_rate << 17)
    return words


@cocotb.test()
async def ldpc_table_out_of_limits(dut):
    """A rate-0.8 shift table with a layer of 41 circulants sets
    STATUS.LDPC_TBL_BAD bit 12 and the LDPC_TBL cause, which is masked and
    cleared. The team's table loaded again clears the status bit."""
    regs = Registers()
    bench = harness.Bench(dut, axi_stall=0)
    bench.regs = regs
    await bench.reset()
    bench.arm_watchdog(2_000_000)
    await bench.load_tables()
    failures = []
    bad_mask = regs["DLD_STATUS_LDPC_TBL_BAD_MASK"]
    rate_08 = harness.TBL_LDPC0 + 1

    status = await bench.apb.read(regs["DLD_REG_STATUS"])
    if status & bad_mask:
        failures.append(f"LDPC_TBL_BAD set for the team's tables ({status:#010x})")
    await bench.table_write(rate_08, table_entries([10, 41, 10]))
    flagged = await poll_status(bench, bad_mask, 1 << 12, 20_000, step=500)
    if flagged is None:
        failures.append("LDPC_TBL_BAD bit 12 not set for a layer of 41 circulants")
    irq_status = await bench.apb.read(regs["DLD_REG_IRQ_STATUS"])
    if irq_status != ctrl.irq_bit("LDPC_TBL"):
        failures.append(f"IRQ_STATUS {irq_status:#x}, expected LDPC_TBL alone")
    else:
        failures += await counters.check_irq_mask(dut, bench.apb, regs, "LDPC_TBL")

    good = dict(harness.table_images())[rate_08]
    await bench.table_write(rate_08, good)
    cleared = await poll_status(bench, bad_mask, 0, 20_000, step=500)
    if cleared is None:
        failures.append("LDPC_TBL_BAD still set after the team's table was loaded again")
    irq_status = await bench.apb.read(regs["DLD_REG_IRQ_STATUS"])
    if irq_status:
        failures.append(f"IRQ_STATUS {irq_status:#x} after a table within the limits")
    assert not dut.watchdog_expired.value, "watchdog expired"
    assert not failures, failures


async def short_stream(dut, mode, frames, seed, settings=()):
    """Reset, tables, the stream configuration with some registers then
    rewritten, and a stream of a few frames started. Returns the bench."""
    regs = Registers()
    bench = harness.Bench(dut, seed=seed)
    bench.regs = regs
    sender, i_samples, q_samples = harness.make_stream(mode, frames, seed)
    harness.write_samples(seed, i_samples, q_samples)
    await bench.reset()
    await bench.load_tables(bch_t=mode.bch_t, test_m=mode.test_m)
    await configure(bench, regs, mode)
    for name, value in settings:
        await bench.apb.write(regs[f"DLD_REG_{name}"], value)
    bench.arm_watchdog(int(1.5 * frames * FRAME_CYCLES[mode.hdr_mode]) + 500_000)
    await bench.play(seed)
    return bench


@cocotb.test()
async def fifo_overflow_raised(dut):
    """At the nominal tuner rate no sample is lost. With the tuner clock 2.8
    times its nominal rate, 7.1 core cycles per sample, which is faster than
    the FIFO is read at any resampler step (8 cycles at the fastest),
    samples are lost and counted, and FIFO_OVF is raised, masked and
    cleared."""
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    bench = await short_stream(dut, mode, frames=2, seed=41)
    regs, apb = bench.regs, bench.apb
    failures = []

    await Cycles(dut, FRAME_CYCLES[0] // 2)
    nominal = await apb.read(ctrl.counter_offset("FIFO_OVF"))
    if nominal:
        failures.append(f"CNT_FIFO_OVF {nominal} at the nominal tuner rate")
    played = int(dut.player_count.value)
    dut.adc_ppm_milli.value = 1_800_000_000
    await Cycles(dut, FRAME_CYCLES[0] // 2)
    dut.adc_ppm_milli.value = 0
    played = int(dut.player_count.value) - played
    await bench.wait_played()
    await Cycles(dut, 1000)

    # At 8 to 11.3 cycles per read, 168,000 cycles at 7.1 cycles per sample
    # lose about 2,500 to 8,700 of about 23,500 samples
    counts = await counters.read_all_counters(apb)
    dut._log.info(f"{counts['FIFO_OVF']} overflows in {played} samples at 2.8 times the rate")
    if not 2000 <= counts["FIFO_OVF"] <= played:
        failures.append(f"CNT_FIFO_OVF {counts['FIFO_OVF']} for {played} samples at 2.8 "
                        f"times the rate, 2,000 to {played} expected")
    irq_status = await apb.read(regs["DLD_REG_IRQ_STATUS"])
    failures += counters.irq_follows_counters(irq_status, counts)
    failures += await counters.check_irq_mask(dut, apb, regs, "FIFO_OVF")
    assert not failures, failures


@cocotb.test()
async def fifo_overflow_triple_rate(dut):
    """With the tuner clock three times its nominal rate, one sample every 6.7
    core cycles, for 50,000 core cycles, samples are lost and counted, and
    FIFO_OVF is raised, masked and cleared."""
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    bench = await short_stream(dut, mode, frames=2, seed=43)
    regs, apb = bench.regs, bench.apb
    failures = []

    await Cycles(dut, 10_000)
    played = int(dut.player_count.value)
    dut.adc_ppm_milli.value = 2_000_000_000
    await Cycles(dut, 50_000)
    dut.adc_ppm_milli.value = 0
    played = int(dut.player_count.value) - played
    await Cycles(dut, 1000)

    counts = await counters.read_all_counters(apb)
    dut._log.info(f"{counts['FIFO_OVF']} overflows in {played} samples at three times the rate")
    if not 0 < counts["FIFO_OVF"] <= played:
        failures.append(f"CNT_FIFO_OVF {counts['FIFO_OVF']} for {played} samples at three "
                        f"times the rate")
    irq_status = await apb.read(regs["DLD_REG_IRQ_STATUS"])
    failures += counters.irq_follows_counters(irq_status, counts)
    await apb.write(regs["DLD_REG_CTRL"], regs["DLD_CTRL_AUTO_MODE_MASK"])
    await Cycles(dut, 1000)
    failures += await counters.check_irq_mask(dut, apb, regs, "FIFO_OVF")
    assert not failures, failures


@cocotb.test()
async def si_fail_and_tap_overflow(dut):
    """A tap threshold of 1/16 of the noise floor overflows the tap list and
    an SI threshold of 0xFFFF fails every SI decision. TAP_OVF and SI_FAIL
    are raised, the tap lists after the rescans equal the model's,
    CNT_SI_FAIL counts the frames that the chained models fail, and lock
    never rises."""
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    config = stream.CHAIN_CONFIG.__class__(thresh_factor=1, iir_shift=3, track_enable=0,
                                           si_thresh=0xFFFF)
    regs = Registers()
    chest = (config.thresh_factor << regs["DLD_CHEST_THRESH_FACTOR_SHIFT"]
             | config.iir_shift << regs["DLD_CHEST_IIR_SHIFT_SHIFT"])
    bench = await short_stream(dut, mode, frames=7, seed=42,
                               settings=(("CHEST", chest), ("EQ", config.si_thresh)))
    apb = bench.apb
    failures = []
    locks = []

    async def watch_lock():
        await RisingEdge(dut.lock)
        locks.append(int(dut.core_cycles.value))

    watcher = cocotb.start_soon(watch_lock())
    await bench.wait_played()
    await Cycles(dut, 3 * FRAME_CYCLES[0] // 2)
    watcher.cancel()
    start, end = bench.start_cycles, int(dut.core_cycles.value)

    status = await apb.read(regs["DLD_REG_STATUS"])
    dut._log.info(f"STATUS {status:#010x}")
    if locks:
        failures.append(f"lock rose at cycle {locks[0]} with every SI decision failing")
    if status & regs["DLD_STATUS_SI_LOCK_MASK"]:
        failures.append("STATUS.SI_LOCK set with every SI decision failing")
    counts = await counters.read_all_counters(apb)
    irq_status = await apb.read(regs["DLD_REG_IRQ_STATUS"])
    dut._log.info(f"IRQ_STATUS {irq_status:#010x}, CNT_SI_FAIL {counts['SI_FAIL']}")
    lengths = [len(taps) for taps in replay.tap_lists(start, end)]
    dut._log.info(f"tap list lengths {lengths}")
    if not lengths or max(lengths) > 128:
        failures.append(f"tap list lengths {lengths}, at most 128 expected")
    compared, errors = replay.check_frame_units(start, end, config, mode.hdr_mode)
    dut._log.info(f"replay of the channel estimator and header removal: {compared} frames, "
                  f"{len(errors)} errors")
    failures += [f"channel estimator: {error}" for error in errors[:3]]
    for cause in ("TAP_OVF", "SI_FAIL", "SYNC_FOUND"):
        if not irq_status & ctrl.irq_bit(cause):
            failures.append(f"IRQ_STATUS.{cause} clear")
    want = replay.si_failures(start, end, config, mode.hdr_mode)
    if not want or counts["SI_FAIL"] != want:
        failures.append(f"CNT_SI_FAIL {counts['SI_FAIL']}, the models fail {want} frames")
    failures += counters.irq_follows_counters(irq_status, counts)
    await apb.write(regs["DLD_REG_CTRL"], regs["DLD_CTRL_AUTO_MODE_MASK"])
    await Cycles(dut, FRAME_CYCLES[0] // 4)
    for cause in ("TAP_OVF", "SI_FAIL"):
        failures += await counters.check_irq_mask(dut, apb, regs, cause)
    assert not failures, failures

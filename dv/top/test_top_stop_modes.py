# ============================================================================
# test_top_stop_modes.py : stops after relocks and in 4QAM-NR streams
# ============================================================================

import random

import cocotb
import numpy as np

import harness
import ledger
import replay
from harness import Bench, Cycles, Registers, TimedMonitor, tables, tx
from replay import EQ_TDI, MODE, TDI_DEMAP, fields, read_record
from stream import FRAME_CYCLES, configure
from test_top_stop import busy_units, poll

# STATUS.IDLE is due 40,000 cycles after the write that clears RX_ENABLE,
# plus the DRAM's time to answer the bursts open at that write. At most 16
# read and 16 write bursts are open, 80 transfers of the harness DRAM, which
# is stalled in 20% of cycles on each channel and answers them in about 100
# cycles. The 1,024 cycles allowed for them are ten times that.
IDLE_LIMIT = 40_000 + 1_024
IDLE_POLL = 256

# A STATUS that is not idle at the limit is followed this much longer, to
# tell a late idle from a hang in the log
HANG_WATCH = 200_000

MAX_DEPTH = 720
DATA_SYMBOLS = 3_744
TAG_MODE = {"carrier": 0, "qam": tables.QAM_16, "rate": tables.RATE_06, "tdi_m": 1}


def mode_text(mode):
    return f"carrier {mode['carrier']} QAM {mode['qam']} RATE {mode['rate']} M {mode['tdi_m']}"


def frames_in_mode(name, layout, first_cycle, last_cycle, want):
    """Frames of a recorded symbol stream and those whose symbols carry
    another mode than want, each listed with its first such mode."""
    frames = 0
    wrong = []
    for cycle, value in read_record(name, first_cycle, last_cycle):
        item = fields(value, layout)
        frames += bool(item["frame_start"])
        mode = fields(item["mode"], MODE)
        if mode != want and (not wrong or wrong[-1][0] != frames):
            wrong.append((frames, cycle, mode))
    return frames, wrong


def restarts_given(first_cycle, last_cycle):
    """Deinterleaver restarts that the recorded equalizer output gives by
    the input checks of the deinterleaver specification: a disc symbol
    other than the first of a fill, a frame start out of place or missing,
    and a frame start whose clamped M or carrier differs from the fill's."""
    count = 0
    fill = None
    for _, value in read_record("fdi_tdi", first_cycle, last_cycle):
        item = fields(value, EQ_TDI)
        mode = fields(item["mode"], MODE)
        depth = min(max(mode["tdi_m"], 1), MAX_DEPTH)
        if fill is None:
            if item["frame_start"]:
                fill = {"depth": depth, "carrier": mode["carrier"], "visits": 1}
            continue
        misplaced = bool(item["frame_start"]) != (fill["visits"] % DATA_SYMBOLS == 0)
        changed = item["frame_start"] and (depth, mode["carrier"]) != (fill["depth"],
                                                                       fill["carrier"])
        if item["disc"] or misplaced or changed:
            count += 1
            fill = ({"depth": depth, "carrier": mode["carrier"], "visits": 1}
                    if item["frame_start"] else None)
        else:
            fill["visits"] += 1
    return count


async def stop_and_wait_idle(bench, failures):
    """Clears RX_ENABLE and polls STATUS for idle. Returns the cycle of the
    stop and the cycles to idle, or None after logging how long the block
    stayed busy."""
    dut, regs = bench.dut, bench.regs
    await bench.apb.write(regs["DLD_REG_CTRL"], regs["DLD_CTRL_AUTO_MODE_MASK"])
    ledger.mark_event(bench)
    stopped = int(dut.core_cycles.value)
    status, taken = await poll(bench, lambda s: s & regs["DLD_STATUS_IDLE_MASK"], IDLE_LIMIT,
                               IDLE_POLL)
    if status is not None:
        dut._log.info(f"idle {taken} cycles after the stop, STATUS {status:#010x}")
        if not status & regs["DLD_STATUS_TBL_OPEN_MASK"]:
            failures.append(f"idle without TBL_OPEN, STATUS {status:#010x}")
        return stopped, taken

    busy = taken
    late, waited = await poll(bench, lambda s: s & regs["DLD_STATUS_IDLE_MASK"], HANG_WATCH,
                              4096)
    if late is None:
        state = (f"still STATUS {waited:#010x} after {IDLE_LIMIT + HANG_WATCH} cycles, units "
                 f"not idle: {', '.join(busy_units(waited, regs))}")
    else:
        state = f"idle only {IDLE_LIMIT + waited} cycles after it"
    failures.append(f"no idle within {IDLE_LIMIT} cycles of the stop, STATUS {busy:#010x}, "
                    f"units not idle: {', '.join(busy_units(busy, regs))}, {state}")
    dut._log.info(failures[-1])
    return stopped, None


# ============================================================================
# Stop after returns to the search
# ============================================================================
RELOCK_SEED = 81
RELOCK_FRAMES = 14
RELOCK_SNR_DB = 28.0

# Symbols of noise ahead of the first header
LEAD_SYMBOLS = 21


@cocotb.test()
async def stop_after_relocks(dut):
    """PN420 16QAM rate 0.6 at M = 1 and 28 dB, the registers at their reset
    values but MODE (QAM 2, RATE 1, TDI_M 1), ACQ_SEARCH.RELOCK_FRAMES 2 and
    FE_RRC 1, the first header 21 symbols after the enable. The receiver
    returns to the search before any SI decision, twice, and RX_ENABLE is
    cleared at a seeded moment within the frame that follows. Up to the
    stop every data symbol into and out of the deinterleaver carries the
    tag's mode, the restarts counted are those that the recorded
    discontinuities give, and none more for a mode, and the block must be
    idle with the tables open within the bound."""
    regs = Registers()
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    frame = FRAME_CYCLES[0]
    sender = tx.Transmitter(mode, seed=RELOCK_SEED)
    samples = np.concatenate([np.zeros(LEAD_SYMBOLS * tx.SPS, dtype=complex),
                              sender.samples(RELOCK_FRAMES)])
    i_samples, q_samples = harness.receive(samples, RELOCK_SEED, snr_db=RELOCK_SNR_DB)
    harness.write_samples(RELOCK_SEED, i_samples, q_samples)
    bench = Bench(dut, seed=RELOCK_SEED)
    bench.regs = regs
    bench.mode = mode
    monitor = TimedMonitor(dut, sender.packets, allow_gaps=True)
    apb = bench.apb

    # Reset configuration but for mode, relock rule and matched filter
    await bench.reset()
    await bench.load_tables(bch_t=mode.bch_t, test_m=mode.test_m)
    mode_word = await apb.read(regs["DLD_REG_MODE"])
    mode_word &= ~regs["DLD_MODE_TDI_M_MASK"]
    await apb.write(regs["DLD_REG_MODE"], mode_word | mode.tdi_m << regs["DLD_MODE_TDI_M_SHIFT"])
    search = await apb.read(regs["DLD_REG_ACQ_SEARCH"])
    search &= ~regs["DLD_ACQ_SEARCH_RELOCK_FRAMES_MASK"]
    await apb.write(regs["DLD_REG_ACQ_SEARCH"],
                    search | 2 << regs["DLD_ACQ_SEARCH_RELOCK_FRAMES_SHIFT"])
    await apb.write(regs["DLD_REG_FE_RRC"], 1 << regs["DLD_FE_RRC_RRC_TAPS_SHIFT"])
    mode_active = await apb.read(regs["DLD_REG_MODE_ACTIVE"])
    await apb.write(regs["DLD_REG_CTRL"], regs["DLD_CTRL_RX_ENABLE_MASK"]
                    | regs["DLD_CTRL_AUTO_MODE_MASK"])
    enabled = int(dut.core_cycles.value)
    cocotb.start_soon(monitor.run())
    bench.arm_watchdog((RELOCK_FRAMES + 2) * frame)
    await bench.play(RELOCK_SEED)
    dut._log.info(f"MODE_ACTIVE {mode_active:#010x} at the enable")

    # Two returns to the search
    relocks, waited = await poll_counter(bench, "DLD_REG_CNT_RELOCK", 2, 12 * frame)
    assert relocks >= 2, f"CNT_RELOCK {relocks} after {waited} cycles, two returns expected"
    dut._log.info(f"CNT_RELOCK {relocks} {int(dut.core_cycles.value) - enabled} cycles after "
                  f"the enable, lock {int(dut.lock.value)}")
    delay = random.Random(RELOCK_SEED).randrange(frame)
    await Cycles(dut, delay)

    # Counters and causes just before the stop
    failures = []
    read_from = int(dut.core_cycles.value)
    restarts = await apb.read(regs["DLD_REG_CNT_TDI_RESTART"])
    irq = await apb.read(regs["DLD_REG_IRQ_STATUS"])
    read_to = int(dut.core_cycles.value)
    counts = {name: await apb.read(regs[f"DLD_REG_CNT_{name}"])
              for name in ("RELOCK", "SYNC_LOST", "SI_FAIL", "FRAME_LOST")}
    status = await apb.read(regs["DLD_REG_STATUS"])
    rx_mode = await apb.read(regs["DLD_REG_RX_MODE"])
    dut._log.info(f"stop {delay} cycles after the second return: CNT_TDI_RESTART {restarts}, "
                  f"IRQ_STATUS {irq:#010x}, {counts}, STATUS {status:#010x}, "
                  f"RX_MODE {rx_mode:#010x}")
    stopped, _ = await stop_and_wait_idle(bench, failures)

    # Restarts against the discontinuities recorded up to the read
    start = bench.start_cycles
    low = restarts_given(start, read_from - 1)
    high = restarts_given(start, read_to + 4096)
    dut._log.info(f"CNT_TDI_RESTART {restarts}, the recorded equalizer output gives {low}"
                  + (f" to {high}" if high != low else ""))
    if not low <= restarts <= high:
        failures.append(f"CNT_TDI_RESTART {restarts} before the stop, the recorded "
                        f"discontinuities give {low}" + (f" to {high}" if high != low else ""))
    pending = bool(irq >> regs["DLD_IRQ_TDI_RESTART"] & 1)
    if pending != bool(restarts):
        failures.append(f"IRQ_STATUS.TDI_RESTART {int(pending)} with CNT_TDI_RESTART {restarts}")

    # Mode of every data symbol up to the stop
    for name, layout, where in (("fdi_tdi", EQ_TDI, "into"), ("tdi_demap", TDI_DEMAP, "out of")):
        frames, wrong = frames_in_mode(name, layout, start, stopped, TAG_MODE)
        dut._log.info(f"{frames} frames {where} the deinterleaver, {len(wrong)} in another mode")
        if not frames:
            failures.append(f"no frame {where} the deinterleaver before the stop")
        if wrong:
            number, cycle, found = wrong[0]
            failures.append(f"{len(wrong)} of {frames} frames {where} the deinterleaver in "
                            f"another mode than their tag's ({mode_text(TAG_MODE)}), "
                            f"the first, frame {number} at cycle {cycle}, in {mode_text(found)}")

    failures += [f"TS: {error}" for error in monitor.errors[:5]]
    if int(dut.watchdog_expired.value):
        failures.append("watchdog expired")
    assert not failures, failures


async def poll_counter(bench, register, target, limit):
    """Counter value once it reaches target, or the last value read, with
    the cycles waited."""
    dut = bench.dut
    start = int(dut.core_cycles.value)
    value = 0
    while int(dut.core_cycles.value) - start < limit:
        value = await bench.apb.read(bench.regs[register])
        if value >= target:
            break
        await Cycles(dut, 16_384)
    return value, int(dut.core_cycles.value) - start


# ============================================================================
# Stop and restart in a 4QAM-NR stream
# ============================================================================
NR_FRAMES = 18
NR_SNR_DB = 28.0
NR_OFFSET_HZ = 20e3
STOP_AFTER_ENABLE = 2_500_000

# One codeword of rate 0.8 carries four packets
NR_GOOD_AFTER = 4


async def stop_in_nr_stream(dut, carrier, seed):
    """4QAM-NR rate 0.8 PN420 at M = 1, 28 dB and a seeded carrier offset
    within 20 kHz, PHASE_FAIL_COUNT 1. RX_ENABLE is cleared 2.5 million
    cycles after the enable, the block must be idle within the bound, and
    RX_ENABLE set again must decode correct packets. The packet ledger runs
    across the stop."""
    regs = Registers()
    mode = tx.TxMode(hdr_mode=0, carrier=carrier, qam=tables.QAM_4NR, rate=tables.RATE_08,
                     tdi_m=1)
    frame = FRAME_CYCLES[0]
    offset_hz = random.Random(seed).uniform(-NR_OFFSET_HZ, NR_OFFSET_HZ)
    sender, i_samples, q_samples = harness.make_stream(mode, NR_FRAMES, seed, NR_SNR_DB,
                                                       offset_hz=offset_hz)
    harness.write_samples(seed, i_samples, q_samples)
    bench = Bench(dut, seed=seed)
    bench.regs = regs
    bench.mode = mode
    monitor = TimedMonitor(dut, sender.packets, allow_gaps=True)

    await bench.reset()
    await bench.load_tables(bch_t=mode.bch_t, test_m=mode.test_m)
    await bench.apb.write(regs["DLD_REG_DEMAP"], 1 << regs["DLD_DEMAP_PHASE_FAIL_COUNT_SHIFT"])
    await configure(bench, regs, mode)
    enabled = bench.enabled_at[-1]
    dut.ts_stall_level.value = 32
    cocotb.start_soon(monitor.run())
    bench.arm_watchdog(int(1.5 * NR_FRAMES * frame) + 200_000)
    await bench.play(seed)
    dut._log.info(f"carrier offset {offset_hz / 1e3:.1f} kHz")

    # The stop falls 2.5 million cycles after the enable, while the first
    # codewords are decoded and the demapper takes the symbols of a readout
    await Cycles(dut, STOP_AFTER_ENABLE - (int(dut.core_cycles.value) - enabled))
    failures = []
    status = await bench.apb.read(regs["DLD_REG_STATUS"])
    dut._log.info(f"stop {int(dut.core_cycles.value) - enabled} cycles after the enable, "
                  f"{monitor.received} packets, {monitor.good} correct, STATUS {status:#010x}")
    stopped, taken = await stop_and_wait_idle(bench, failures)
    if taken is None:
        assert False, failures

    # Enable again on the running stream
    await configure(bench, regs, mode)
    again = bench.enabled_at[-1]
    await bench.wait_played()
    await harness.wait_drained(dut, harness.DRAIN_QUIET_CYCLES, 2 * frame)
    good_after = monitor.correct_after(again)
    first_after = next((cycle for (data, error), cycle in zip(monitor.seen, monitor.cycles)
                        if cycle > again and not error and data in monitor.lookup), None)
    if first_after is not None:
        dut._log.info(f"first correct packet {(first_after - again) / frame:.1f} frames after "
                      f"the second enable")
    dut._log.info(f"TS: {monitor.received} packets, {monitor.good} correct, "
                  f"{len(monitor.after(stopped))} after the stop, {good_after} correct after "
                  f"the second enable, {monitor.flagged} flagged")
    if good_after < NR_GOOD_AFTER:
        failures.append(f"{good_after} correct packets after the second enable, at least "
                        f"{NR_GOOD_AFTER} expected")
    failures += [f"TS: {error}" for error in monitor.errors[:5]]
    failures += await ledger.check_stream(bench, monitor)
    if int(dut.watchdog_expired.value):
        failures.append("watchdog expired")
    assert not failures, failures


@cocotb.test()
async def stop_in_nr_stream_mc(dut):
    """The 4QAM-NR stop in multi-carrier mode."""
    await stop_in_nr_stream(dut, 0, 82)


@cocotb.test()
async def stop_in_nr_stream_sc(dut):
    """The 4QAM-NR stop in single-carrier mode."""
    await stop_in_nr_stream(dut, 1, 83)

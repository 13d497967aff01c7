# ============================================================================
# test_top_restart.py : timing loop restart at each input sample phase
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import harness
import ledger
import replay
import stream
from harness import Cycles, TimedMonitor, tables, tx
from dld_model import ctrl
from stream import FRAME_CYCLES, configure, run_stream

MODE = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
SAMPLES_PER_SYMBOL = 4
MIN_GOOD_AFTER = 6

# Core reset placement
CORE_FRAMES = 17
CORE_SEED = 27
CORE_RESET_AT = 5 * FRAME_CYCLES[0]
CORE_RESET_CYCLES = 16

# The enable is written a few core cycles after a tuner clock edge, so that
# the sample taken at that edge is drained while the receiver is stopped and
# the next one is the first that the front end keeps. The window keeps the
# write clear of both edges by more than the FIFO's synchronizer delay.
ENABLE_LAG = 6
ENABLE_WINDOW = (4, 14)

# Core cycles added to CORE_RESET_AT for each sample phase of the restart,
# found from the sample index at the enable and checked by every run
CORE_OFFSETS = {0: 20, 1: 40, 2: 60, 3: 0}

# Tuner reset placement: asserted at a fixed core cycle, once locked, and
# held for the number of tuner cycles that gives each shift
TUNER_FRAMES = 17
TUNER_SEED = 28
TUNER_RESET_AT = 7 * FRAME_CYCLES[0] + FRAME_CYCLES[0] // 2
TUNER_LENGTHS = {0: 9, 1: 10, 2: 11, 3: 8}


# ============================================================================
# Stimulus and records
# ============================================================================
def sample_phase(first_sample):
    """Input sample phase, in tuner samples modulo 4, of a restart whose
    first kept sample has this index in the played file. The stream starts
    at sample 0 with its on-time outputs on the symbol instants, so phase 0
    is the phase that the stream starts with and 2 puts the mid samples
    there."""
    return first_sample % SAMPLES_PER_SYMBOL


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def grid_moves(first_cycle, marks, initial_step=None):
    """Move of the resampler's output grid, in symbols, from first_cycle to
    each cycle of marks. Each timing step counts for the two spacings after
    an on-time output (front end specification, section 4.3). The step is
    taken as recorded at each fe_acq on-time output, which lags the
    resampler by the matched filter, so the figures are close but not exact.
    The step at first_cycle is initial_step, or the last one recorded before
    it."""
    last_cycle = max(marks)
    if initial_step is None:
        before = replay.read_record("acq_fe_ctl", 0, first_cycle)
        initial_step = replay.fields(before[-1][1], replay.ACQ_FE_CTL)["timing_step"] \
            if before else 0
    steps = [(first_cycle, initial_step)]
    steps += [(cycle, replay.fields(value, replay.ACQ_FE_CTL)["timing_step"])
              for cycle, value in replay.read_record("acq_fe_ctl", first_cycle + 1, last_cycle)]
    outputs = [cycle for cycle, value in replay.read_record("fe_acq", first_cycle, last_cycle)
               if replay.fields(value, replay.FE_ACQ)["on_time"]]
    moves, total, index = [], 0.0, 0
    pending = sorted(marks)
    for cycle in outputs:
        while pending and cycle > pending[0]:
            moves.append(total)
            pending.pop(0)
        while index + 1 < len(steps) and steps[index + 1][0] <= cycle:
            index += 1
        total += 2 * signed(steps[index][1], 24) / 2 ** 24 / SAMPLES_PER_SYMBOL
    return moves + [total] * len(pending)


def frames_after(cycle, start):
    return None if cycle is None else (cycle - start) / FRAME_CYCLES[0]


def packets_after_gap(monitor, cycle):
    """Correct packets delivered after a core cycle, counted from the first
    one that follows a gap in the sent sequence. A tuner reset loses
    samples, so the packets of frames received before it that are still in
    the chain at the release continue the sequence, and only those of frames
    received after it follow a gap."""
    position, fresh, good = None, False, 0
    for (data, error), at in zip(monitor.seen, monitor.cycles):
        index = monitor.lookup.get(data)
        if at > cycle and position is not None and index is not None and index > position:
            fresh = True
        if fresh and not error and index is not None:
            good += 1
        if index is not None:
            position = index + 1
        elif position is not None:
            position += 1
    return good


def describe(cycle, start):
    return "never" if cycle is None else f"cycle {cycle} ({frames_after(cycle, start):.2f} frames)"


async def watch_relock(bench, marks, restart):
    """Core cycles of the first SYNC_FOUND and the first rise of lock after a
    restart. SYNC_FOUND is the only cause enabled, so irq shows it."""
    regs, apb = bench.regs, bench.apb
    marks["restart"] = restart
    await apb.write(regs["DLD_REG_IRQ_STATUS"], ctrl.irq_bit("SYNC_FOUND"))
    await apb.write(regs["DLD_REG_IRQ_ENABLE"], ctrl.irq_bit("SYNC_FOUND"))
    cocotb.start_soon(_relock(bench.dut, marks))


async def _relock(dut, marks):
    if not int(dut.irq.value):
        await RisingEdge(dut.irq)
    marks["sync"] = int(dut.core_cycles.value)
    if not int(dut.lock.value):
        await RisingEdge(dut.lock)
    marks["lock"] = int(dut.core_cycles.value)


# ============================================================================
# Stream and checks
# ============================================================================
async def guarded(dut, name, frames, seed, disturb):
    """run_stream with packet times kept, whose failures are returned so that
    the checks of the restart still run."""
    saved = stream.TsMonitor
    stream.TsMonitor = TimedMonitor
    TimedMonitor.instances.clear()
    try:
        await run_stream(dut, name, MODE, frames, seed, MIN_GOOD_AFTER, disturb=disturb,
                         core_restart=name.startswith("core"))
        failures = []
    except AssertionError as error:
        failures = [str(error)]
    finally:
        stream.TsMonitor = saved
    return failures, (TimedMonitor.instances[-1] if TimedMonitor.instances else None)


def report_restart(dut, name, label, phase, marks, monitor, failures):
    """Adds a failure for too few packets after the restart, logs the
    restart's figures and writes them as one line of results."""
    restart = marks["restart"]
    if monitor is None:
        good = 0
    elif label == "shift":
        good = packets_after_gap(monitor, restart)
    else:
        good = monitor.correct_after(restart)
    moves = grid_moves(restart, [restart + n * FRAME_CYCLES[0] for n in (1, 2, 3, 4)],
                       initial_step=0 if label == "phase" else None)
    if label == "shift":
        grid = grid_moves(0, [marks["reset"]], initial_step=0)[0]
        dut._log.info(f"{name}: resampler grid {grid:+.3f} symbol from the stream's start at "
                      f"the tuner reset")
    dut._log.info(f"{name}: {label} {phase}, frame sync {describe(marks.get('sync'), restart)}, "
                  f"lock {describe(marks.get('lock'), restart)}, {good} correct packets after "
                  f"the restart")
    dut._log.info(f"{name}: resampler grid moved by "
                  + ", ".join(f"{move:+.3f}" for move in moves)
                  + " symbol 1 to 4 frames after the restart")
    if good < MIN_GOOD_AFTER:
        failures.append(f"{good} correct packets after the restart at {label} {phase}, at least "
                        f"{MIN_GOOD_AFTER} expected")
    verdict = "fail" if failures else "pass"
    sync, lock = marks.get("sync"), marks.get("lock")
    with (harness.build_dir() / "restart.txt").open("a") as record:
        record.write(f"{name} {label}={phase} restart={restart} "
                     f"sync={sync - restart if sync else 'none'} "
                     f"lock={lock - restart if lock else 'none'} good={good} "
                     f"moves={','.join(f'{move:+.3f}' for move in moves)} {verdict}\n")


PLACEMENTS = {"phase": ("core reset", "CORE_OFFSETS"), "shift": ("tuner reset", "TUNER_LENGTHS")}


def finish_restart(dut, name, label, placed, marks, monitor, failures):
    """Ends a restart test: the restart must have come inside the stream and
    at the phase or shift it was placed for, and its figures are reported
    and checked."""
    event, table = PLACEMENTS[label]
    if "phase" not in marks:
        failures.append(f"the stream ended before the {event}")
        assert not failures, failures
    if marks["phase"] != placed:
        failures.append(f"{label} {marks['phase']} after the {event}, placed for {placed}: "
                        f"{table} no longer gives each {label}")
    report_restart(dut, name, label, marks["phase"], marks, monitor, failures)
    assert not failures, failures


# ============================================================================
# Core reset alone
# ============================================================================
async def core_reset_at_phase(dut, phase):
    """A core reset alone in mid-stream, placed so that the front end
    restarts at the given input sample phase: reset, an access in the first
    cycle after it, table reload and configuration, then the enable. The
    phase is that of the sample on the tuner port when the enable write
    completes, which is the first sample that the front end keeps."""
    name = f"core_reset_phase_{phase}"
    failures = []
    marks = {}

    async def disturb(bench):
        regs, apb = bench.regs, bench.apb
        await Cycles(dut, CORE_RESET_AT + CORE_OFFSETS[phase])
        ledger.mark_reset(bench, await ledger.read_counts(bench))
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, CORE_RESET_CYCLES)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        marks["reset"] = int(dut.core_cycles.value)
        data = await apb.read(harness.UNMAPPED_REGION << 12, error_expected=True)
        if data:
            failures.append(f"unmapped read in the first cycle after rst_n returned {data:#x}")
        await bench.load_tables(bch_t=MODE.bch_t, test_m=MODE.test_m)
        await configure(bench, regs, MODE, enable=False)

        # Enable clear of the tuner clock edges
        await RisingEdge(dut.adc_clk)
        edge = int(dut.core_cycles.value)
        await ClockCycles(dut.clk, ENABLE_LAG)
        await apb.write(regs["DLD_REG_CTRL"], regs["DLD_CTRL_RX_ENABLE_MASK"]
                        | regs["DLD_CTRL_AUTO_MODE_MASK"])
        written = int(dut.core_cycles.value)
        first_sample = int(dut.player_count.value) - 1
        bench.enabled_at.append(written)
        marks["first_sample"] = first_sample
        marks["phase"] = sample_phase(first_sample)
        dut._log.info(f"{name}: core reset {CORE_RESET_AT + CORE_OFFSETS[phase]} cycles into the "
                      f"stream, enable written {written - edge} cycles after a tuner edge, "
                      f"first sample kept {first_sample}, phase {marks['phase']}")
        if not ENABLE_WINDOW[0] <= written - edge <= ENABLE_WINDOW[1]:
            failures.append(f"enable written {written - edge} cycles after a tuner edge, outside "
                            f"{ENABLE_WINDOW}, so the first sample kept is not known")
        await watch_relock(bench, marks, written)

    failures_stream, monitor = await guarded(dut, name, CORE_FRAMES, CORE_SEED, disturb)
    finish_restart(dut, name, "phase", phase, marks, monitor, failures + failures_stream)


@cocotb.test()
async def core_reset_phase_0(dut):
    """Restart at the sample phase that the stream starts with."""
    await core_reset_at_phase(dut, 0)


@cocotb.test()
async def core_reset_phase_1(dut):
    """Restart a quarter symbol late."""
    await core_reset_at_phase(dut, 1)


@cocotb.test()
async def core_reset_phase_2(dut):
    """Restart half a symbol late, with the mid samples on the symbol
    instants."""
    await core_reset_at_phase(dut, 2)


@cocotb.test()
async def core_reset_phase_3(dut):
    """Restart three quarters of a symbol late."""
    await core_reset_at_phase(dut, 3)


# ============================================================================
# Tuner reset alone
# ============================================================================
async def tuner_reset_with_shift(dut, shift):
    """A tuner reset alone once locked, held so that the first sample written
    after it moves the samples by the given number of tuner samples, modulo
    4, against the loop, which keeps running. The first sample written is
    that of the third rising tuner clock edge after the release (interface
    specification, section Clocks and resets)."""
    name = f"tuner_reset_shift_{shift}"
    failures = []
    marks = {}

    async def disturb(bench):
        await Cycles(dut, TUNER_RESET_AT)
        if not int(dut.lock.value):
            failures.append(f"lock low at the tuner reset, {TUNER_RESET_AT} cycles into the "
                            f"stream")
        await FallingEdge(dut.adc_clk)
        dut.adc_rst_n.value = 0
        marks["reset"] = int(dut.core_cycles.value)
        await ClockCycles(dut.adc_clk, TUNER_LENGTHS[shift])
        await FallingEdge(dut.adc_clk)
        dut.adc_rst_n.value = 1
        released = int(dut.core_cycles.value)
        first_sample = int(dut.player_count.value) + 1
        marks["first_sample"] = first_sample
        marks["phase"] = sample_phase(first_sample)
        dut._log.info(f"{name}: tuner reset {TUNER_RESET_AT} cycles into the stream for "
                      f"{TUNER_LENGTHS[shift]} tuner cycles, first sample written "
                      f"{first_sample}, shift {marks['phase']}")
        await watch_relock(bench, marks, released)

    failures_stream, monitor = await guarded(dut, name, TUNER_FRAMES, TUNER_SEED, disturb)
    finish_restart(dut, name, "shift", shift, marks, monitor, failures + failures_stream)


@cocotb.test()
async def tuner_reset_shift_0(dut):
    """Samples back on the loop's own sample phase."""
    await tuner_reset_with_shift(dut, 0)


@cocotb.test()
async def tuner_reset_shift_1(dut):
    """Samples moved a quarter symbol against the loop."""
    await tuner_reset_with_shift(dut, 1)


@cocotb.test()
async def tuner_reset_shift_2(dut):
    """Samples moved half a symbol, onto the detector's unstable zero."""
    await tuner_reset_with_shift(dut, 2)


@cocotb.test()
async def tuner_reset_shift_3(dut):
    """Samples moved three quarters of a symbol against the loop."""
    await tuner_reset_with_shift(dut, 3)

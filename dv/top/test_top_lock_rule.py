# ============================================================================
# test_top_lock_rule.py : lock rule, relock and the MER register
# ============================================================================

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

import harness
from harness import Bench, Cycles, Registers, TsMonitor, tables, tx
from stream import FRAME_CYCLES, configure

SEED = 91
FRAME_RATE_HZ = 1800.0          # 7.56 MHz / 4,200 symbols, one turn per PN420 frame
LOCK_LIMIT = 30
POLLS_PER_FRAME = 4
# A frame received one turn off should read near 0 dB, and a locked 16QAM
# frame at 25 dB reads 18 to 25 dB, so the MER checks use a floor between
MER_FLOOR_Q8 = 10 * 256


class UndecidedSiTransmitter(tx.Transmitter):
    """Sends, in place of the SI pattern, a 72-bit word at a Hamming distance
    of at least 28 from every loaded pattern, so no SI decision finds one."""

    def body(self, data, si_pattern, carrier=None):
        carrier = self.mode.carrier if carrier is None else carrier
        symbols = np.concatenate([self.undecided_si() / np.sqrt(2), data])
        if carrier == 1:
            return symbols
        carriers = np.zeros(tables.BODY_LEN, dtype=complex)
        carriers[self.perm] = symbols
        return np.fft.ifft(carriers) * np.sqrt(tables.BODY_LEN)

    def undecided_si(self):
        """The word is kept between 28 and 44 from every pattern, so that its
        complement is as far from them."""
        patterns = tables.si_patterns()
        rng = np.random.default_rng(SEED)
        while True:
            bits = rng.integers(0, 2, 2 * tables.SI_LEN).astype(np.uint8)
            distances = np.count_nonzero(patterns != bits[None, :], axis=1)
            if distances.min() >= 28 and distances.max() <= 44:
                break
        return (1 - 2.0 * bits[0::2]) + 1j * (1 - 2.0 * bits[1::2])


def relock_search_word(regs, relock_frames):
    """ACQ_SEARCH as the stream tests write it, with the given RELOCK_FRAMES."""
    return (0x4000 << regs["DLD_ACQ_SEARCH_SEARCH_THRESH_SHIFT"]
            | 3 << regs["DLD_ACQ_SEARCH_CONFIRM_FRAMES_SHIFT"]
            | 4 << regs["DLD_ACQ_SEARCH_LOSS_FRAMES_SHIFT"]
            | 1 << regs["DLD_ACQ_SEARCH_MEDIUM_AVG_FRAMES_SHIFT"]
            | relock_frames << regs["DLD_ACQ_SEARCH_RELOCK_FRAMES_SHIFT"])


class LockWatch:
    """Reads STATUS at every rise of lock and keeps every rise and fall."""

    def __init__(self, bench, regs):
        self.bench = bench
        self.regs = regs
        self.rises = []
        self.falls = []
        self.failures = []

    async def run(self):
        dut = self.bench.dut
        need = (self.regs["DLD_STATUS_FRAME_SYNC_MASK"] | self.regs["DLD_STATUS_SI_LOCK_MASK"]
                | self.regs["DLD_STATUS_CARRIER_LOCK_MASK"])
        while True:
            await RisingEdge(dut.lock)
            self.rises.append(int(dut.core_cycles.value))
            status = await self.bench.apb.read(self.regs["DLD_REG_STATUS"])
            if status & need != need and int(dut.lock.value):
                self.failures.append(f"lock high with STATUS {status:#010x} at cycle "
                                     f"{self.rises[-1]}")
            while int(dut.lock.value):
                await Cycles(dut, 1000)
            self.falls.append(int(dut.core_cycles.value))


async def start_stream(dut, regs, sender, frames, steps=(), relock_frames=None):
    """Writes the sample file of the sender's stream through the channel at
    25 dB and +150 kHz, configures and starts the player."""
    mode = sender.mode
    samples = tx.shape(sender.symbols(frames))
    samples = samples * np.exp(2j * np.pi * 150e3 * np.arange(samples.size)
                               / harness.channel.SAMPLE_RATE)
    i_samples, q_samples = harness.receive(samples, SEED, snr_db=25.0, steps=steps)
    harness.write_samples(SEED, i_samples, q_samples)
    bench = Bench(dut, seed=SEED)
    bench.regs = regs
    bench.mode = mode
    await bench.reset()
    reset_value = await bench.apb.read(regs["DLD_REG_ACQ_SEARCH"])
    await bench.load_tables(bch_t=mode.bch_t, test_m=mode.test_m)
    await configure(bench, regs, mode)
    if relock_frames is not None:
        await bench.apb.write(regs["DLD_REG_ACQ_SEARCH"], relock_search_word(regs, relock_frames))
    bench.arm_watchdog((frames + 2) * FRAME_CYCLES[mode.hdr_mode])
    await bench.play(SEED)
    return bench, reset_value


async def read_counter(bench, regs, name):
    return await bench.apb.read(regs[f"DLD_REG_CNT_{name}"])


# ============================================================================
# SI never decided
# ============================================================================
async def si_undecided(dut, relock_frames, frames):
    """PN420 16QAM at 25 dB from +150 kHz whose SI never matches a pattern.
    Returns the bench, the lock watch, the ACQ_SEARCH reset value and the
    relock, sync loss and SI failure counts at the end, with the MER
    register read each quarter frame."""
    regs = Registers()
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    sender = UndecidedSiTransmitter(mode, seed=SEED)
    bench, reset_value = await start_stream(dut, regs, sender, frames,
                                            relock_frames=relock_frames)
    watch = LockWatch(bench, regs)
    cocotb.start_soon(watch.run())
    mers = set()
    sync_seen = 0
    frame = FRAME_CYCLES[0]
    for _ in range(frames * POLLS_PER_FRAME):
        await Cycles(dut, frame // POLLS_PER_FRAME)
        mers.add(await bench.apb.read(regs["DLD_REG_MER"]) & 0xFFFF)
        status = await bench.apb.read(regs["DLD_REG_STATUS"])
        sync_seen += bool(status & regs["DLD_STATUS_FRAME_SYNC_MASK"])
    counts = {name: await read_counter(bench, regs, name)
              for name in ("RELOCK", "SYNC_LOST", "SI_FAIL")}
    status = await bench.apb.read(regs["DLD_REG_STATUS"])
    figure = (f"RELOCK_FRAMES {relock_frames}: counters {counts}, lock rises "
              f"{len(watch.rises)}, polls in frame sync {sync_seen}, MER values {sorted(mers)}, "
              f"STATUS {status:#010x}")
    dut._log.info(figure)
    (harness.build_dir() / "lock.txt").write_text(f"{harness.build_dir().name}: {figure}\n")
    return bench, watch, reset_value, counts, mers, sync_seen, status


@cocotb.test()
async def si_undecided_relocks(dut):
    """With RELOCK_FRAMES 4 the receiver keeps finding frame sync and
    returning to the search. Lock never rises, the MER register stays zero,
    CNT_RELOCK counts two or three returns in 20 frames (each needs four
    frames in sync and three to confirm the next), every return is also a
    loss of frame sync, and each stretch in sync counts an SI failure."""
    regs = Registers()
    frames = 20
    bench, watch, reset_value, counts, mers, sync_seen, _ = await si_undecided(dut, 4, frames)
    failures = list(watch.failures)
    reset_field = reset_value >> regs["DLD_ACQ_SEARCH_RELOCK_FRAMES_SHIFT"] & 0xF
    if reset_value != 0xC1434000:
        failures.append(f"ACQ_SEARCH reset value {reset_value:#010x}, RELOCK_FRAMES {reset_field}")
    read_back = await bench.apb.read(regs["DLD_REG_ACQ_SEARCH"])
    if read_back != relock_search_word(regs, 4):
        failures.append(f"ACQ_SEARCH reads {read_back:#010x} after the write")
    if watch.rises:
        failures.append(f"lock rose {len(watch.rises)} times without a decided SI")
    if mers != {0}:
        failures.append(f"MER register read {sorted(mers)} without lock")
    if not 2 <= counts["RELOCK"] <= frames // (4 + 3):
        failures.append(f"CNT_RELOCK {counts['RELOCK']} in {frames} frames")
    if counts["SYNC_LOST"] < counts["RELOCK"]:
        failures.append(f"CNT_SYNC_LOST {counts['SYNC_LOST']} below CNT_RELOCK")
    if counts["SI_FAIL"] < counts["RELOCK"]:
        failures.append(f"CNT_SI_FAIL {counts['SI_FAIL']} for {counts['RELOCK']} returns")
    if not sync_seen:
        failures.append("frame sync never seen")
    assert not failures, failures


@cocotb.test()
async def si_undecided_relock_off(dut):
    """With RELOCK_FRAMES 0 the rule is off: frame sync, once found, holds to
    the end of 14 frames without lock, and CNT_RELOCK and CNT_SYNC_LOST stay
    zero."""
    regs = Registers()
    _, watch, _, counts, mers, sync_seen, status = await si_undecided(dut, 0, 14)
    failures = list(watch.failures)
    if watch.rises:
        failures.append(f"lock rose {len(watch.rises)} times without a decided SI")
    if counts["RELOCK"] or counts["SYNC_LOST"]:
        failures.append(f"counters {counts} with the rule off")
    if not status & regs["DLD_STATUS_FRAME_SYNC_MASK"]:
        failures.append(f"no frame sync at the end, STATUS {status:#010x}")
    if mers != {0}:
        failures.append(f"MER register read {sorted(mers)} without lock")
    if counts["SI_FAIL"] < 8:
        failures.append(f"CNT_SI_FAIL {counts['SI_FAIL']}")
    assert sync_seen and not failures, failures


# ============================================================================
# Fine carrier loop one frame rate off
# ============================================================================
@cocotb.test()
async def frame_rate_step_relocks(dut):
    """PN420 16QAM at 25 dB from +150 kHz with RELOCK_FRAMES at its reset
    value of 12. Once locked, the carrier steps by the frame rate (1.8 kHz)
    at the start of header 9, which the fine loop measures once a frame and
    cannot see, so it keeps carrier lock while every SI fails. Lock must fall,
    the receiver must return to the search once (CNT_RELOCK 1) and lock again
    within 30 frames of the step, and no unflagged packet may be wrong. The
    MER register reads zero before the first lock, keeps the value of a
    locked frame while lock is low, and reads a locked frame's value after
    the relock."""
    regs = Registers()
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    step_header = 9
    frames = step_header + LOCK_LIMIT + 4
    frame_len = tables.HDR_LEN[0] + tables.BODY_LEN
    step_sample = tx.SPS * step_header * frame_len
    sender = tx.Transmitter(mode, seed=SEED)
    bench, _ = await start_stream(dut, regs, sender, frames,
                                  steps=[(step_sample, 0.0, FRAME_RATE_HZ)], relock_frames=12)
    monitor = TsMonitor(dut, sender.packets, allow_gaps=True)
    cocotb.start_soon(monitor.run())
    watch = LockWatch(bench, regs)
    cocotb.start_soon(watch.run())
    frame = FRAME_CYCLES[0]
    start = bench.start_cycles
    step_cycle = start + step_header * frame

    failures = []
    mer_log = []
    while int(dut.core_cycles.value) < start + (frames - 1) * frame:
        await Cycles(dut, frame // POLLS_PER_FRAME)
        mer = await bench.apb.read(regs["DLD_REG_MER"]) & 0xFFFF
        mer_log.append((int(dut.core_cycles.value), bool(int(dut.lock.value)), mer))
    relocks = await read_counter(bench, regs, "RELOCK")
    failures += watch.failures

    # Lock before the step, a fall after it and a rise again within 30 frames
    before = [c for c in watch.rises if c < step_cycle]
    falls = [c for c in watch.falls if c > step_cycle]
    again = [c for c in watch.rises if falls and c > falls[0]]
    figure = (f"lock rises at {[round((c - start) / frame, 1) for c in watch.rises]} and falls "
              f"at {[round((c - start) / frame, 1) for c in watch.falls]} frames, step at "
              f"{step_header}, CNT_RELOCK {relocks}, {monitor.good} packets correct, "
              f"{monitor.flagged} flagged")
    dut._log.info(figure)
    (harness.build_dir() / "lock.txt").write_text(f"{harness.build_dir().name}: {figure}\n")
    if not before:
        failures.append("no lock before the step")
    if not falls:
        failures.append("lock did not fall after the frame-rate step")
    elif not again or again[0] - step_cycle > LOCK_LIMIT * frame:
        failures.append("no lock again within 30 frames of the step")
    if relocks != 1:
        failures.append(f"CNT_RELOCK {relocks}, one return expected")

    # MER register from lock on
    first_rise = watch.rises[0] if watch.rises else None
    early = [mer for cycle, _, mer in mer_log if first_rise is None or cycle < first_rise]
    if any(early):
        failures.append(f"MER register {max(early)} before the first lock")
    held = None
    for cycle, locked, mer in mer_log:
        if falls and cycle > falls[0] and not locked and (not again or cycle < again[0]):
            held = mer if held is None else held
            if mer != held:
                failures.append(f"MER register changed from {held} to {mer} while unlocked")
                break
    if held is not None and held < MER_FLOOR_Q8:
        failures.append(f"MER register {held / 256:.2f} dB held from the locked frames")
    late = [mer for cycle, locked, mer in mer_log if again and cycle > again[0] + 2 * frame]
    if not late or min(late) < MER_FLOOR_Q8:
        failures.append(f"MER register after relock {[m / 256 for m in late]}")

    failures += [f"TS: {error}" for error in monitor.errors[:10]]
    if monitor.good < 12:
        failures.append(f"{monitor.good} packets correct")
    assert not failures, failures

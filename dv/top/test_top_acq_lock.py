# ============================================================================
# test_top_acq_lock.py : frames from the first sample to lock
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge, First, RisingEdge

import harness
import replay
from harness import Bench, Cycles, Registers, tables, tx
from stream import FRAME_CYCLES, configure

LOCK_LIMIT = 30

# Frames played on after lock, so that the fine loop has settled when the
# residual is taken
SETTLE_FRAMES = 2


def carrier_figure(bench, hdr_mode, end_cycle):
    """The carrier at the fine loop's start, from the steering and ring
    records: frames from the medium (or alias) step to the first fine
    update that moved the NCO, and the residual that the medium and alias
    stages left, taken as the NCO frequency at end_cycle, two frames after
    lock, less the one they left."""
    history = replay.carrier_history(bench.start_cycles, end_cycle)
    sync = replay.last_sync_cycle(bench.start_cycles, end_cycle)
    stages = None if sync is None else replay.carrier_stages(history, hdr_mode, sync)
    if stages is None:
        return None, "no fine update recorded"
    frame = FRAME_CYCLES[hdr_mode]
    residual = (history[-1][1] - stages["held"]) * replay.NCO_HZ
    alias = "alias stepped" if stages["alias"] else "no alias step"
    if stages["fine_cycle"] is None:
        return stages, f"{alias}, no fine update moved the NCO, residual {residual:+.0f} Hz"
    after = (stages["fine_cycle"] - stages["medium_cycle"]) / frame
    return stages, (f"{alias}, first fine update that moved the NCO {after:.2f} frames after "
                    f"the medium step, residual {residual:+.0f} Hz")


async def frames_to_lock(dut, name, hdr_mode, seed, offset_hz=0.0, ppm=0.0, profile="awgn",
                         snr_db=25.0):
    """Plays a 16QAM rate 0.6 stream and measures the core cycles from the
    start of the player to the rise of lock, in frames of the header mode.
    The figure goes to lock.txt of the suite. Lock must rise within 30
    frames with SI decoded."""
    regs = Registers()
    mode = tx.TxMode(hdr_mode=hdr_mode, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    bench = Bench(dut, seed=seed)
    _, i_samples, q_samples = harness.make_stream(mode, LOCK_LIMIT + 2, seed, snr_db, profile,
                                                  offset_hz, ppm)
    harness.write_samples(seed, i_samples, q_samples)
    dut.adc_ppm_milli.value = int(round(ppm * 1000))
    bench.regs = regs
    bench.mode = mode

    await bench.reset()
    await bench.load_tables(bch_t=mode.bch_t, test_m=mode.test_m)
    await configure(bench, regs, mode)
    frame = FRAME_CYCLES[hdr_mode]
    bench.arm_watchdog((LOCK_LIMIT + 1 + SETTLE_FRAMES) * frame)
    await bench.play(seed)
    start = int(dut.core_cycles.value)
    await First(RisingEdge(dut.lock), RisingEdge(dut.watchdog_expired))
    end = int(dut.core_cycles.value)
    frames = (end - start) / frame
    locked = bool(int(dut.lock.value))
    figure = f"{frames:.1f} frames" if locked else f"no lock within {frames:.1f} frames"
    settle = SETTLE_FRAMES * frame
    await Cycles(dut, settle)
    stages, carrier = carrier_figure(bench, hdr_mode, end + settle)
    dut._log.info(f"{name}: {figure}, {carrier}")
    (harness.build_dir() / "lock.txt").write_text(f"{name} {figure}, {carrier}\n")
    assert locked, f"no lock within {frames:.1f} frames"
    assert stages is not None, "lock without a fine carrier update"
    status = await bench.apb.read(regs["DLD_REG_STATUS"])
    assert status & regs["DLD_STATUS_SI_LOCK_MASK"], f"lock without SI_LOCK, STATUS {status:#010x}"
    assert frames <= LOCK_LIMIT, f"lock after {frames:.1f} frames"


@cocotb.test()
async def lock_pn420_minus_150khz(dut):
    await frames_to_lock(dut, "lock_pn420_minus_150khz", 0, 51, offset_hz=-150e3)


@cocotb.test()
async def lock_pn420_minus_75khz(dut):
    await frames_to_lock(dut, "lock_pn420_minus_75khz", 0, 52, offset_hz=-75e3)


@cocotb.test()
async def lock_pn420_zero(dut):
    await frames_to_lock(dut, "lock_pn420_zero", 0, 53)


@cocotb.test()
async def lock_pn420_plus_75khz(dut):
    await frames_to_lock(dut, "lock_pn420_plus_75khz", 0, 54, offset_hz=75e3)


@cocotb.test()
async def lock_pn420_plus_150khz(dut):
    await frames_to_lock(dut, "lock_pn420_plus_150khz", 0, 55, offset_hz=150e3)


@cocotb.test()
async def lock_pn595_plus_150khz(dut):
    await frames_to_lock(dut, "lock_pn595_plus_150khz", 1, 56, offset_hz=150e3)


@cocotb.test()
async def lock_pn945_minus_150khz(dut):
    await frames_to_lock(dut, "lock_pn945_minus_150khz", 2, 57, offset_hz=-150e3)


@cocotb.test()
async def lock_tuner_100ppm_fast(dut):
    await frames_to_lock(dut, "lock_tuner_100ppm_fast", 0, 58, ppm=100.0)


@cocotb.test()
async def lock_tuner_100ppm_slow(dut):
    await frames_to_lock(dut, "lock_tuner_100ppm_slow", 0, 59, ppm=-100.0)


@cocotb.test()
async def lock_echo_0db_40us(dut):
    await frames_to_lock(dut, "lock_echo_0db_40us", 2, 60, profile="echo_40us")


@cocotb.test()
async def lock_relock_frame_rate_step(dut):
    """PN420 at 0 Hz, and once lock holds, the carrier steps by the frame
    rate (1.8 kHz) at the middle of a header core. The fine loop sees whole
    turns from frame to frame and stays locked one frame rate off, so frame
    sync holds while every SI fails. ACQ_SEARCH.RELOCK_FRAMES (12, the reset
    value) frames later the receiver must return to acquisition, count it in
    CNT_RELOCK and lock again, within 30 frames of the step."""
    name = "lock_relock_frame_rate_step"
    hdr_mode, seed = 0, 61
    frame_len = tables.HDR_LEN[hdr_mode] + tables.BODY_LEN
    step_frame = 9
    core_middle = 82 + 255 // 2
    step_sample = tx.SPS * (step_frame * frame_len + core_middle)
    regs = Registers()
    mode = tx.TxMode(hdr_mode=hdr_mode, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    bench = Bench(dut, seed=seed)
    sender = tx.Transmitter(mode, seed=seed)
    played = step_frame + LOCK_LIMIT + SETTLE_FRAMES + 1
    samples = sender.samples(played)
    i_samples, q_samples = harness.receive(samples, seed,
                                           steps=[(step_sample, 0.0, 7.56e6 / frame_len)])
    harness.write_samples(seed, i_samples, q_samples)
    bench.regs = regs
    bench.mode = mode

    await bench.reset()
    await bench.load_tables(bch_t=mode.bch_t, test_m=mode.test_m)
    await configure(bench, regs, mode)
    frame = FRAME_CYCLES[hdr_mode]
    bench.arm_watchdog((played + 1) * frame)
    await bench.play(seed)
    start = int(dut.core_cycles.value)
    await First(RisingEdge(dut.lock), RisingEdge(dut.watchdog_expired))
    first_lock = (int(dut.core_cycles.value) - start) / frame
    assert int(dut.lock.value), "no first lock"
    assert first_lock < step_frame, f"first lock after {first_lock:.1f} frames, after the step"

    # Lock falls after the step, then rises again after the return
    await First(FallingEdge(dut.lock), RisingEdge(dut.watchdog_expired))
    fell = (int(dut.core_cycles.value) - start) / frame
    assert not int(dut.lock.value), "lock never fell after the step"
    await First(RisingEdge(dut.lock), RisingEdge(dut.watchdog_expired))
    end = int(dut.core_cycles.value)
    relock = (end - start) / frame - step_frame
    locked = bool(int(dut.lock.value))
    settle = SETTLE_FRAMES * frame
    await Cycles(dut, settle)
    returns = await bench.apb.read(regs["DLD_REG_CNT_RELOCK"])
    stages, carrier = carrier_figure(bench, hdr_mode, end + settle)
    figure = (f"first lock {first_lock:.1f} frames, lock fell at {fell:.1f}, "
              + (f"locked again {relock:.1f} frames after the step"
                 if locked else f"no lock within {relock:.1f} frames of the step")
              + f", {returns} returns to acquisition, {carrier}")
    dut._log.info(f"{name}: {figure}")
    (harness.build_dir() / "lock.txt").write_text(f"{name} {figure}\n")
    assert locked, figure
    assert returns >= 1, "lock came back without a return to acquisition"
    assert relock <= LOCK_LIMIT, figure

# ============================================================================
# test_top_acq_lock.py : frames from the first sample to lock
# ============================================================================

import cocotb
from cocotb.triggers import First, RisingEdge

import harness
from harness import Bench, Registers, tables, tx
from stream import FRAME_CYCLES, configure

LOCK_LIMIT = 30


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
    bench.arm_watchdog((LOCK_LIMIT + 1) * frame)
    await bench.play(seed)
    start = int(dut.core_cycles.value)
    await First(RisingEdge(dut.lock), RisingEdge(dut.watchdog_expired))
    frames = (int(dut.core_cycles.value) - start) / frame
    locked = bool(int(dut.lock.value))
    figure = f"{frames:.1f} frames" if locked else f"no lock within {frames:.1f} frames"
    dut._log.info(f"{name}: {figure}")
    (harness.build_dir() / "lock.txt").write_text(f"{name} {figure}\n")
    assert locked, f"no lock within {frames:.1f} frames"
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

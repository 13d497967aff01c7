# ============================================================================
# test_top_acq_enable.py : lock from an enable placed before a header
# ============================================================================

import cocotb
import numpy as np
from cocotb.triggers import First, RisingEdge

import harness
from harness import Bench, Cycles, Registers, TsMonitor, tables, tx
from stream import FRAME_CYCLES, TDI_BASE

# Lock is required within 10 frames of the enable. make lock measures 5.7 to
# 8.2 frames from the first sample, where the search starts as it does at the
# enable here, and the requirement allows 30.
LOCK_FRAMES = 10

# Frames played on after lock, so that the fine loop has settled when the
# carrier is read and the first codewords after lock reach the TS port
AFTER_LOCK_FRAMES = 3
MIN_GOOD_PACKETS = 2

# Fine carrier loop range of the acquisition specification, by header mode
FINE_RANGE_HZ = {0: 900.0, 1: 800.0, 2: 800.0}

# CARRIER_FREQ in turns per front end sample times 2^24, two samples a symbol
FREQ_HZ = 2 * 7.56e6 / 2 ** 24

# Tuner level against the other stream tests. At their level the AGC settles
# below unity gain, and 6 dB lower it rises from unity over the first frame
# after the enable, as after an enable at any input below the AGC target.
LEVEL_DB = -6.0

CORE_PS = 1653
ADC_PS = 1.0e6 / 30.24
SYMBOL_CYCLES = 80

# The channel's clock offset resampler starts half its 16 taps into the
# transmitted stream
RESAMPLER_LEAD = 8


def signed24(value):
    value &= 0xFFFFFF
    return value - (1 << 24) if value & 0x800000 else value


def header_sample(mode, frame, ppm):
    """Index in the sample file of the first symbol of a frame's header."""
    transmitted = tx.SPS * frame * (tables.HDR_LEN[mode.hdr_mode] + tables.BODY_LEN)
    if ppm:
        transmitted = (transmitted - RESAMPLER_LEAD) * (1.0 + ppm * 1e-6)
    return harness.SAMPLE_DELAY + transmitted


def make_stream(mode, frames, seed, snr_db, offset_hz, ppm):
    """The stream of harness.make_stream at the tuner level of LEVEL_DB."""
    sender = tx.Transmitter(mode, seed=seed)
    rng = np.random.default_rng(seed + 1000)
    received = harness.channel.apply(sender.samples(frames), rng, snr_db=snr_db,
                                     offset_hz=offset_hz, ppm=ppm)
    received = np.concatenate([np.zeros(harness.SAMPLE_DELAY, dtype=complex), received])
    i_samples, q_samples = tx.quantize(received, rms=tx.ADC_RMS * 10 ** (LEVEL_DB / 20))
    return sender, i_samples, q_samples


async def configure_near_reset(bench, regs, mode, confirm_frames, relock_frames, forced_mode):
    """Registers at their reset values except the buffer, M, the matched
    filter length of one tap, CONFIRM_FRAMES and RELOCK_FRAMES, and with a
    forced header mode when forced_mode is given. RX_ENABLE stays clear."""
    apb = bench.apb
    await apb.write(regs["DLD_REG_TDI_BASE"], TDI_BASE)
    mode_reg = await apb.read(regs["DLD_REG_MODE"])
    mode_reg &= ~(regs["DLD_MODE_TDI_M_MASK"] | regs["DLD_MODE_HDR_AUTO_MASK"]
                  | regs["DLD_MODE_HDR_FORCED_MASK"])
    mode_reg |= mode.tdi_m << regs["DLD_MODE_TDI_M_SHIFT"]
    if forced_mode is None:
        mode_reg |= regs["DLD_MODE_HDR_AUTO_MASK"]
    else:
        mode_reg |= forced_mode << regs["DLD_MODE_HDR_FORCED_SHIFT"]
    await apb.write(regs["DLD_REG_MODE"], mode_reg)
    await apb.write(regs["DLD_REG_FE_RRC"], 1 << regs["DLD_FE_RRC_RRC_TAPS_SHIFT"])
    search = await apb.read(regs["DLD_REG_ACQ_SEARCH"])
    search &= ~(regs["DLD_ACQ_SEARCH_CONFIRM_FRAMES_MASK"]
                | regs["DLD_ACQ_SEARCH_RELOCK_FRAMES_MASK"])
    search |= (confirm_frames << regs["DLD_ACQ_SEARCH_CONFIRM_FRAMES_SHIFT"]
               | relock_frames << regs["DLD_ACQ_SEARCH_RELOCK_FRAMES_SHIFT"])
    await apb.write(regs["DLD_REG_ACQ_SEARCH"], search)


async def enable_at_sample(bench, regs, sample):
    """Sets CTRL.RX_ENABLE so that its write cycle falls where the given
    sample of the file reaches adc_i. Returns the core cycle of the write
    and the core cycle at which sample 0 reached adc_i."""
    dut = bench.dut
    ctrl = await bench.apb.read(regs["DLD_REG_CTRL"])
    while not int(dut.player_count.value):
        await RisingEdge(dut.adc_clk)
    await RisingEdge(dut.clk)
    played = int(dut.player_count.value)
    first = int(dut.core_cycles.value) - (played - 1) * ADC_PS / CORE_PS
    target = first + sample * ADC_PS / CORE_PS

    # The bus model takes its setup and access cycles after the wait
    wait = int(round(target - int(dut.core_cycles.value))) - 3
    assert wait > 4, f"enable due {wait} cycles from now, too close to place"
    await Cycles(dut, wait)
    await bench.apb.write(regs["DLD_REG_CTRL"], ctrl | regs["DLD_CTRL_RX_ENABLE_MASK"])
    return int(dut.core_cycles.value), first


async def lock_from_enable(dut, name, mode, seed, snr_db, offset_hz, ppm, lead_symbols,
                           confirm_frames, relock_frames, forced_mode=None):
    """Plays the stream from the start of frame 0 with the receiver stopped
    and sets RX_ENABLE lead_symbols before the first symbol of header 1
    reaches the ADC. Lock must rise within LOCK_FRAMES frames of the enable
    with SI decided, CARRIER_FREQ must lie within the fine loop's range of
    the offset AFTER_LOCK_FRAMES frames later, and the packets decoded by
    then must be correct and in order."""
    regs = Registers()
    hdr_mode = mode.hdr_mode
    frame = FRAME_CYCLES[hdr_mode]
    frames = 1 + LOCK_FRAMES + AFTER_LOCK_FRAMES + 1
    sender, i_samples, q_samples = make_stream(mode, frames, seed, snr_db, offset_hz, ppm)
    harness.write_samples(seed, i_samples, q_samples)
    monitor = TsMonitor(dut, sender.packets)
    bench = Bench(dut, seed=seed)
    bench.regs = regs
    bench.mode = mode

    await bench.reset()
    await bench.load_tables(bch_t=mode.bch_t, test_m=mode.test_m)
    await configure_near_reset(bench, regs, mode, confirm_frames, relock_frames, forced_mode)
    cocotb.start_soon(monitor.run())
    bench.arm_watchdog((frames + 1) * frame)
    await bench.play(seed)

    # Enable placed against header 1
    header = header_sample(mode, 1, ppm)
    enabled, first = await enable_at_sample(bench, regs, header - tx.SPS * lead_symbols)
    header_cycle = first + header * ADC_PS / CORE_PS
    lead = (header_cycle - enabled) / SYMBOL_CYCLES
    dut._log.info(f"{name}: RX_ENABLE at core cycle {enabled}, {lead:.1f} symbols before "
                  f"the first header symbol reaches the ADC")
    assert abs(lead - lead_symbols) < 1, f"enable placed {lead:.1f} symbols before the header"

    # Lock within the bound
    await First(RisingEdge(dut.lock), Cycles(dut, LOCK_FRAMES * frame))
    locked = bool(int(dut.lock.value))
    frames_to_lock = (int(dut.core_cycles.value) - enabled) / frame
    if locked:
        await Cycles(dut, AFTER_LOCK_FRAMES * frame)
    status = await bench.apb.read(regs["DLD_REG_STATUS"])
    freq = signed24(await bench.apb.read(regs["DLD_REG_CARRIER_FREQ"]))
    si_fails = await bench.apb.read(regs["DLD_REG_CNT_SI_FAIL"])
    relocks = await bench.apb.read(regs["DLD_REG_CNT_RELOCK"])
    carrier_hz = freq * FREQ_HZ
    figure = ((f"lock after {frames_to_lock:.1f} frames" if locked
               else f"no lock within {frames_to_lock:.1f} frames")
              + f", CARRIER_FREQ {freq & 0xFFFFFF:#08x} ({carrier_hz:+.0f} Hz for "
              f"{offset_hz:+.0f} Hz), STATUS {status:#010x}, CNT_SI_FAIL {si_fails}, "
              f"CNT_RELOCK {relocks}, TS {monitor.received} packets, {monitor.good} correct, "
              f"{monitor.flagged} flagged, {len(monitor.errors)} errors")
    dut._log.info(f"{name}: {figure}")
    (harness.build_dir() / "lock.txt").write_text(f"{name} {figure}\n")

    failures = []
    if not locked:
        failures.append(f"no lock within {LOCK_FRAMES} frames of the enable")
    if abs(carrier_hz - offset_hz) >= FINE_RANGE_HZ[hdr_mode]:
        failures.append(f"CARRIER_FREQ {carrier_hz:+.0f} Hz for an offset of {offset_hz:+.0f} Hz")
    if not status & regs["DLD_STATUS_SI_LOCK_MASK"]:
        failures.append(f"SI not decided, STATUS {status:#010x}")
    failures += [f"TS: {error}" for error in monitor.errors[:10]]
    if monitor.good < MIN_GOOD_PACKETS:
        failures.append(f"TS: {monitor.good} correct packets")
    assert not failures, failures


# ============================================================================
# PN420 enabled 359 symbols before a header
# ============================================================================
PN420_MODE = tx.TxMode(hdr_mode=0, qam=tables.QAM_4, rate=tables.RATE_04, tdi_m=1)
PN420_ARGS = dict(mode=PN420_MODE, seed=71, snr_db=30.0, offset_hz=1546.0, ppm=0.0,
                  lead_symbols=359, confirm_frames=1)


@cocotb.test()
async def enable_before_header_pn420(dut):
    """Multi-carrier PN420 4QAM rate 0.4 at 30 dB and +1,546 Hz, CONFIRM_FRAMES
    1, one matched filter tap and RELOCK_FRAMES at its reset value of 12. The
    first header after the enable comes while the AGC still raises its gain."""
    await lock_from_enable(dut, "enable_before_header_pn420", relock_frames=12, **PN420_ARGS)


@cocotb.test()
async def enable_before_header_pn420_relock_off(dut):
    """The same stream with RELOCK_FRAMES 0, where no return to the search
    can make up for a wrong frame timing."""
    await lock_from_enable(dut, "enable_before_header_pn420_relock_off", relock_frames=0,
                           **PN420_ARGS)


# ============================================================================
# PN945 forced, header 15 symbols after the enable
# ============================================================================
@cocotb.test()
async def enable_before_header_pn945(dut):
    """PN945 forced, 16QAM rate 0.6 at 28 dB and -28,431 Hz with the
    transmitter's symbol clock 77 ppm slow, CONFIRM_FRAMES 3 and one matched
    filter tap. The first header reaches the ADC 15 symbols after the
    enable."""
    mode = tx.TxMode(hdr_mode=2, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    await lock_from_enable(dut, "enable_before_header_pn945", mode, seed=72, snr_db=28.0,
                           offset_hz=-28431.0, ppm=77.0, lead_symbols=15, confirm_frames=3,
                           relock_frames=12, forced_mode=2)

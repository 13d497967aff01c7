# ============================================================================
# test_top_acq_enable.py : lock from an enable placed before a header
# ============================================================================

import cocotb
import numpy as np
from cocotb.triggers import First, RisingEdge

import harness
import replay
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


def make_stream(mode, frames, seed, snr_db, offset_hz, ppm, profile="awgn", level_db=LEVEL_DB):
    """The stream of harness.make_stream with the tuner level_db against the
    other stream tests."""
    sender = tx.Transmitter(mode, seed=seed)
    rng = np.random.default_rng(seed + 1000)
    received = harness.channel.apply(sender.samples(frames), rng, snr_db=snr_db,
                                     profile=profile, offset_hz=offset_hz, ppm=ppm)
    received = np.concatenate([np.zeros(harness.SAMPLE_DELAY, dtype=complex), received])
    i_samples, q_samples = tx.quantize(received, rms=tx.ADC_RMS * 10 ** (level_db / 20))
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
                           confirm_frames, relock_frames, forced_mode=None, profile="awgn",
                           level_db=LEVEL_DB, watch=None):
    """Plays the stream from the start of frame 0 with the receiver stopped
    and sets RX_ENABLE lead_symbols before the first symbol of header 1
    reaches the ADC. Lock must rise within LOCK_FRAMES frames of the enable
    with SI decided, CARRIER_FREQ must lie within the fine loop's range of
    the offset AFTER_LOCK_FRAMES frames later, and the packets decoded by
    then must be correct and in order. A watch adds its own reads from the
    enable on and its own checks."""
    regs = Registers()
    hdr_mode = mode.hdr_mode
    frame = FRAME_CYCLES[hdr_mode]
    frames = 1 + LOCK_FRAMES + AFTER_LOCK_FRAMES + 1
    sender, i_samples, q_samples = make_stream(mode, frames, seed, snr_db, offset_hz, ppm,
                                               profile, level_db)
    harness.write_samples(seed, i_samples, q_samples)
    if watch is not None:
        watch.stimulus(mode, i_samples, q_samples)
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
    if watch is not None:
        cocotb.start_soon(watch.track_gain(bench, regs, enabled, frame))

    # Lock within the bound
    await First(RisingEdge(dut.lock), Cycles(dut, LOCK_FRAMES * frame))
    locked = bool(int(dut.lock.value))
    locked_at = int(dut.core_cycles.value)
    frames_to_lock = (locked_at - enabled) / frame
    dut._log.info(f"{name}: lock {'at' if locked else 'low at'} {locked_at - enabled} cycles "
                  f"after the enable")
    if locked and watch is not None:
        await watch.after_lock(bench, regs, locked_at, frame, AFTER_LOCK_FRAMES)
    elif locked:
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
    if watch is not None:
        failures += await watch.check(bench, regs, locked)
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


# ============================================================================
# Strong input with a 0 dB echo at 40 us
# ============================================================================
# Two equal paths 302 symbols apart with the echo turned by 1.68 rad
ECHO_40US = [(0, 0.0, 0.0), (302, 0.0, 1.68 / (2 * np.pi))]

# Tuner level that puts the body at about 520 LSB RMS per rail, where the AGC
# falls from unity to about 0x0A8 over the first frame after the enable
STRONG_LEVEL_DB = 2.77
BODY_RMS = (490, 550)

# AGC_GAIN must start near unity and read below SETTLED_GAIN from one frame
# after the enable. The next header's peaks are then at most 0.56 of a
# search peak met at unity, below 5/8 of it, which is the case these tests play.
STARTING_GAIN = 0x0F0
SETTLED_GAIN = 0x0C0
GAIN_READS_PER_FRAME = 4
MIN_TAPS = 2
MIN_CODEWORDS = 2


class StrongEchoWatch:
    """AGC_GAIN from the enable to lock, then SNR.TAPS once a frame and the
    codeword counters from lock to the end."""

    def __init__(self):
        self.gains = []
        self.taps = []
        self.locked_at = None
        self.counts_at_lock = None
        self.body_rms = None

    def stimulus(self, mode, i_samples, q_samples):
        """RMS per rail of the bodies of frames 1 to 3, away from the header
        and its echo."""
        sps = tx.SPS
        frame = sps * (tables.HDR_LEN[mode.hdr_mode] + tables.BODY_LEN)
        skip = sps * (tables.HDR_LEN[mode.hdr_mode] + ECHO_40US[-1][0] + 16)
        rails = []
        for number in range(1, 4):
            first = harness.SAMPLE_DELAY + number * frame
            rails += [i_samples[first + skip:first + frame], q_samples[first + skip:first + frame]]
        self.body_rms = float(np.sqrt(np.mean(np.concatenate(rails).astype(float) ** 2)))

    async def track_gain(self, bench, regs, enabled, frame):
        dut = bench.dut
        step = frame // GAIN_READS_PER_FRAME
        for number in range(GAIN_READS_PER_FRAME * LOCK_FRAMES):
            if self.locked_at is not None:
                return
            gain = await bench.apb.read(regs["DLD_REG_AGC_GAIN"])
            self.gains.append((int(dut.core_cycles.value) - enabled,
                               gain & regs["DLD_AGC_GAIN_GAIN_MASK"]))
            await Cycles(dut, max(1, enabled + (number + 1) * step - int(dut.core_cycles.value)))

    async def read_taps(self, bench, regs):
        snr = await bench.apb.read(regs["DLD_REG_SNR"])
        self.taps.append((snr & regs["DLD_SNR_TAPS_MASK"]) >> regs["DLD_SNR_TAPS_SHIFT"])
        return snr

    async def after_lock(self, bench, regs, locked_at, frame, frames):
        self.locked_at = locked_at
        self.counts_at_lock = await self.codewords(bench, regs)
        await self.read_taps(bench, regs)
        for number in range(frames):
            await Cycles(bench.dut, max(1, locked_at + (number + 1) * frame
                                        - int(bench.dut.core_cycles.value)))
            await self.read_taps(bench, regs)

    @staticmethod
    async def codewords(bench, regs):
        return (await bench.apb.read(regs["DLD_REG_CNT_CW"]),
                await bench.apb.read(regs["DLD_REG_CNT_CW_FAIL"]))

    async def check(self, bench, regs, locked):
        dut = bench.dut
        failures = []
        low, high = BODY_RMS
        if not low <= self.body_rms <= high:
            failures.append(f"body at {self.body_rms:.0f} LSB RMS per rail")

        # AGC from its unity start to the settled gain
        gains = " ".join(f"{cycle}:{gain:#05x}" for cycle, gain in self.gains)
        dut._log.info(f"body at {self.body_rms:.0f} LSB RMS per rail, AGC_GAIN after the "
                      f"enable (cycles:gain) {gains}")
        frame = FRAME_CYCLES[bench.mode.hdr_mode]
        settled = [gain for cycle, gain in self.gains if cycle >= frame]
        if not self.gains or self.gains[0][1] < STARTING_GAIN:
            failures.append(f"AGC_GAIN does not start near unity: {gains}")
        if not settled or max(settled) >= SETTLED_GAIN:
            failures.append(f"AGC_GAIN not below {SETTLED_GAIN:#05x} from one frame after "
                            f"the enable: {gains}")
        if not locked:
            return failures

        # Channel estimate and codewords after lock
        snr = await self.read_taps(bench, regs)
        codewords, fails = await self.codewords(bench, regs)
        end = int(dut.core_cycles.value)
        tap_lists = [sorted(tap["pos"] for tap in group) for group in
                     replay._groups("chest_hdrrm_tap", replay.TAP, self.locked_at, end)]
        decoded = codewords - self.counts_at_lock[0]
        failed = fails - self.counts_at_lock[1]
        dut._log.info(f"SNR.TAPS from lock, once a frame {self.taps}, tap lags {tap_lists}, "
                      f"SNR {snr:#010x} at the end, codewords after lock {decoded} with "
                      f"{failed} failed, CNT_CW {codewords} CNT_CW_FAIL {fails}")
        if min(self.taps) < MIN_TAPS:
            failures.append(f"SNR.TAPS {self.taps} from lock, at least {MIN_TAPS} expected")
        lags = {path[0] for path in ECHO_40US}
        if len(tap_lists) < AFTER_LOCK_FRAMES - 1 or \
                any(not lags <= set(positions) for positions in tap_lists):
            failures.append(f"tap lags after lock {tap_lists}, lags {sorted(lags)} expected")
        if decoded < MIN_CODEWORDS:
            failures.append(f"{decoded} codewords after lock")
        if failed:
            failures.append(f"{failed} of {decoded} codewords failed after lock")
        return failures


STRONG_ECHO_ARGS = dict(snr_db=30.0, offset_hz=0.0, ppm=0.0, confirm_frames=1,
                        relock_frames=12, profile=ECHO_40US, level_db=STRONG_LEVEL_DB)


@cocotb.test()
async def enable_before_header_strong_echo(dut):
    """Multi-carrier PN420 4QAM rate 0.4 through a 0 dB echo at 302 symbols,
    30 dB, with the tuner strong enough that the AGC pulls the gain from
    unity to below 0x0C0 over the first frame. RX_ENABLE comes 28 symbols
    before header 1, so the direct path of header 1 falls in the
    correlator's first 511 results and the search peak is the echo's, met
    near unity gain. The frame timing must still land on the direct path of
    the next header: taps at lags 0 and 302 in every estimate and no failed
    codeword after lock."""
    await lock_from_enable(dut, "enable_before_header_strong_echo", PN420_MODE, seed=77,
                           lead_symbols=28, watch=StrongEchoWatch(), **STRONG_ECHO_ARGS)


@cocotb.test()
async def enable_before_header_strong_echo_pn945(dut):
    """The same channel and level at PN945 forced, 16QAM rate 0.6. RX_ENABLE
    comes 400 symbols after the start of header 1, which puts its direct
    path in the correlator's first 511 results as the lead of 28 symbols
    does at PN420."""
    mode = tx.TxMode(hdr_mode=2, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    await lock_from_enable(dut, "enable_before_header_strong_echo_pn945", mode, seed=74,
                           lead_symbols=-400, forced_mode=2, watch=StrongEchoWatch(),
                           **STRONG_ECHO_ARGS)

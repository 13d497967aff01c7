# ============================================================================
# stream.py : configuration and stream runs of the top-level tests
# ============================================================================

import dataclasses

import cocotb
from cocotb.triggers import FallingEdge

import harness
import ledger
import replay
from harness import chain
from harness import Bench, Cycles, Registers, TsMonitor

FRAME_CYCLES = {0: 336_000, 1: 350_000, 2: 378_000}
LDPC_MAX_ITERS = 15
LDPC_OFFSET = 1
TDI_BASE = 0x0010_0000
TS_FLYWHEEL = 3
TS_CONFIRM = 3
AGC_TARGET = 512

# The AGC must be slow against a header, or it pulls the header down to the
# body's level and every channel estimate comes out 3 dB low. At shift 14 the
# loop's time constant is about half a frame.
AGC_SHIFT = 14

# Tap tracking is off, because the residual carrier offset that acquisition
# leaves turns each tap by up to half a radian per frame and the IIR then
# lags. The tap threshold is the reset value, 3.5 times the mean correlation
# magnitude.
CHAIN_CONFIG = chain.ChainConfig(thresh_factor=56, iir_shift=3, track_enable=0, si_thresh=0x100)

# Header search threshold as a fraction of the ideal peak, the reset value
SEARCH_THRESH = 0x4000

# Frames in frame sync without lock before a new search, the reset value
RELOCK_FRAMES = 12


async def configure(bench, regs, mode, two_iter=0, forced_mode=None, enable=True):
    """Mode shadow, unit settings, then enable with the data mode from SI.
    One reconstruction iteration is the default, because the channel
    estimator and header removal ignore the steps of the second and the
    frame sequencer then waits for them without end. forced_mode forces
    that header mode instead of the automatic search, and without enable
    CTRL is written with RX_ENABLE clear."""
    apb = bench.apb
    if forced_mode is None:
        header = 1 << regs["DLD_MODE_HDR_AUTO_SHIFT"]
    else:
        header = forced_mode << regs["DLD_MODE_HDR_FORCED_SHIFT"]
    await apb.write(regs["DLD_REG_MODE"],
                    mode.carrier << regs["DLD_MODE_CARRIER_SHIFT"]
                    | header
                    | mode.qam << regs["DLD_MODE_QAM_SHIFT"]
                    | mode.rate << regs["DLD_MODE_RATE_SHIFT"]
                    | two_iter << regs["DLD_MODE_TWO_ITER_SHIFT"]
                    | mode.tdi_m << regs["DLD_MODE_TDI_M_SHIFT"])
    await apb.write(regs["DLD_REG_FE_RRC"], 129 << regs["DLD_FE_RRC_RRC_TAPS_SHIFT"])
    await apb.write(regs["DLD_REG_FE_AGC"],
                    AGC_TARGET << regs["DLD_FE_AGC_AGC_TARGET_SHIFT"]
                    | AGC_SHIFT << regs["DLD_FE_AGC_AGC_SHIFT_SHIFT"])
    await apb.write(regs["DLD_REG_CHEST"],
                    CHAIN_CONFIG.thresh_factor << regs["DLD_CHEST_THRESH_FACTOR_SHIFT"]
                    | CHAIN_CONFIG.iir_shift << regs["DLD_CHEST_IIR_SHIFT_SHIFT"]
                    | CHAIN_CONFIG.track_enable << regs["DLD_CHEST_TRACK_ENABLE_SHIFT"])
    await apb.write(regs["DLD_REG_ACQ_SEARCH"],
                    SEARCH_THRESH << regs["DLD_ACQ_SEARCH_SEARCH_THRESH_SHIFT"]
                    | 3 << regs["DLD_ACQ_SEARCH_CONFIRM_FRAMES_SHIFT"]
                    | 4 << regs["DLD_ACQ_SEARCH_LOSS_FRAMES_SHIFT"]
                    | 1 << regs["DLD_ACQ_SEARCH_MEDIUM_AVG_FRAMES_SHIFT"]
                    | RELOCK_FRAMES << regs["DLD_ACQ_SEARCH_RELOCK_FRAMES_SHIFT"])
    await apb.write(regs["DLD_REG_TDI_BASE"], TDI_BASE)
    await apb.write(regs["DLD_REG_LDPC"],
                    LDPC_MAX_ITERS << regs["DLD_LDPC_MAX_ITERS_SHIFT"]
                    | LDPC_OFFSET << regs["DLD_LDPC_OFFSET_SHIFT"])
    await apb.write(regs["DLD_REG_OUTER"],
                    (1 if mode.bch_t == 1 else 2) << regs["DLD_OUTER_BCH_T_SHIFT"]
                    | TS_FLYWHEEL << regs["DLD_OUTER_SYNC_FLYWHEEL_SHIFT"]
                    | TS_CONFIRM << regs["DLD_OUTER_TS_CONFIRM_SHIFT"])
    if not enable:
        await apb.write(regs["DLD_REG_CTRL"], regs["DLD_CTRL_AUTO_MODE_MASK"])
        return
    await apb.write(regs["DLD_REG_CTRL"], regs["DLD_CTRL_RX_ENABLE_MASK"]
                    | regs["DLD_CTRL_AUTO_MODE_MASK"])
    enabled = bench.__dict__.setdefault("enabled_at", [])
    enabled.append(int(bench.dut.core_cycles.value))


async def mark_tuner_resets(dut):
    """Core cycle of every tuner reset after the start, as a record that the
    replays split their streams at."""
    path = harness.build_dir() / "tuner_reset.txt"
    while True:
        await FallingEdge(dut.adc_rst_n)
        with path.open("a") as record:
            record.write(f"{int(dut.core_cycles.value)} 0\n")


async def run_stream(dut, name, mode, frames, seed, min_good, snr_db=25.0, profile="awgn",
                     offset_hz=0.0, ppm=0.0, adc_ppm=0.0, axi_stall=0.2, ts_stall=32,
                     disturb=None, changes=None, burst=None, min_flagged=0, ram=None,
                     core_restart=False, two_iter=0):
    regs = Registers()
    bench = Bench(dut, axi_stall=axi_stall, seed=seed, ram=ram)
    sender, i_samples, q_samples = harness.make_stream(mode, frames, seed, snr_db, profile,
                                                       offset_hz, ppm, changes, burst)
    harness.write_samples(seed, i_samples, q_samples)
    allow_gaps = disturb is not None or burst is not None or changes is not None
    monitor = TsMonitor(dut, sender.packets, allow_gaps=allow_gaps)
    dut.adc_ppm_milli.value = int(round(adc_ppm * 1000))
    bench.regs = regs
    bench.mode = mode

    await bench.reset()
    # Only a disturbance resets the tuner after the start. The mark is not
    # started without one, because its pending edge costs the simulator a
    # value check in every step.
    (harness.build_dir() / "tuner_reset.txt").write_text("")
    if disturb:
        cocotb.start_soon(mark_tuner_resets(dut))
    await bench.load_tables(bch_t=mode.bch_t, test_m=mode.test_m)
    await configure(bench, regs, mode, two_iter=two_iter)
    chain_config = dataclasses.replace(CHAIN_CONFIG, two_iter=two_iter, carrier=mode.carrier)
    dut.ts_stall_level.value = ts_stall
    cocotb.start_soon(monitor.run())
    bench.arm_watchdog(int(1.5 * frames * FRAME_CYCLES[mode.hdr_mode]) + 200_000)
    await bench.play(seed)
    if disturb:
        await disturb(bench)
    await bench.wait_played()
    frame_cycles = FRAME_CYCLES[mode.hdr_mode]
    await harness.wait_drained(dut, harness.DRAIN_QUIET_CYCLES, 2 * frame_cycles)

    cycles, rate = bench.throughput()
    dut._log.info(f"{cycles} core cycles at {rate:.0f} cycles per second")
    with (harness.build_dir() / "throughput.txt").open("a") as log:
        log.write(f"{name} {cycles} {rate:.0f}\n")
    dut._log.info(f"TS: {monitor.received} packets, {monitor.good} correct, "
                  f"{monitor.flagged} flagged, {len(monitor.errors)} errors")
    failures = [f"TS: {error}" for error in monitor.errors[:10]]
    if monitor.good < min_good:
        failures.append(f"TS: {monitor.good} good packets of {monitor.received}, "
                        f"at least {min_good} expected")
    if monitor.flagged < min_flagged:
        failures.append(f"TS: {monitor.flagged} flagged packets, at least {min_flagged} expected")

    # Sent packets against delivered and counted ones, in every stream with
    # a disturbance
    disturbed = disturb is not None or burst is not None or changes is not None or \
        core_restart or isinstance(ram, harness.SvDram)
    if disturbed:
        failures += await ledger.check_stream(bench, monitor)

    # Unit replays. The models start from reset, so after a core reset or a
    # stop they start again where the receiver was last enabled, and the
    # part before it is not replayed. The front end is not replayed there,
    # because the sample that it restarts on is not known. A tuner reset
    # leaves the core running, and the replays start again at the new frame
    # sync and the deinterleaver's new fill that follow it. The deinterleaver
    # replay holds for one fill from each discontinuity, so not across any
    # other disturbance. Every replay runs before the failures are reported.
    end = int(dut.core_cycles.value)
    start = bench.enabled_at[-1] if core_restart else bench.start_cycles
    seen = restarted_packets(monitor, start, end) if core_restart else monitor.seen
    sample_path = harness.build_dir() / f"samples_{seed}.hex"
    checks = []
    if not core_restart:
        checks.append(("front end", lambda: replay.check_frontend(
            sample_path, start, end, AGC_TARGET, AGC_SHIFT, 129)))
    checks += [
        ("acquisition", lambda: replay.check_acq_ring(start, end, mode.hdr_mode)),
        ("frame ring", lambda: replay.check_fring(start, end)),
        ("channel estimator and header removal",
         lambda: replay.check_frame_units(start, end, chain_config, mode.hdr_mode)),
        ("frame processing", lambda: replay.check_frames(start, end, chain_config,
                                                         mode.hdr_mode)),
        ("demapper", lambda: replay.check_demap(start, end)),
        ("LDPC decoder", lambda: replay.check_ldpc(start, end, LDPC_MAX_ITERS, LDPC_OFFSET)),
        ("outer decoder", lambda: replay.check_ts(seen, start, end, mode.bch_t, TS_FLYWHEEL)),
    ]
    tuner_reset = bool(replay.tuner_resets(start, end))
    if changes is None and (disturb is None or tuner_reset or core_restart):
        checks.append(("deinterleaver", lambda: replay.check_tdi(start, end)))
    # A tuner reset must fall where every unit has worked on both sides of
    # it, or the replays above check one side only
    if tuner_reset:
        failures += replay.reset_sides(start, end)
    failures += replay.run_checks(dut._log, checks)[0]
    assert not failures, failures
    return bench, monitor


def restarted_packets(monitor, first_cycle, last_cycle):
    """Packets seen after the first decoder output from first_cycle on,
    which are the ones that the outer decoder gives after a restart there."""
    output = replay.read_record("ldpc_outer", first_cycle, last_cycle)
    if not output:
        return []
    return [packet for packet, cycle in zip(monitor.seen, monitor.cycles)
            if cycle > output[0][0]]

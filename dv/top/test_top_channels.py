# ============================================================================
# test_top_channels.py : echo and Doppler channels at the top level
# ============================================================================

import dataclasses

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import harness
import replay
from harness import Bench, Registers, TsMonitor, tables, tx
from segments import Segment, SegmentTransmitter, good_per_segment
from stream import (AGC_SHIFT, AGC_TARGET, CHAIN_CONFIG, FRAME_CYCLES, LDPC_MAX_ITERS,
                    LDPC_OFFSET, TS_FLYWHEEL, configure)

QAM_4, QAM_16, QAM_64 = tables.QAM_4, tables.QAM_16, tables.QAM_64
RATE_06 = tables.RATE_06

# Lead-in frames that carry a stream through acquisition, as in the mode
# tests. The tail covers the deinterleaver delay and the last frame, which is
# never announced. Neither is counted on.
LEAD_IN = {0: Segment(QAM_16, RATE_06, 5, counted=False),
           2: Segment(QAM_16, RATE_06, 8, counted=False)}
TAIL = Segment(QAM_4, RATE_06, 2, counted=False)

# Doppler of a receiver at about 50 and 170 km/h on a UHF channel near
# 650 MHz
DOPPLER_SLOW_HZ = 30.0
DOPPLER_FAST_HZ = 100.0


# ============================================================================
# Stream run
# ============================================================================
async def run_channel(dut, name, hdr_mode, segments, seed, profile, doppler_hz=0.0,
                      two_iter=0, tdi_m=1, snr_db=25.0):
    """Plays one stream of segments through a channel profile and checks every
    packet, the correct packets of each counted segment, lock before the first
    counted segment, the header mode found and every unit replay in chain
    order. The replays slice with the SI history, so a constellation change
    with two iterations is modelled. Returns the failures."""
    regs = Registers()
    first = segments[0]
    mode = tx.TxMode(hdr_mode=hdr_mode, qam=first.qam, rate=first.rate, tdi_m=tdi_m)
    bench = Bench(dut, seed=seed)
    sender = SegmentTransmitter(mode, segments, seed)
    frames = sender.frames
    samples = sender.samples(frames, sender.changes(mode))
    i_samples, q_samples = harness.receive(samples, seed, snr_db, profile, doppler_hz)
    harness.write_samples(seed, i_samples, q_samples)
    if doppler_hz:
        frame_samples = tx.SPS * (tables.HDR_LEN[hdr_mode] + tables.BODY_LEN)
        power = harness.faded_power_db(samples, seed, profile, doppler_hz, frame_samples)
        dut._log.info("faded power per frame (dB): " + " ".join(f"{p:.1f}" for p in power))
    monitor = TsMonitor(dut, sender.packets, allow_gaps=True)
    bench.regs = regs
    bench.mode = mode
    chain_config = dataclasses.replace(CHAIN_CONFIG, two_iter=two_iter, qam=first.qam,
                                       tdi_m=tdi_m)

    await bench.reset()
    await bench.load_tables(bch_t=mode.bch_t, test_m=mode.test_m)
    await configure(bench, regs, mode, two_iter=two_iter)
    dut.ts_stall_level.value = 32
    cocotb.start_soon(monitor.run())
    bench.arm_watchdog(int(1.5 * frames * FRAME_CYCLES[hdr_mode]) + 200_000)
    await bench.play(seed)
    played = int(dut.core_cycles.value)
    locked = []

    async def watch_lock():
        await RisingEdge(dut.lock)
        locked.append((int(dut.core_cycles.value) - played) / FRAME_CYCLES[hdr_mode])

    cocotb.start_soon(watch_lock())
    await bench.wait_played()
    await ClockCycles(dut.clk, 2 * FRAME_CYCLES[hdr_mode])

    failures = []
    rx_mode = await bench.apb.read(regs["DLD_REG_RX_MODE"])
    found = (rx_mode & regs["DLD_RX_MODE_HDR_MODE_MASK"]) >> regs["DLD_RX_MODE_HDR_MODE_SHIFT"]
    if found != hdr_mode:
        failures.append(f"RX_MODE.HDR_MODE {found}, the stream is in header mode {hdr_mode}")

    cycles, rate = bench.throughput()
    dut._log.info(f"{cycles} core cycles at {rate:.0f} cycles per second")
    with (harness.build_dir() / "throughput.txt").open("a") as log:
        log.write(f"{name} {cycles} {rate:.0f}\n")
    dut._log.info(f"TS: {monitor.received} packets, {monitor.good} correct, "
                  f"{monitor.flagged} flagged, {len(monitor.errors)} errors")
    failures += [f"TS: {error}" for error in monitor.errors[:10]]

    # Counted segments must start at or after the frame being played at lock
    if locked:
        dut._log.info(f"lock after {locked[0]:.1f} frames")
    else:
        failures.append("lock never rose")
    first_frame = 0
    for item, good in zip(sender.segments, good_per_segment(sender, monitor)):
        segment = item["segment"]
        if segment.counted and (not locked or first_frame < int(locked[0])):
            failures.append(f"{segment.name}: starts at frame {first_frame}, before lock")
        dut._log.info(f"frame {first_frame}, {segment.name}: {good} of {item['packets']} "
                      f"packets correct, at least {item['min_good']} expected")
        if good < item["min_good"]:
            failures.append(f"frame {first_frame}, {segment.name}: {good} correct packets, "
                            f"at least {item['min_good']} expected")
        first_frame += segment.frames

    # Unit replays, in chain order
    end = int(dut.core_cycles.value)
    start = bench.start_cycles
    sample_path = harness.build_dir() / f"samples_{seed}.hex"
    checks = [
        ("front end", lambda: replay.check_frontend(sample_path, start, end, AGC_TARGET,
                                                    AGC_SHIFT, 129)),
        ("acquisition", lambda: replay.check_acq_ring(start, end, hdr_mode)),
        ("frame ring", lambda: replay.check_fring(start, end)),
        ("channel estimator and header removal",
         lambda: replay.check_frame_units(start, end, chain_config, hdr_mode)),
        ("frame processing", lambda: replay.check_frames(start, end, chain_config, hdr_mode)),
        ("deinterleaver", lambda: replay.check_tdi(start, end)),
        ("demapper", lambda: replay.check_demap(start, end)),
        ("LDPC decoder", lambda: replay.check_ldpc(start, end, LDPC_MAX_ITERS, LDPC_OFFSET)),
        ("outer decoder", lambda: replay.check_ts(monitor.seen, start, end, mode.bch_t,
                                                  TS_FLYWHEEL)),
    ]
    for unit, check in checks:
        compared, errors = check()
        dut._log.info(f"replay of the {unit}: {compared} compared, {len(errors)} errors")
        if not compared:
            failures.append(f"{unit}: nothing to compare")
        failures += [f"{unit}: {error}" for error in errors[:3]]
    return failures


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def echo_40us_modes_pn945(dut):
    """PN945, a 0 dB echo at 302 symbols, two reconstruction iterations, 25
    dB: 64QAM rate 0.6 over two frames, then 16QAM for one. Every packet of
    those frames arrives correct."""
    segments = [LEAD_IN[2],
                Segment(QAM_64, RATE_06, 2),
                Segment(QAM_16, RATE_06, 1),
                TAIL]
    failures = await run_channel(dut, "echo_40us_modes_pn945", 2, segments, seed=41,
                                 profile="echo_40us", two_iter=1)
    assert not failures, failures


@cocotb.test()
async def echo_40us_modes_pn420(dut):
    """PN420, a 0 dB echo at 302 symbols, two reconstruction iterations, 25
    dB: 16QAM rate 0.6 for one frame, then 64QAM for two. Every packet of
    those frames arrives correct."""
    segments = [LEAD_IN[0],
                Segment(QAM_16, RATE_06, 1),
                Segment(QAM_64, RATE_06, 2),
                TAIL]
    failures = await run_channel(dut, "echo_40us_modes_pn420", 0, segments, seed=42,
                                 profile="echo_40us", two_iter=1)
    assert not failures, failures


@cocotb.test()
async def doppler_two_path(dut):
    """PN420 16QAM rate 0.6 at 25 dB through the two-path profile with each
    path fading at a Doppler of 30 Hz, one iteration. Every packet of the
    three frames after the lead-in arrives correct."""
    segments = [LEAD_IN[0], Segment(QAM_16, RATE_06, 3), TAIL]
    failures = await run_channel(dut, "doppler_two_path", 0, segments, seed=43,
                                 profile="two_path", doppler_hz=DOPPLER_SLOW_HZ)
    assert not failures, failures


@cocotb.test()
async def doppler_two_path_fast(dut):
    """The stream of doppler_two_path at a Doppler of 100 Hz, where each path
    turns by up to a third of a radian from one header to the next."""
    segments = [LEAD_IN[0], Segment(QAM_16, RATE_06, 3), TAIL]
    failures = await run_channel(dut, "doppler_two_path_fast", 0, segments, seed=43,
                                 profile="two_path", doppler_hz=DOPPLER_FAST_HZ)
    assert not failures, failures

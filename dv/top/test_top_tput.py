# ============================================================================
# test_top_tput.py : frame processing time with frames back to back
# ============================================================================

import dataclasses

import cocotb
from cocotb.triggers import RisingEdge

import harness
import replay
from harness import Bench, Cycles, Registers, tables, tx
from replay import ACQ_RING, EQ_TDI, RING_FRAME, fields, read_record
from stream import CHAIN_CONFIG, FRAME_CYCLES, configure, run_stream

FRAMES = {0: 12, 1: 12, 2: 12}
MIN_TIMED = 4
CIR_SPAN = 945
RING_SAMPLES = 12_288
CYCLES_PER_SAMPLE = 80
HDR_NAMES = {0: "PN420", 1: "PN595", 2: "PN945"}

# The announcement valid rises in the cycle after the write that makes a
# frame ready, and a sequencer that keeps up takes it in that cycle
MAX_WAIT = 1


def ring_limit(hdr_mode):
    """Longest time from ready to release that the ring holds without an
    overrun: frame k and the CIR span of header k+1 are written at ready, and
    acquisition goes on writing one sample per symbol."""
    frame = tables.HDR_LEN[hdr_mode] + tables.BODY_LEN
    return (RING_SAMPLES - CIR_SPAN - frame) * CYCLES_PER_SAMPLE


# Every AXI channel of the DRAM model stalls in 99% of cycles, so a beat
# takes about 100 cycles and the branch write buffers fill while eq reads a
# frame out. The DRAM still carries a frame's writes and reads in under a
# frame time.
DRAM_STALL = 0.99

# ============================================================================
# Frame times from the recorded streams
# ============================================================================
def ring_ready(first_cycle, last_cycle):
    """Cycle at which each frame number becomes ready in the ring: the write
    of the 945th sample of the header that follows it."""
    ready = {}
    current, count, previous = None, 0, None
    for cycle, value in read_record("acq_ring", first_cycle, last_cycle):
        tag = fields(value, ACQ_RING)
        if tag["hdr_start"]:
            previous, current, count = current, tag["frame_num"], 0
        count += 1
        if count == CIR_SPAN and previous is not None:
            ready[previous] = cycle
    return ready


def frame_times(first_cycle, last_cycle):
    """One row per announced frame, keyed by frame number: ring ready, taken
    by the sequencer, released, first and last data symbol accepted by the
    deinterleaver and the number of data symbols."""
    ready = ring_ready(first_cycle, last_cycle)
    announced = [(cycle, fields(value, RING_FRAME))
                 for cycle, value in read_record("fring_fseq", first_cycle, last_cycle)]
    releases = [cycle for cycle, _ in read_record("fseq_fring_release", first_cycle, last_cycle)]
    delivered = {}
    for cycle, value in read_record("fdi_tdi", first_cycle, last_cycle):
        item = fields(value, EQ_TDI)
        span = delivered.setdefault(item["frame_num"], [cycle, cycle, 0])
        span[1] = cycle
        span[2] += 1

    rows = []
    for n, (taken, frame) in enumerate(announced):
        number = frame["frame_num"]
        first, last, symbols = delivered.get(number, (None, None, 0))
        rows.append({
            "frame": number,
            "lost": frame["lost"],
            "ready": ready.get(number),
            "taken": taken,
            "released": releases[n] if n < len(releases) else None,
            "first": first,
            "last": last,
            "symbols": symbols,
        })
    return rows


def timed(row):
    """Derived figures of one whole frame, or None where one is missing."""
    if row["lost"] or row["symbols"] != tables.DATA_LEN or row["ready"] is None:
        return None
    return {
        "frame_time": row["last"] - row["ready"],
        "serial_path": row["last"] - row["taken"],
        "wait": row["taken"] - row["ready"],
        "delivery": row["last"] - row["first"] + 1,
    }


# ============================================================================
# One stream per list and header mode
# ============================================================================
async def throughput_case(dut, name, hdr_mode, carrier, two_iter, seed, dram_stall=DRAM_STALL,
                          replays=False, qam=tables.QAM_64, rate=tables.RATE_08):
    """Plays frames back to back in the given header mode and job list, with
    the DRAM slow enough that the deinterleaver holds the equalizer back, and
    times every frame from the ring holding header k+1's CIR span to the
    last data symbol of frame k accepted by the deinterleaver. Every frame
    after the first announced one must be whole, every frame must be taken
    by the sequencer as soon as it is ready, so that the sequencer keeps up
    with the frame rate, and no frame may stay in work longer than the ring
    can hold it. The worst frame time is reported against the frame time.
    With replays set, the frame ring, the channel estimator,
    header removal and the frame processing are replayed through their
    models."""
    regs = Registers()
    limit = FRAME_CYCLES[hdr_mode]
    frames = FRAMES[hdr_mode]
    mode = tx.TxMode(hdr_mode=hdr_mode, carrier=carrier, qam=qam, rate=rate, tdi_m=2)
    bench = Bench(dut, axi_stall=dram_stall, seed=seed)
    sender, i_samples, q_samples = harness.make_stream(mode, frames, seed)
    harness.write_samples(seed, i_samples, q_samples)
    bench.regs = regs
    bench.mode = mode

    await bench.reset()
    await bench.load_tables(bch_t=mode.bch_t, test_m=mode.test_m)
    await configure(bench, regs, mode, two_iter=two_iter)
    dut.ts_stall_level.value = 32
    bench.arm_watchdog(int(1.5 * frames * limit) + 200_000)
    await bench.play(seed)
    await bench.wait_played()
    await Cycles(dut, 2 * limit)
    start, end = bench.start_cycles, int(dut.core_cycles.value)
    cycles, speed = bench.throughput()
    dut._log.info(f"{cycles} core cycles at {speed:.0f} cycles per second")

    # Every announced frame, then the whole ones after the first
    rows = frame_times(start, end)
    columns = ("frame", "lost", "ready", "taken", "released", "first", "last", "symbols")
    figures = ("frame_time", "serial_path", "wait", "delivery")
    with (harness.build_dir() / "frame_timing.txt").open("w") as log:
        log.write(" ".join(columns + figures) + "\n")
        for row in rows:
            derived = timed(row) or {}
            log.write(" ".join(str(row[c]) for c in columns) + " "
                      + " ".join(str(derived.get(f, "-")) for f in figures) + "\n")

    failures = []
    if len(rows) < 2:
        failures.append(f"{len(rows)} frames announced")
    steady = rows[1:]
    first_whole = timed(rows[0]) if rows else None
    lost = [row["frame"] for row in steady if row["lost"]]
    if lost:
        failures.append(f"frames {lost[:5]} announced lost")
    numbers = [row["frame"] for row in steady]
    gaps = [b for a, b in zip(numbers, numbers[1:]) if (b - a) & 0xFFFF != 1]
    if gaps:
        failures.append(f"frame numbers skip before {gaps[:5]}")

    # The last frame may still be in work when the run ends
    whole = [(row, timed(row)) for row in steady]
    done = [(row, derived) for row, derived in whole if derived is not None]
    if first_whole is not None:
        done.insert(0, (rows[0], first_whole))
    short = [row["frame"] for row, derived in whole[:-1] if derived is None]
    if short:
        failures.append(f"frames {short[:5]} not delivered whole")
    if len(done) < MIN_TIMED:
        failures.append(f"{len(done)} frames timed, at least {MIN_TIMED} expected")

    summary = f"{name}: no frame timed"
    if done:
        worst = max(derived["frame_time"] for _, derived in done)
        serial = max(derived["serial_path"] for _, derived in done)
        delivery = max(derived["delivery"] for _, derived in done)
        wait = max(derived["wait"] for _, derived in done)
        over = "over" if worst > limit else "within"
        summary = (f"{name}: {HDR_NAMES[hdr_mode]}, {len(done)} frames, worst frame time "
                   f"{worst} cycles, {over} the frame time of {limit}, worst serial path "
                   f"{serial}, longest wait {wait}, longest readout {delivery}")
        if wait > MAX_WAIT:
            failures.append(f"a frame waited {wait} cycles for the sequencer")
        held = max(row["released"] - row["ready"] for row, _ in done
                   if row["released"] is not None)
        if held > ring_limit(hdr_mode):
            failures.append(f"a frame held the ring {held} cycles, more than the "
                            f"{ring_limit(hdr_mode)} it holds")
        # A readout no longer than its symbols saw no backpressure, so the
        # run would not show the slow deinterleaver
        if delivery <= tables.DATA_LEN:
            failures.append("the deinterleaver never held the readout back")
    dut._log.info(summary)
    with (harness.build_dir() / "frame_time.txt").open("w") as log:
        log.write(summary + "\n")

    # Unit replays
    if replays:
        config = dataclasses.replace(CHAIN_CONFIG, two_iter=two_iter, qam=qam, carrier=carrier,
                                     tdi_m=mode.tdi_m)
        checks = [
            ("frame ring", lambda: replay.check_fring(start, end)),
            ("channel estimator and header removal",
             lambda: replay.check_frame_units(start, end, config, hdr_mode)),
            ("frame processing", lambda: replay.check_frames(start, end, config, hdr_mode)),
        ]
        failures += replay.run_checks(dut._log, checks)[0]
    assert not failures, failures


# ============================================================================
# Multi-carrier lists
# ============================================================================
@cocotb.test()
async def tput_mc1_pn420(dut):
    await throughput_case(dut, "tput_mc1_pn420", 0, 0, 0, seed=71)


@cocotb.test()
async def tput_mc1_pn595(dut):
    await throughput_case(dut, "tput_mc1_pn595", 1, 0, 0, seed=72)


@cocotb.test()
async def tput_mc1_pn945(dut):
    await throughput_case(dut, "tput_mc1_pn945", 2, 0, 0, seed=73)


@cocotb.test()
async def tput_mc2_pn420(dut):
    await throughput_case(dut, "tput_mc2_pn420", 0, 0, 1, seed=74)


@cocotb.test()
async def tput_mc2_pn595(dut):
    await throughput_case(dut, "tput_mc2_pn595", 1, 0, 1, seed=75)


@cocotb.test()
async def tput_mc2_pn945(dut):
    await throughput_case(dut, "tput_mc2_pn945", 2, 0, 1, seed=76)


@cocotb.test()
async def tput_replay_mc2_pn945(dut):
    await throughput_case(dut, "tput_replay_mc2_pn945", 2, 0, 1, seed=76, replays=True)


# ============================================================================
# Single-carrier lists
# ============================================================================
@cocotb.test()
async def tput_sc1_pn420(dut):
    await throughput_case(dut, "tput_sc1_pn420", 0, 1, 0, seed=81)


@cocotb.test()
async def tput_sc1_pn595(dut):
    await throughput_case(dut, "tput_sc1_pn595", 1, 1, 0, seed=82)


@cocotb.test()
async def tput_sc1_pn945(dut):
    await throughput_case(dut, "tput_sc1_pn945", 2, 1, 0, seed=83)


@cocotb.test()
async def tput_sc2_pn420(dut):
    await throughput_case(dut, "tput_sc2_pn420", 0, 1, 1, seed=84)


@cocotb.test()
async def tput_sc2_pn595(dut):
    await throughput_case(dut, "tput_sc2_pn595", 1, 1, 1, seed=85)


@cocotb.test()
async def tput_sc2_pn945(dut):
    await throughput_case(dut, "tput_sc2_pn945", 2, 1, 1, seed=86)


# ============================================================================
# Frame taken during its predecessor's readout
# ============================================================================
# The DRAM answers nothing from the first data symbol of a frame's final
# readout until this long after the next frame is ready, so that readout is
# held past the moment the sequencer may take the next frame. The ring holds
# a PN945 frame for 529,440 cycles from ready, which the hold stays within.
OVERLAP_MARGIN = 40_000
POLL_CYCLES = 2_000


async def readout_start(dut, after_cycle):
    """Waits for the first data symbol of a frame that the deinterleaver
    accepts after a core cycle, read from the harness's record of that
    boundary, and returns its cycle and frame number."""
    path = harness.build_dir() / "fdi_tdi.txt"
    offset = 0
    while True:
        await Cycles(dut, POLL_CYCLES)
        with path.open() as record:
            record.seek(offset)
            lines = record.readlines()
        if lines and not lines[-1].endswith("\n"):
            lines.pop()
        offset += sum(len(line) for line in lines)
        for line in lines:
            cycle, value = line.split()
            item = fields(int(value, 16), EQ_TDI)
            if int(cycle) > after_cycle and item["frame_start"]:
                return int(cycle), item["frame_num"]


@cocotb.test()
async def tput_overlap_mc2_pn945(dut):
    """Multi-carrier PN945 with two iterations, 16QAM rate 0.6 at M = 2 with
    the AXI timeout off. Once frames are decoded, the DRAM holds every
    response from the first data symbol of the second frame read out after
    lock until 40,000 cycles after the next frame is ready in the ring. The
    deinterleaver holds the readout back, and the sequencer must take the
    next frame while that readout is still open: the frame is announced to
    the sequencer before its predecessor's ring release and before that
    predecessor's last data symbol is accepted. No frame is lost, no packet
    is missing or flagged, and every unit boundary matches the model."""
    hdr_mode = 2
    mode = tx.TxMode(hdr_mode=hdr_mode, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=2)
    held = {}

    async def hold_readout(bench):
        await RisingEdge(dut.lock)
        cycle, _ = await readout_start(dut, int(dut.core_cycles.value))
        cycle, frame = await readout_start(dut, cycle)
        ready = ring_ready(bench.start_cycles, int(dut.core_cycles.value))
        if frame not in ready:
            return
        release = ready[frame] + FRAME_CYCLES[hdr_mode] + OVERLAP_MARGIN
        bench.hold_axi_responses()
        await Cycles(dut, max(1, release - int(dut.core_cycles.value)))
        bench.set_axi_stalls(0.2)
        held.update(frame=frame, start=cycle, end=int(dut.core_cycles.value))

    # The hold runs beside the stream, which may end its playing first
    async def disturb(bench):
        regs = bench.regs
        await bench.apb.write(regs["DLD_REG_TDI_ERR"],
                              3 << regs["DLD_TDI_ERR_WR_RETRIES_SHIFT"]
                              | 3 << regs["DLD_TDI_ERR_RD_RETRIES_SHIFT"])
        cocotb.start_soon(hold_readout(bench))

    bench, monitor = await run_stream(dut, "tput_overlap_mc2_pn945", mode, frames=13, seed=77,
                                      min_good=12, disturb=disturb, two_iter=1)
    end = int(dut.core_cycles.value)
    failures = []
    dut._log.info(f"DRAM held {held}")
    if not held:
        failures.append("the readout of a frame after lock was never held")

    rows = {row["frame"]: row for row in frame_times(bench.start_cycles, end)}
    overlap = None
    if held:
        row, following = rows.get(held["frame"]), rows.get((held["frame"] + 1) & 0xFFFF)
        if row is None or following is None or row["released"] is None:
            failures.append(f"frame {held['frame']} or its successor was not taken and "
                            f"released")
        else:
            overlap = following["taken"] < min(row["released"], row["last"])
            summary = (f"tput_overlap_mc2_pn945: frame {following['frame']} taken at "
                       f"{following['taken']}, frame {row['frame']} read out from "
                       f"{row['first']} to {row['last']} and released at {row['released']}")
            dut._log.info(summary)
            with (harness.build_dir() / "frame_time.txt").open("w") as log:
                log.write(summary + "\n")
            if not overlap:
                failures.append(f"frame {following['frame']} was taken at {following['taken']}, "
                                f"after frame {row['frame']} was read out and released")
            if row["symbols"] != tables.DATA_LEN:
                failures.append(f"frame {row['frame']} delivered {row['symbols']} data symbols")
    lost = [number for number, row in rows.items() if row["lost"]]
    if lost:
        failures.append(f"frames {lost[:5]} announced lost")

    # From the first packet that was sent, none flagged and none missing
    indices = [monitor.lookup.get(data) for data, _ in monitor.seen]
    first = next((n for n, index in enumerate(indices) if index is not None), len(indices))
    flagged = sum(error for _, error in monitor.seen[first:])
    broken = [n for n in range(first + 1, len(indices))
              if indices[n] is None or indices[n] != indices[n - 1] + 1]
    if flagged or broken:
        failures.append(f"{flagged} packets flagged and the sequence broken at packets "
                        f"{broken[:5]} after the first correct one")
    checks = [("deinterleaver", lambda: replay.check_tdi(bench.start_cycles, end))]
    failures += replay.run_checks(dut._log, checks)[0]
    assert not failures, failures

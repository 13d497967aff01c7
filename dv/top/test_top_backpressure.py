# ============================================================================
# test_top_backpressure.py : stopped TS consumer and DRAM bus models
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import harness
import replay
from harness import AxiRamDram, Cycles, SvDram, tables, tx
from stream import FRAME_CYCLES, TS_FLYWHEEL, run_stream
from test_top_causes import finish, monitor_failures, start_stream, wait_lock

TS_FIFO_PACKETS = 24
PACKETS_PER_FRAME_64QAM_08 = 12


# ============================================================================
# Stopped TS consumer
# ============================================================================
def gaps(indices):
    """(position, first missing index, count) of every break in the sent-packet
    indices of the packets seen, None for a packet never sent. The position
    is that of the first packet seen after the break."""
    known = [(n, index) for n, index in enumerate(indices) if index is not None]
    return [(n, a + 1, b - a - 1) for (_, a), (n, b) in zip(known, known[1:]) if b != a + 1]


def match_with_drops(seen, predicted, position, count):
    """The packets seen against the outer decoder model's, with count packets
    missing at position in the seen list. Returns a list of errors."""
    expected = predicted[:position] + predicted[position + count:]
    errors = []
    for n, (got, want) in enumerate(zip(seen, expected)):
        if got != want:
            errors.append(f"packet {n} seen differs from the model's, flag {got[1]} "
                          f"against {want[1]}")
            break
    if len(seen) > len(expected):
        errors.append(f"{len(seen) - len(expected)} packets more than the model gives")
    elif len(expected) - len(seen) > 8:
        errors.append(f"{len(expected) - len(seen)} packets of the model never seen")
    return errors


@cocotb.test()
async def ts_consumer_stopped(dut):
    """64QAM rate 0.8 PN420 at 30 dB, about 12 packets a frame. Once packets
    flow, ts_ready is held low for three frames at a packet boundary. The 24
    packets of the output FIFO are kept and every later packet is dropped
    whole and counted, so on resumption the packets arrive in order with one
    run missing: 24 or 25 packets before it, the one on its way to the port
    included, and CNT_TS_DROP as long. None is flagged, every packet equals
    the outer decoder model's with that run cut out, TS_DROP is raised,
    masked and cleared, and at least a frame of correct packets follows the
    run."""
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_64, rate=tables.RATE_08, tdi_m=1)
    bench, monitor = await start_stream(dut, mode, frames=13, seed=55, snr_db=30.0)
    failures = []

    if not await wait_lock(dut, 8):
        failures.append("lock never rose")
    while monitor.received < 4 and not int(dut.watchdog_expired.value):
        await Cycles(dut, 10_000)
    await RisingEdge(dut.ts_pkt_done)
    stopped_at = int(dut.core_cycles.value)
    bench.stop_ts(3 * FRAME_CYCLES[0])
    await ClockCycles(dut.clk, 2)
    before = monitor.received
    await Cycles(dut, 3 * FRAME_CYCLES[0])
    resumed_at = int(dut.core_cycles.value)
    during = monitor.received - before
    counts, errors = await finish(bench, ["TS_DROP"], monitor)
    failures += errors + monitor_failures(monitor)
    end = int(dut.core_cycles.value)

    indices = [monitor.lookup.get(data) for data, _ in monitor.seen]
    runs = gaps(indices)
    dut._log.info(f"stopped at cycle {stopped_at} after {before} packets, resumed at "
                  f"{resumed_at}, {during} packets while stopped, gaps (position, first, "
                  f"count) {runs}, CNT_TS_DROP {counts['TS_DROP']}")
    if during:
        failures.append(f"{during} packets completed while ts_ready was low")
    if monitor.flagged:
        failures.append(f"{monitor.flagged} packets flagged in a clean stream")
    if not counts["TS_DROP"]:
        failures.append("no packet dropped with the consumer stopped")
    if len(runs) != 1:
        failures.append(f"{len(runs)} runs of missing packets, one expected")
    else:
        position, _, count = runs[0]
        kept = position - before
        if count != counts["TS_DROP"]:
            failures.append(f"{count} packets missing, CNT_TS_DROP {counts['TS_DROP']}")
        if not TS_FIFO_PACKETS <= kept <= TS_FIFO_PACKETS + 1:
            failures.append(f"{kept} packets delivered between the stop and the missing run, "
                            f"{TS_FIFO_PACKETS} or {TS_FIFO_PACKETS + 1} expected")
        after = len(monitor.seen) - position
        if after < PACKETS_PER_FRAME_64QAM_08:
            failures.append(f"{after} packets after the missing run, at least "
                            f"{PACKETS_PER_FRAME_64QAM_08} expected")
        predicted = replay.expected_packets(bench.start_cycles, end, mode.bch_t, TS_FLYWHEEL)
        failures += [f"outer decoder: {error}"
                     for error in match_with_drops(monitor.seen, predicted, position, count)]
    assert not failures, failures


# ============================================================================
# DRAM: the harness's model and cocotbext-axi's AxiRam on one stream
# ============================================================================
DRAM_STREAM = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=2)
DRAM_SEED = 56
DRAM_FRAMES = 9
reference = {}


def deinterleaver_outputs(first_cycle, last_cycle):
    return [value for _, value in replay.read_record("tdi_demap", first_cycle, last_cycle)]


@cocotb.test()
async def dram_sv_model(dut):
    """16QAM rate 0.6 PN420 at M = 2, whose long branches spill to DRAM,
    with the harness's DRAM model stalling each channel in 20% of cycles.
    Every packet after lock is correct and every unit boundary matches the
    model. The deinterleaver output and the packets are kept for
    dram_axiram."""
    bench, monitor = await run_stream(dut, "dram_sv_model", DRAM_STREAM, frames=DRAM_FRAMES,
                                      seed=DRAM_SEED, min_good=12)
    assert isinstance(bench.ram, SvDram)
    reference["tdi"] = deinterleaver_outputs(bench.start_cycles, int(dut.core_cycles.value))
    reference["packets"] = list(monitor.seen)


@cocotb.test()
async def dram_axiram(dut):
    """The stream of dram_sv_model with cocotbext-axi's AxiRam as the DRAM,
    each channel paused at random in 20% of cycles by a pause generator.
    Every packet after lock is correct, every unit boundary matches the
    model, and the deinterleaver output and the packets equal those of the
    run on the harness's DRAM model."""
    ram = AxiRamDram(dut, seed=DRAM_SEED)
    bench, monitor = await run_stream(dut, "dram_axiram", DRAM_STREAM, frames=DRAM_FRAMES,
                                      seed=DRAM_SEED, min_good=12, ram=ram)
    outputs = deinterleaver_outputs(bench.start_cycles, int(dut.core_cycles.value))
    written = sum(1 for address in range(0, harness.DRAM_BYTES, 4096)
                  if any(ram.ram.read(address, 4096)))
    dut._log.info(f"{len(outputs)} deinterleaver outputs, {len(monitor.seen)} packets, "
                  f"{written} pages of 4 KB written in the AxiRam")
    failures = []
    if not written:
        failures.append("the deinterleaver never wrote to the AxiRam")
    if not reference:
        failures.append("dram_sv_model gave no reference run")
    else:
        if outputs != reference["tdi"]:
            first = next((n for n, (a, b) in enumerate(zip(outputs, reference["tdi"])) if a != b),
                         min(len(outputs), len(reference["tdi"])))
            failures.append(f"deinterleaver outputs differ from the run on the harness's DRAM "
                            f"model from output {first} ({len(outputs)} against "
                            f"{len(reference['tdi'])})")
        if monitor.seen != reference["packets"]:
            failures.append(f"packets differ from the run on the harness's DRAM model "
                            f"({len(monitor.seen)} against {len(reference['packets'])})")
    assert not failures, failures

# ============================================================================
# test_top_realtime.py : LDPC real-time budget in a 64QAM stream
# ============================================================================

import contextlib

import cocotb
import numpy as np

import counters
import harness
import replay
import segments
import stream
from harness import tables
from dld_model import ldpc, ldpc_code
from segments import Segment, run_segments

# At 18.5 dB the codewords take several iterations of the fixed-point
# decoder, and the floating-point decoder still converges on each within the
# iteration limit. The test checks the second, so a change of the channel
# model that breaks the choice fails here.
SNR_DB = 18.5
FLOAT_ITERS = 15
MIN_BUSY_ITERS = 3

# At 15.5 dB the codewords of the stream do not converge, so each runs to the
# iteration limit.
SNR_LIMIT_DB = 15.5
MIN_AT_LIMIT = 9

# A 16QAM lead-in carries the stream through acquisition and the first
# channel estimates, and a 4QAM tail carries the last 64QAM frame past the
# deinterleaver.
LEAD_IN = Segment(tables.QAM_16, tables.RATE_06, 7, counted=False)
TAIL = Segment(tables.QAM_4, tables.RATE_06, 2, counted=False)
MIN_CODEWORDS = 12

captured = {}


@contextlib.contextmanager
def ldpc_at_reset_value():
    """run_segments with LDPC written back to its reset value once the stream
    configuration is done. The stream configuration writes LDPC with RT_ABORT
    clear, and the receiver decodes nothing in the few cycles before the
    value is restored."""
    saved = segments.configure

    async def configure(bench, regs, mode, two_iter=0):
        reset_value = await bench.apb.read(regs["DLD_REG_LDPC"])
        await saved(bench, regs, mode, two_iter)
        await bench.apb.write(regs["DLD_REG_LDPC"], reset_value)
        captured["ldpc"] = reset_value

    segments.configure = configure
    try:
        yield
    finally:
        segments.configure = saved


def field(regs, value, name):
    return (value & regs[f"DLD_LDPC_{name}_MASK"]) >> regs[f"DLD_LDPC_{name}_SHIFT"]


async def budget_stream(dut, name, snr_db, counted):
    """Four 64QAM rate-0.8 frames at snr_db with LDPC at its reset value.
    Returns the rate-0.8 codewords as (index, iterations, converged, model
    iterations, model converged, float iterations, float converged) and the
    failures. The decoder, counter and packet checks of the stream are made
    here, and the float results are left to the caller."""
    captured.clear()
    stream_plan = [LEAD_IN, Segment(tables.QAM_64, tables.RATE_08, 4, counted=counted), TAIL]
    with ldpc_at_reset_value():
        bench, _, monitor, _, failures = await run_segments(dut, name, 0, stream_plan, seed=41,
                                                            snr_db=snr_db)
    regs = bench.regs

    # Register values that the replays assume
    if field(regs, captured["ldpc"], "RT_ABORT") != 1:
        failures.append("LDPC.RT_ABORT does not reset set")
    if field(regs, captured["ldpc"], "MAX_ITERS") != stream.LDPC_MAX_ITERS:
        failures.append("LDPC.MAX_ITERS resets to another limit than the replay's")

    # Counters against the models, the real-time abort counter at zero
    _, errors = await counters.check_counters(
        dut, bench.apb, regs, bench.start_cycles, stream.LDPC_MAX_ITERS, stream.LDPC_OFFSET,
        bench.mode.bch_t, stream.TS_FLYWHEEL)
    failures += [f"counters: {error}" for error in errors]
    aborted = await bench.apb.read(regs["DLD_REG_CNT_RT_ABORT"])
    if aborted:
        failures.append(f"{aborted} codewords stopped by the real-time abort")

    # Iterations per codeword: decoder, model without a time limit, float
    end = int(dut.core_cycles.value)
    codes = {code.rate: code for code in ldpc_code.standard_codes()}
    inputs = replay.ldpc_inputs(bench.start_cycles, end)
    outputs = replay.ldpc_outputs(bench.start_cycles, end)
    rows = []
    for n, ((rate, _, llr), got) in enumerate(zip(inputs, outputs)):
        if rate != tables.RATE_08:
            continue
        llr = np.array(llr)
        _, converged, iters = ldpc.decode(codes[rate], llr, stream.LDPC_MAX_ITERS,
                                          stream.LDPC_OFFSET)
        _, float_converged, float_iters = ldpc_code.decode_minsum(codes[rate], llr, FLOAT_ITERS)
        rows.append((n, got["iters"], got["converged"], iters, int(converged), float_iters,
                     int(float_converged)))

    lines = [f"{name} at {snr_db} dB",
             f"{'codeword':>8}  {'iters':>5}  {'conv':>4}  {'model':>5}  {'conv':>4}  "
             f"{'float':>5}  {'conv':>4}"]
    lines += [f"{n:>8}  {a:>5}  {b:>4}  {c:>5}  {d:>4}  {e:>5}  {f:>4}"
              for n, a, b, c, d, e, f in rows]
    lines.append(f"codewords {len(rows)}, RT_ABORT count {aborted}, packets {monitor.received}, "
                 f"correct {monitor.good}, flagged {monitor.flagged}")
    with (harness.build_dir() / "realtime.txt").open("a") as log:
        log.write("\n".join(lines) + "\n")
    for line in lines:
        dut._log.info(line)
    if len(rows) < MIN_CODEWORDS:
        failures.append(f"{len(rows)} codewords decoded, at least {MIN_CODEWORDS} expected")
    return rows, failures


# ============================================================================
# Stream tests
# ============================================================================
@cocotb.test()
async def realtime_budget_64qam(dut):
    """PN420, 64QAM rate 0.8, with LDPC at its reset value and noise that
    costs the decoder several iterations a codeword. Every codeword must run
    the iterations of the decoder model without a time limit, none may be
    stopped by the real-time abort, and every packet of the 64QAM frames must
    arrive correct."""
    rows, failures = await budget_stream(dut, "realtime_budget_64qam", SNR_DB, counted=True)
    for n, *_, float_converged in rows:
        if not float_converged:
            failures.append(f"codeword {n}: the float decoder does not converge within "
                            f"{FLOAT_ITERS} iterations at {SNR_DB} dB")
    busy = sorted(row[3] for row in rows)
    if busy and busy[len(busy) // 2] < MIN_BUSY_ITERS:
        failures.append(f"median model iterations {busy[len(busy) // 2]}, "
                        f"at least {MIN_BUSY_ITERS} expected")
    assert not failures, failures


@cocotb.test()
async def realtime_limit_64qam(dut):
    """The same stream with noise that no codeword survives, so that each
    frame carries three codewords of 15 iterations. Every codeword must run
    the model's iterations without a time limit and none may be stopped by
    the real-time abort. The packets of the 64QAM frames are flagged, so they
    are not counted on."""
    rows, failures = await budget_stream(dut, "realtime_limit_64qam", SNR_LIMIT_DB,
                                         counted=False)
    at_limit = sum(1 for row in rows if row[1] == stream.LDPC_MAX_ITERS)
    if at_limit < MIN_AT_LIMIT:
        failures.append(f"{at_limit} codewords ran to the iteration limit, "
                        f"at least {MIN_AT_LIMIT} expected")
    assert not failures, failures

# ============================================================================
# test_top_sc.py : single-carrier streams from samples to transport stream
# ============================================================================

import cocotb

from harness import tables
from segments import Segment, run_segments

QAM_4NR, QAM_4, QAM_16, QAM_32, QAM_64 = (tables.QAM_4NR, tables.QAM_4, tables.QAM_16,
                                          tables.QAM_32, tables.QAM_64)
RATE_04, RATE_06, RATE_08 = tables.RATE_04, tables.RATE_06, tables.RATE_08
CARRIER_SINGLE = 1

# Frames that carry a stream through acquisition, and the last two, of which
# the final one is never announced and the one before it stays partly in the
# deinterleaver. None of them is counted on. The lead-in lengths are those of
# the multi-carrier mode tests, since the header search sees the same headers.
LEAD_IN_FRAMES = {0: 5, 1: 7, 2: 8}
TAIL_FRAMES = 2


@cocotb.test()
async def sc_pn420_one_iter(dut):
    """Single carrier, PN420, one iteration, M = 1 at 25 dB. SI switches the
    stream from 16QAM to 64QAM. Every packet of the counted 16QAM and 64QAM
    frames arrives correct, and every unit boundary matches the model."""
    segments = [Segment(QAM_16, RATE_06, LEAD_IN_FRAMES[0], counted=False),
                Segment(QAM_16, RATE_06, 1),
                Segment(QAM_64, RATE_06, 1),
                Segment(QAM_64, RATE_06, TAIL_FRAMES, counted=False)]
    *_, failures = await run_segments(dut, "sc_pn420_one_iter", 0, segments, seed=41,
                                      carrier=CARRIER_SINGLE)
    assert not failures, failures


@cocotb.test()
async def sc_pn945_two_iter(dut):
    """Single carrier, PN945, two iterations, M = 1 at 25 dB, all in 64QAM.
    Every packet of the counted frames arrives correct, and every unit
    boundary, the window and both tap lists of each frame included, matches
    the model."""
    segments = [Segment(QAM_64, RATE_06, LEAD_IN_FRAMES[2], counted=False),
                Segment(QAM_64, RATE_06, 1),
                Segment(QAM_64, RATE_06, TAIL_FRAMES, counted=False)]
    *_, failures = await run_segments(dut, "sc_pn945_two_iter", 2, segments, seed=42,
                                      carrier=CARRIER_SINGLE, two_iter=1)
    assert not failures, failures


@cocotb.test()
async def sc_pn420_two_iter(dut):
    """Single carrier, PN420, two iterations, M = 1 at 25 dB. SI switches the
    stream from 64QAM to 16QAM, so iteration 2 takes its decisions across a
    change of constellation. Every packet of the counted frames arrives
    correct, and every unit boundary matches the model."""
    # Lock rose 6.1 frames into this stream, later than with one iteration,
    # so the lead-in is two frames longer
    segments = [Segment(QAM_64, RATE_06, LEAD_IN_FRAMES[0] + 2, counted=False),
                Segment(QAM_64, RATE_06, 1),
                Segment(QAM_16, RATE_06, 1),
                Segment(QAM_16, RATE_06, TAIL_FRAMES, counted=False)]
    *_, failures = await run_segments(dut, "sc_pn420_two_iter", 0, segments, seed=43,
                                      carrier=CARRIER_SINGLE, two_iter=1)
    assert not failures, failures


@cocotb.test()
async def sc_pn945_one_iter(dut):
    """Single carrier, PN945, one iteration, M = 1 at 25 dB, all in 16QAM.
    Every packet of the counted frames arrives correct, and every unit
    boundary matches the model."""
    segments = [Segment(QAM_16, RATE_06, LEAD_IN_FRAMES[2], counted=False),
                Segment(QAM_16, RATE_06, 1),
                Segment(QAM_16, RATE_06, TAIL_FRAMES, counted=False)]
    *_, failures = await run_segments(dut, "sc_pn945_one_iter", 2, segments, seed=44,
                                      carrier=CARRIER_SINGLE)
    assert not failures, failures


@cocotb.test()
async def sc_pn595_modes(dut):
    """Single carrier, PN595, one iteration, M = 1 at 30 dB. SI switches the
    stream to 4QAM at rate 0.4 for one frame, 4QAM-NR at rate 0.8 for one
    codeword over two frames, then 32QAM at rate 0.6 with its codewords half
    a codeword late, so that the demapper starts out of phase. With
    PHASE_FAIL_COUNT at 2 the search must realign within three frames. Every
    packet of the 4QAM and 4QAM-NR frames and of every 32QAM codeword that
    starts from the fourth 32QAM frame on arrives correct, PHASE_SWITCH is
    raised, and every unit boundary matches the model, the demapper's phase
    switches included."""
    half = 7488 // 2
    segments = [Segment(QAM_16, RATE_06, LEAD_IN_FRAMES[1], counted=False),
                Segment(QAM_4, RATE_04, 1),
                Segment(QAM_4NR, RATE_08, 2),
                Segment(QAM_32, RATE_06, 5, lead_bits=half, first_counted=3),
                Segment(QAM_16, RATE_06, TAIL_FRAMES, counted=False)]
    bench, *_, compared, failures = await run_segments(
        dut, "sc_pn595_modes", 1, segments, seed=45, snr_db=30.0, fail_count=2,
        carrier=CARRIER_SINGLE)
    regs = bench.regs
    irq = await bench.apb.read(regs["DLD_REG_IRQ_STATUS"])
    if not irq >> regs["DLD_IRQ_PHASE_SWITCH"] & 1:
        failures.append(f"IRQ_STATUS {irq:#010x} without PHASE_SWITCH")
    dut._log.info(f"phase switches in the demapper replay: {compared.get('phase switches')}")
    if not compared.get("phase switches"):
        failures.append("the demapper replay placed no phase switch")
    assert not failures, failures

# ============================================================================
# test_top_sc.py : single-carrier streams from samples to transport stream
# ============================================================================

import cocotb

from harness import tables
from segments import Segment, run_segments

QAM_16, QAM_64 = tables.QAM_16, tables.QAM_64
RATE_06 = tables.RATE_06
CARRIER_SINGLE = 1

# Frames that carry a stream through acquisition, and the last two, of which
# the final one is never announced and the one before it stays partly in the
# deinterleaver. None of them is counted on. The lead-in lengths are those of
# the multi-carrier mode tests, since the header search sees the same headers.
LEAD_IN_FRAMES = {0: 5, 2: 8}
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

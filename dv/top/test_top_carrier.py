# ============================================================================
# test_top_carrier.py : carrier phase and frequency steps after lock
# ============================================================================

import math

import cocotb

from harness import tables
from segments import Segment, run_segments

QAM_16, RATE_06 = tables.QAM_16, tables.RATE_06
PN420 = 0
FRAME_SAMPLES = 4 * (tables.HDR_LEN[PN420] + tables.BODY_LEN)


@cocotb.test()
async def phase_step_after_lock(dut):
    """Multi-carrier 16QAM rate 0.6 PN420, M = 1, 25 dB. After lock the
    carrier steps by 100 Hz at the header of frame 6, which the receiver
    has to track as a residual offset, and its phase steps by 60 degrees
    between frames 6 and 7. Every packet of frames 6 to 8 arrives correct,
    and every unit boundary matches the model."""
    steps = [(6 * FRAME_SAMPLES, 0.0, 100.0),
             (7 * FRAME_SAMPLES, math.pi / 3, 0.0)]
    segments = [Segment(QAM_16, RATE_06, 6, counted=False),
                Segment(QAM_16, RATE_06, 3),
                Segment(QAM_16, RATE_06, 2, counted=False)]
    *_, failures = await run_segments(dut, "phase_step_after_lock", PN420, segments,
                                      seed=66, steps=steps)
    assert not failures, failures

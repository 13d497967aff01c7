# ============================================================================
# test_top_channels.py : echo and Doppler channels at the top level
# ============================================================================

import cocotb

from harness import tables
from segments import Segment, run_segments

QAM_4NR, QAM_4, QAM_16, QAM_32, QAM_64 = (tables.QAM_4NR, tables.QAM_4, tables.QAM_16,
                                          tables.QAM_32, tables.QAM_64)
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
                      two_iter=0):
    """Plays one stream of segments at M = 1 and 25 dB through a channel
    profile, with the checks of segments.run_segments: every packet, the
    correct packets of each counted segment, lock before the first counted
    segment, the header mode found and every unit replay, whose model slices
    with the SI history. Returns the failures."""
    *_, failures = await run_segments(dut, name, hdr_mode, segments, seed, two_iter=two_iter,
                                      profile=profile, doppler_hz=doppler_hz)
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
    those frames arrives correct. The alias test steps on this channel, so
    the fine loop and lock come a frame later, in the 16QAM frame, and only
    the 64QAM frames are counted."""
    segments = [LEAD_IN[0],
                Segment(QAM_16, RATE_06, 1, counted=False),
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


@cocotb.test()
async def echo_40us_qam32_two_iter(dut):
    """PN945, a 0 dB echo at 302 symbols, two reconstruction iterations, 25
    dB: 32QAM rate 0.6 for two frames, five codewords from the first
    frame's start, so iteration 2 takes 32QAM decisions. Every packet of
    those frames arrives correct and every unit boundary matches the
    model."""
    segments = [LEAD_IN[2], Segment(QAM_32, RATE_06, 2), TAIL]
    failures = await run_channel(dut, "echo_40us_qam32_two_iter", 2, segments, seed=46,
                                 profile="echo_40us", two_iter=1)
    assert not failures, failures


@cocotb.test()
async def echo_40us_nr_two_iter(dut):
    """The channel of echo_40us_qam32_two_iter with 4QAM-NR rate 0.6 for one
    codeword over two frames, so iteration 2 takes 4QAM-NR decisions."""
    segments = [LEAD_IN[2], Segment(QAM_4NR, RATE_06, 2), TAIL]
    failures = await run_channel(dut, "echo_40us_nr_two_iter", 2, segments, seed=47,
                                 profile="echo_40us", two_iter=1)
    assert not failures, failures

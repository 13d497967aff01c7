# ============================================================================
# test_top_modechg.py : mode changes signalled mid-stream
# ============================================================================

import cocotb

import replay
from harness import Cycles, tables
from segments import Segment, run_segments
from stream import FRAME_CYCLES

QAM_4, QAM_16, QAM_64 = tables.QAM_4, tables.QAM_16, tables.QAM_64
RATE_06, RATE_08 = tables.RATE_06, tables.RATE_08
PN420, PN945 = 0, 2

# Lead-in frames that carry a stream through acquisition, as in the mode
# tests, and none of them counted on
LEAD_IN = Segment(QAM_16, RATE_06, 5, counted=False)


async def read_field(bench, register, field):
    regs = bench.regs
    value = await bench.apb.read(regs[f"DLD_REG_{register}"])
    return (value & regs[f"DLD_{register}_{field}_MASK"]) >> regs[f"DLD_{register}_{field}_SHIFT"]


def restarts_seen():
    """Deinterleaver outputs that open a fill, as (output index, M of the
    frame it belongs to)."""
    opened = []
    for n, (_, value) in enumerate(replay.read_record("tdi_demap")):
        item = replay.fields(value, replay.TDI_DEMAP)
        if item["disc"]:
            opened.append((n, replay.fields(item["mode"], replay.MODE)["tdi_m"]))
    return opened


@cocotb.test()
async def m_change_by_si(dut):
    """SI changes M from 1 to 2 at frame 8 of a 16QAM rate 0.6 PN420 stream,
    through the test entries of the SI mode map, with MODE.TDI_M left at 1.
    With EQ.SI_M_CONFIRM at its reset value of 2 the new M is taken at frame
    9, the second frame whose SI gives it. The deinterleaver restarts once,
    its second fill opens with a frame of M = 2, RX_MODE.TDI_M reads 2 and
    CNT_TDI_RESTART 1, every packet that arrives unflagged is correct and in
    order, and every packet of frames 5, 6, 9 and 10 is correct. Frame 7 is
    not counted on, because the restart drops what the deinterleaver holds of
    it, and neither is frame 8, which is deinterleaved with the old M."""
    segments = [LEAD_IN,
                Segment(QAM_16, RATE_06, 2),
                Segment(QAM_16, RATE_06, 1, counted=False),
                Segment(QAM_16, RATE_06, 3, tdi_m=2, first_counted=1),
                Segment(QAM_16, RATE_06, 3, counted=False)]
    bench, *_, failures = await run_segments(dut, "m_change_by_si", PN420, segments, seed=61,
                                             tdi_m=1)
    m_used = await read_field(bench, "RX_MODE", "TDI_M")
    restarts = await bench.apb.read(bench.regs["DLD_REG_CNT_TDI_RESTART"])
    opened = restarts_seen()
    dut._log.info(f"RX_MODE.TDI_M {m_used}, CNT_TDI_RESTART {restarts}, fills opened {opened}")
    if m_used != 2:
        failures.append(f"RX_MODE.TDI_M {m_used}, expected 2")
    if restarts != 1:
        failures.append(f"CNT_TDI_RESTART {restarts}, expected 1")
    if [m for _, m in opened] != [1, 2]:
        failures.append(f"fills opened with M {[m for _, m in opened]}, expected [1, 2]")
    assert not failures, failures


@cocotb.test()
async def header_mode_change(dut):
    """The header mode changes from PN420 to PN945 at frame 8 with automatic
    header mode. Frame sync is lost, the automatic search finds PN945 and
    decoding resumes: every unflagged packet is correct and in order, every
    packet of the last three PN945 frames before the tail is correct, and
    RX_MODE.HDR_MODE and CNT_SYNC_LOST show the new mode and one loss, and
    every packet of frame 5 is correct. Frames 6 and 7 are not counted on:
    the cyclic reconstruction of frame 7 reads the new header as if it were
    the old one, and at M = 1 received frame 7 also carries most of the
    symbols mapped in frame 6."""
    segments = [LEAD_IN,
                Segment(QAM_16, RATE_06, 1),
                Segment(QAM_16, RATE_06, 2, counted=False),
                Segment(QAM_16, RATE_06, 13, counted=False, hdr_mode=PN945),
                Segment(QAM_16, RATE_06, 3),
                Segment(QAM_16, RATE_06, 2, counted=False)]
    bench, *_, failures = await run_segments(dut, "header_mode_change", PN420, segments,
                                             seed=62, tdi_m=1)
    lost = await bench.apb.read(bench.regs["DLD_REG_CNT_SYNC_LOST"])
    dut._log.info(f"CNT_SYNC_LOST {lost}")
    if lost != 1:
        failures.append(f"CNT_SYNC_LOST {lost}, expected 1")
    assert not failures, failures


@cocotb.test()
async def qam_change_two_iter(dut):
    """Two reconstruction iterations, M = 2, PN420: SI changes 16QAM to 64QAM
    at frame 9 and 64QAM to 4QAM at frame 11. Lock came after 6.1 frames with
    two iterations, so the lead-in is two frames longer than the other
    streams' five. Around each change a received
    frame holds symbols mapped in up to three frames, and iteration 1 must
    slice each in the constellation of its own frame. Every packet of every
    counted frame is correct, and the unit replays, whose model slices the
    same way, match bit for bit, the decision window load included."""
    segments = [Segment(QAM_16, RATE_06, 7, counted=False),
                Segment(QAM_16, RATE_06, 2),
                Segment(QAM_64, RATE_08, 2),
                Segment(QAM_4, RATE_06, 2),
                Segment(QAM_16, RATE_06, 3, counted=False)]
    *_, failures = await run_segments(dut, "qam_change_two_iter", PN420, segments, seed=63,
                                      tdi_m=2, two_iter=1)
    assert not failures, failures


@cocotb.test()
async def carrier_change(dut):
    """MODE.CARRIER is written to single-carrier 7.5 frames into a PN420
    16QAM rate 0.6 stream at M = 1, between the arrivals of headers 7 and 8
    at the frame ring, so header 8 commits it and frame 8, the first
    single-carrier frame sent, is the first processed in that mode. Every
    header written to the ring before the one of frame 8 is tagged
    multi-carrier and every one from it on single-carrier, every packet of
    frames 5 and 6 and of the three counted single-carrier frames is
    correct, and the frame processing replay compares the frames on both
    sides of the change, each in the mode tagged on it."""
    change = 8
    segments = [LEAD_IN,
                Segment(QAM_16, RATE_06, 2),
                Segment(QAM_16, RATE_06, 1, counted=False),
                Segment(QAM_16, RATE_06, 3, counted=False, carrier=1),
                Segment(QAM_16, RATE_06, 3, carrier=1),
                Segment(QAM_16, RATE_06, 2, counted=False)]
    played = []

    async def switch(bench, sender):
        played.append(int(dut.core_cycles.value))
        await Cycles(dut, int((change - 0.5) * FRAME_CYCLES[PN420]))
        regs = bench.regs
        value = await bench.apb.read(regs["DLD_REG_MODE"])
        await bench.apb.write(regs["DLD_REG_MODE"], value | 1 << regs["DLD_MODE_CARRIER_SHIFT"])

    bench, *_, failures = await run_segments(dut, "carrier_change", PN420, segments, seed=64,
                                             tdi_m=1, during=switch)

    # Carrier mode of each header written to the ring, by the sent frame
    # whose time it was written in. Acquisition delays the ring by 1,023
    # symbols, well under a frame.
    headers = [(cycle, replay.fields(value, replay.ACQ_RING))
               for cycle, value in replay.read_record("acq_ring", bench.start_cycles)]
    tagged = [((cycle - played[0]) // FRAME_CYCLES[PN420],
               replay.fields(item["mode"], replay.MODE)["carrier"])
              for cycle, item in headers if item["hdr_start"]]
    dut._log.info(f"headers as (sent frame, carrier): {tagged}")
    wrong = [(frame, carrier) for frame, carrier in tagged if carrier != int(frame >= change)]
    if not tagged:
        failures.append("no header was written to the frame ring")
    if wrong:
        failures.append(f"headers tagged with the wrong carrier mode: {wrong[:4]}")
    assert not failures, failures

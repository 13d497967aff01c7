# ============================================================================
# test_top_si.py : SI decided wrongly for one frame in automatic mode
# ============================================================================

import cocotb

from harness import Cycles, tables
from segments import Segment, run_segments
from stream import FRAME_CYCLES
from test_top_modechg import read_field, restarts_seen

QAM_16, RATE_06 = tables.QAM_16, tables.RATE_06
PN420 = 0
WRONG_FRAME = 6
SI_M_CONFIRM_SHIFT = 16
SI_M_CONFIRM_RESET = 2

# A frame's SI is decided about 0.7 frames after its successor's header has
# been played, so 9 frames into the stream frame 7 is decided and frame 8,
# the first sent at M = 2, is not
READ_AT_FRAMES = 9


@cocotb.test()
async def si_wrong_one_frame(dut):
    """16QAM rate 0.6 PN420 at M = 1 in automatic mode. Frame 6 is sent with
    the SI pattern of 16QAM rate 0.6 at M = 2, its data still interleaved
    at M = 1. With EQ.SI_M_CONFIRM at its reset value of 2 a new M is taken
    only once two consecutive frames have decided it, while constellation
    and rate follow each frame's own SI, so frame 6 decodes at M = 1 and
    the deinterleaver does not restart: CNT_TDI_RESTART reads 0 and
    RX_MODE.TDI_M 1 once frame 7 is processed. From frame 8 on every frame
    is sent at M = 2. Frames 8 and 9 decide it, the deinterleaver restarts
    once at frame 9 and frame 8, sent at M = 2 and taken at M = 1, is lost
    with the tail of frame 7 that the transmitter's own restart drops. At
    the end CNT_TDI_RESTART reads 1, RX_MODE.TDI_M 2, the fills open with
    M = 1 and then M = 2, and every packet of frames 5, 6, 9 and 10 is
    correct."""
    early = {}

    async def before_change(bench, sender):
        await Cycles(dut, READ_AT_FRAMES * FRAME_CYCLES[PN420])
        early["restarts"] = await bench.apb.read(bench.regs["DLD_REG_CNT_TDI_RESTART"])
        early["tdi_m"] = await read_field(bench, "RX_MODE", "TDI_M")
        early["eq"] = await bench.apb.read(bench.regs["DLD_REG_EQ"])

    wrong = tables.mode_pattern(QAM_16, RATE_06, 2)
    segments = [Segment(QAM_16, RATE_06, 5, counted=False),
                Segment(QAM_16, RATE_06, 1),
                Segment(QAM_16, RATE_06, 1),
                Segment(QAM_16, RATE_06, 1, counted=False),
                Segment(QAM_16, RATE_06, 1, counted=False, tdi_m=2),
                Segment(QAM_16, RATE_06, 2, tdi_m=2),
                Segment(QAM_16, RATE_06, 3, counted=False)]
    bench, *_, failures = await run_segments(dut, "si_wrong_one_frame", PN420, segments,
                                             seed=67, tdi_m=1, during=before_change,
                                             si_override={WRONG_FRAME: wrong})

    dut._log.info(f"before the change of M: {early}")
    if not early:
        failures.append("the registers were not read before the change of M")
    else:
        confirm = early["eq"] >> SI_M_CONFIRM_SHIFT & 3
        if confirm != SI_M_CONFIRM_RESET:
            failures.append(f"EQ.SI_M_CONFIRM reads {confirm}, reset value "
                            f"{SI_M_CONFIRM_RESET} expected")
        if early["restarts"]:
            failures.append(f"CNT_TDI_RESTART {early['restarts']} after the frame with the "
                            f"wrong SI, 0 expected")
        if early["tdi_m"] != 1:
            failures.append(f"RX_MODE.TDI_M {early['tdi_m']} after the frame with the wrong "
                            f"SI, 1 expected")

    m_used = await read_field(bench, "RX_MODE", "TDI_M")
    restarts = await bench.apb.read(bench.regs["DLD_REG_CNT_TDI_RESTART"])
    opened = restarts_seen()
    dut._log.info(f"at the end: RX_MODE.TDI_M {m_used}, CNT_TDI_RESTART {restarts}, "
                  f"fills opened {opened}")
    if m_used != 2:
        failures.append(f"RX_MODE.TDI_M {m_used} at the end, 2 expected")
    if restarts != 1:
        failures.append(f"CNT_TDI_RESTART {restarts} at the end, 1 expected")
    if [m for _, m in opened] != [1, 2]:
        failures.append(f"fills opened with M {[m for _, m in opened]}, [1, 2] expected")
    assert not failures, failures

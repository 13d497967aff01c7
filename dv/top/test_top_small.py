# ============================================================================
# test_top_small.py : stream test of the small build
# ============================================================================

import cocotb
from cocotb.triggers import Timer

import harness
from harness import tables
from segments import Segment, run_segments
from stream import FRAME_CYCLES

CORE_PERIOD_PS = 1653

MODE_SMALL_RESET = 0x0000_0122


async def check_build_limits(bench):
    """Register behaviour of the small build while the receiver is stopped:
    BUILD.SMALL, the MODE reset value, refused 4QAM-NR and 32QAM writes,
    a write with pstrb[0] low that leaves QAM alone, a refused TBL_NR access
    and DEMAP reading zero."""
    regs = bench.regs
    apb = bench.apb
    build = await apb.read(regs["DLD_REG_BUILD"])
    assert build & regs["DLD_BUILD_SMALL_MASK"], f"BUILD {build:#010x} without SMALL"
    mode = await apb.read(regs["DLD_REG_MODE"])
    assert mode == MODE_SMALL_RESET, f"MODE {mode:#010x}, reset value {MODE_SMALL_RESET:#010x}"
    active = await apb.read(regs["DLD_REG_MODE_ACTIVE"])
    errors = await apb.read(regs["DLD_REG_CNT_APB_ERR"])

    # Constellations that the small build lacks
    for qam in (tables.QAM_4NR, tables.QAM_32):
        value = (mode & ~regs["DLD_MODE_QAM_MASK"]) | qam << regs["DLD_MODE_QAM_SHIFT"]
        await apb.write(regs["DLD_REG_MODE"], value | 2 << regs["DLD_MODE_RATE_SHIFT"],
                        error_expected=True)
        after = await apb.read(regs["DLD_REG_MODE"])
        assert after == mode, f"MODE {after:#010x} after a refused write of QAM {qam}"
        after = await apb.read(regs["DLD_REG_MODE_ACTIVE"])
        assert after == active, f"MODE_ACTIVE {after:#010x} after a refused write of QAM {qam}"
    count = await apb.read(regs["DLD_REG_CNT_APB_ERR"])
    assert count == errors + 2, f"CNT_APB_ERR {count} after two refused writes, was {errors}"

    # pstrb[0] low: QAM untouched, RATE written
    value = tables.QAM_32 << regs["DLD_MODE_QAM_SHIFT"] | 2 << regs["DLD_MODE_RATE_SHIFT"]
    await apb.write(regs["DLD_REG_MODE"], value, strb=0xE)
    after = await apb.read(regs["DLD_REG_MODE"])
    qam = (after & regs["DLD_MODE_QAM_MASK"]) >> regs["DLD_MODE_QAM_SHIFT"]
    rate = (after & regs["DLD_MODE_RATE_MASK"]) >> regs["DLD_MODE_RATE_SHIFT"]
    assert (qam, rate) == (tables.QAM_16, 2), f"MODE {after:#010x} after a write with pstrb 0xE"

    # No NR codebook and no phase search
    await apb.write(harness.TBL_NR << 12, 0x1234, error_expected=True)
    count = await apb.read(regs["DLD_REG_CNT_APB_ERR"])
    assert count == errors + 3, f"CNT_APB_ERR {count} after a TBL_NR write, was {errors + 2}"
    await apb.write(regs["DLD_REG_DEMAP"], 2 << regs["DLD_DEMAP_PHASE_FAIL_COUNT_SHIFT"])
    demap = await apb.read(regs["DLD_REG_DEMAP"])
    assert demap == 0, f"DEMAP {demap:#010x} in the small build"


@cocotb.test()
async def small_build_stream(dut):
    """Multi-carrier 16QAM rate 0.6 PN420 at M = 240 over eight frames. Every
    frame processed is replayed bit for bit up to the deinterleaver input,
    and no symbol leaves the deinterleaver before its fill allows."""
    segments = [Segment(tables.QAM_16, tables.RATE_06, 8, counted=False)]
    _, _, monitor, compared, failures = await run_segments(
        dut, "small_build_stream", 0, segments, seed=41, tdi_m=240, small=True,
        before_enable=check_build_limits)
    if monitor.good or monitor.received:
        failures.append(f"{monitor.received} packets out of the deinterleaver's fill")
    if compared.get("frame processing", 0) < 3744:
        failures.append("no whole frame reached the deinterleaver")
    assert not failures, failures


async def log_progress(bench, sender):
    """Frames played so far and packets out, every ten frames, so that a run
    cut short still shows how far it went."""
    dut = bench.dut
    step = 10 * FRAME_CYCLES[0]
    while True:
        await Timer(step * CORE_PERIOD_PS, "ps")
        cycles, rate = bench.throughput()
        dut._log.info(f"{cycles / FRAME_CYCLES[0]:.0f} frames, "
                      f"{int(dut.ts_pkt_count.value)} packets, {rate:.0f} cycles per second")


@cocotb.test()
async def small_build_decode(dut):
    """Multi-carrier 16QAM rate 0.6 PN420 at M = 240 through the whole
    deinterleaver delay of 170 frames. The codewords of frames 10 to 15,
    sent after lock, must all leave as correct packets, and every packet
    out must be one that was sent, in order."""
    segments = [
        Segment(tables.QAM_16, tables.RATE_06, 10, counted=False),
        Segment(tables.QAM_16, tables.RATE_06, 6),
        Segment(tables.QAM_16, tables.RATE_06, 176, counted=False),
    ]
    _, _, monitor, _, failures = await run_segments(
        dut, "small_build_decode", 0, segments, seed=43, tdi_m=240, small=True,
        during=log_progress, replays=False)
    if not monitor.good:
        failures.append("no correct packet left the small build")
    assert not failures, failures

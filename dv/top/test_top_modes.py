# ============================================================================
# test_top_modes.py : every data and header mode decoded at the top level
# ============================================================================

import cocotb

import counters
from dld_model import ctrl
from harness import Cycles, tables
from segments import Segment, run_segments

QAM_4NR, QAM_4, QAM_16, QAM_32, QAM_64 = (tables.QAM_4NR, tables.QAM_4, tables.QAM_16,
                                          tables.QAM_32, tables.QAM_64)
RATE_04, RATE_06, RATE_08 = tables.RATE_04, tables.RATE_06, tables.RATE_08

# At zero carrier offset the first frame decoded was the fifth in PN420 and the
# seventh in PN945, so the lead-in that carries a stream through acquisition
# is longer in the longer header modes. In these runs the last frame of a stream is not
# announced, and the frame before it stays partly in the deinterleaver. None
# of these frames is counted on.
LEAD_IN = {0: Segment(QAM_16, RATE_06, 5, counted=False),
           1: Segment(QAM_16, RATE_06, 7, counted=False),
           2: Segment(QAM_16, RATE_06, 8, counted=False)}
TAIL = Segment(QAM_4, RATE_06, 2, counted=False)


async def check_drops(dut, bench, switches):
    """Each phase switch drops the half codeword in progress. CNT_CW_DROP
    counts at least one drop per switch of the demapper replay, CW_DROP is
    pending with it, and on the stopped receiver it is masked and cleared."""
    apb, regs = bench.apb, bench.regs
    counts = await counters.read_all_counters(apb)
    irq = await apb.read(regs["DLD_REG_IRQ_STATUS"])
    dut._log.info(f"CNT_CW_DROP {counts['CW_DROP']} for {switches} phase switches")
    failures = counters.irq_follows_counters(irq, counts)
    if counts["CW_DROP"] < max(1, switches or 0):
        failures.append(f"CNT_CW_DROP {counts['CW_DROP']} for {switches} phase switches")
    await apb.write(regs["DLD_REG_CTRL"], regs["DLD_CTRL_AUTO_MODE_MASK"])
    await Cycles(dut, 50_000)
    if irq & ctrl.irq_bit("CW_DROP"):
        failures += await counters.check_irq_mask(dut, apb, regs, "CW_DROP")
    return failures


@cocotb.test()
async def square_modes_pn420(dut):
    """4, 16 and 64QAM at rates 0.4, 0.6 and 0.8, one frame each, in one
    PN420 stream whose SI changes the mode at every frame. Every packet of
    every counted frame arrives correct."""
    segments = [LEAD_IN[0]]
    segments += [Segment(QAM_4, rate, 1) for rate in (RATE_04, RATE_06, RATE_08)]
    segments += [Segment(QAM_16, RATE_04, 1), Segment(QAM_16, RATE_08, 1)]
    segments += [Segment(QAM_64, rate, 1) for rate in (RATE_04, RATE_06, RATE_08)]
    segments += [Segment(QAM_16, RATE_06, 1), TAIL]
    *_, failures = await run_segments(dut, "square_modes_pn420", 0, segments, seed=31,
                                      snr_db=30.0)
    assert not failures, failures


@cocotb.test()
async def qam32_phase_search_pn595(dut):
    """32QAM at rates 0.4 and 0.8 from a frame start, five codewords over two
    frames each, then rate 0.6 with its codewords half a codeword late, so
    that the receiver starts out of phase. With PHASE_FAIL_COUNT at 2 the
    search must realign within three frames, and every codeword that starts
    from there on must decode. The half codeword dropped at each switch is
    counted and raises CW_DROP, which is masked and cleared."""
    half = 7488 // 2
    segments = [LEAD_IN[1],
                Segment(QAM_32, RATE_04, 2),
                Segment(QAM_32, RATE_08, 2),
                Segment(QAM_32, RATE_06, 5, lead_bits=half, first_counted=3),
                TAIL]
    bench, *_, compared, failures = await run_segments(
        dut, "qam32_phase_search_pn595", 1, segments, seed=32, snr_db=30.0, fail_count=2)
    regs = bench.regs
    irq = await bench.apb.read(regs["DLD_REG_IRQ_STATUS"])
    if not irq >> regs["DLD_IRQ_PHASE_SWITCH"] & 1:
        failures.append(f"IRQ_STATUS {irq:#010x} without PHASE_SWITCH")
    dut._log.info(f"phase switches in the demapper replay: {compared.get('phase switches')}")
    if not compared.get("phase switches"):
        failures.append("the demapper replay placed no phase switch")
    failures += await check_drops(dut, bench, compared.get("phase switches"))
    assert not failures, failures


@cocotb.test()
async def qam32_search_count4_pn595(dut):
    """The stream of qam32_phase_search_pn595 with PHASE_FAIL_COUNT at its
    reset value of 4. The search must realign within three frames of the
    rate 0.6 run and stay there, so every codeword that starts from its
    fourth frame on must decode."""
    half = 7488 // 2
    segments = [LEAD_IN[1],
                Segment(QAM_32, RATE_04, 2),
                Segment(QAM_32, RATE_08, 2),
                Segment(QAM_32, RATE_06, 5, lead_bits=half, first_counted=3),
                TAIL]
    bench, *_, compared, failures = await run_segments(
        dut, "qam32_search_count4_pn595", 1, segments, seed=34, snr_db=30.0)
    regs = bench.regs
    irq = await bench.apb.read(regs["DLD_REG_IRQ_STATUS"])
    if not irq >> regs["DLD_IRQ_PHASE_SWITCH"] & 1:
        failures.append(f"IRQ_STATUS {irq:#010x} without PHASE_SWITCH")
    dut._log.info(f"phase switches in the demapper replay: {compared.get('phase switches')}")
    if not compared.get("phase switches"):
        failures.append("the demapper replay placed no phase switch")
    assert not failures, failures


@cocotb.test()
async def nr_modes_pn945(dut):
    """4QAM-NR at rates 0.4, 0.6 and 0.8, one codeword over two frames each,
    in a PN945 stream."""
    segments = [LEAD_IN[2]] + [Segment(QAM_4NR, rate, 2) for rate in (RATE_04, RATE_06, RATE_08)]
    segments.append(TAIL)
    *_, failures = await run_segments(dut, "nr_modes_pn945", 2, segments, seed=33)
    assert not failures, failures

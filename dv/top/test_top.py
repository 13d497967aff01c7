# ============================================================================
# test_top.py : top-level tests from samples to transport stream
# ============================================================================

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import harness
from harness import Bench, Registers, tables, tx
from stream import run_stream

STATUS_RESET = 0x03FF0003


# ============================================================================
# Reset and APB
# ============================================================================
@cocotb.test()
async def outputs_quiet_in_reset(dut):
    """While rst_n is low an APB transfer is never completed and every output
    that starts a transfer stays low."""
    bench = Bench(dut)
    await ClockCycles(dut.clk, 5)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_paddr.value = 0
    dut.apb_pwrite.value = 0
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    for _ in range(20):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in ("apb_pready", "ts_valid", "m_axi_awvalid", "m_axi_wvalid",
                     "m_axi_arvalid", "m_axi_bready", "m_axi_rready", "irq", "lock"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    await FallingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    await bench.reset()


@cocotb.test()
async def apb_unmapped_first_cycle(dut):
    """An access in the first cycle after reset ends completes with the reset
    value, and an unmapped region gives PSLVERR with read data zero."""
    regs = Registers()
    bench = Bench(dut)
    await ClockCycles(dut.clk, 10)
    dut.rst_n.value = 1
    dut.adc_rst_n.value = 1
    await RisingEdge(dut.clk)
    data = await bench.apb.read(regs["DLD_REG_ID"])
    assert data == regs["DLD_ID_VALUE"], f"ID read {data:#x}"
    data = await bench.apb.read(harness.UNMAPPED_REGION << 12, error_expected=True)
    assert data == 0, f"unmapped read returned {data:#x}"
    await bench.apb.write((harness.UNMAPPED_REGION << 12) | 4, 0xA5A5A5A5, error_expected=True)
    data = await bench.apb.read((harness.UNMAPPED_REGION << 12) | 4, error_expected=True)
    assert data == 0


@cocotb.test()
async def status_reset_value(dut):
    """STATUS reads its reset value in the first access after reset."""
    regs = Registers()
    bench = Bench(dut)
    await ClockCycles(dut.clk, 10)
    dut.rst_n.value = 1
    dut.adc_rst_n.value = 1
    await RisingEdge(dut.clk)
    status = await bench.apb.read(regs["DLD_REG_STATUS"])
    assert status == STATUS_RESET, f"STATUS {status:#010x}, reset value {STATUS_RESET:#010x}"


@cocotb.test()
async def table_readback(dut):
    """Every table region of the large build reads back what was written
    while the receiver is stopped. Unused words of TBL_SI read zero."""
    bench = Bench(dut)
    await bench.reset()
    await bench.load_tables(bch_t=2, bus_model=True)
    mismatches = []
    for region, words in harness.table_images(bch_t=2):
        words = np.array(words, dtype=np.int64)
        if region == harness.TBL_SI:
            words[3:256:4] = 0
            words[256:][words[256:] >> 31 == 0] = 0
        back = await bench.table_read(region, len(words))
        bad = [a for a, (w, b) in enumerate(zip(words, back)) if int(w) != b]
        if bad:
            mismatches.append(f"region {region}: {len(bad)} words differ, first at {bad[0]}")
    assert not mismatches, "; ".join(mismatches)


@cocotb.test()
async def table_access_refused(dut):
    """PSLVERR and no effect for a word past its region, a write with a strobe
    clear, and any table access while the receiver runs."""
    regs = Registers()
    bench = Bench(dut)
    await bench.reset()
    await bench.wait_tables_open(regs)
    outer_word = (harness.TBL_OUTER << 12) | (4 << 2)
    await bench.apb.write(outer_word, 0x123, error_expected=True)
    assert await bench.apb.read(outer_word, error_expected=True) == 0
    await bench.apb.write((harness.TBL_LDPC0 + 1) << 12 | (512 << 2), 0x1, error_expected=True)
    await bench.apb.write(harness.TBL_OUTER << 12, 0xABC)
    await bench.apb.write(harness.TBL_OUTER << 12, 0x555, strb=0x7, error_expected=True)
    assert await bench.apb.read(harness.TBL_OUTER << 12) == 0xABC

    await bench.apb.write(regs["DLD_REG_CTRL"], regs["DLD_CTRL_RX_ENABLE_MASK"])
    await bench.apb.write(harness.TBL_OUTER << 12, 0x777, error_expected=True)
    assert await bench.apb.read(harness.TBL_OUTER << 12, error_expected=True) == 0
    await bench.apb.write(regs["DLD_REG_CTRL"], 0)
    await bench.wait_tables_open(regs)
    assert await bench.apb.read(harness.TBL_OUTER << 12) == 0xABC


# ============================================================================
# Stream tests
# ============================================================================
# ============================================================================
# Stream from samples to TS
# ============================================================================
@cocotb.test()
async def decode_mc_16qam_pn420(dut):
    """Multi-carrier 16QAM rate 0.6 PN420 at 25 dB: every packet after the
    first correct one is the next one sent, unflagged. One iteration."""
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    await run_stream(dut, "decode_mc_16qam_pn420", mode, frames=8, seed=11, min_good=12)

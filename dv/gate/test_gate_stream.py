# ============================================================================
# test_gate_stream.py : top-level stream seen at the ports only
# ============================================================================

import os
import pathlib
import sys
import time

import cocotb
from cocotb.triggers import Timer

# The bus models, TS monitor and mode settings are those of the top-level tests
sys.path.insert(0, str(pathlib.Path(os.environ["DLD_ROOT"]) / "dv" / "top"))

import harness  # noqa: E402
from harness import Bench, Registers, TimedMonitor, tables, tx  # noqa: E402
from stream import FRAME_CYCLES, configure  # noqa: E402

# Quiet core cycles at the TS and AXI ports that end the drain. The transform,
# equalizer and decoder of the last frame can work for a long time without
# offering anything at a port, so the count spans a whole PN420 frame.
PORT_QUIET_CYCLES = 336_000

# Counters that stay at zero in a clean stream
ZERO_COUNTERS = ("CNT_CW_FAIL", "CNT_FIFO_OVF", "CNT_RING_OVR", "CNT_FRAME_LOST",
                 "CNT_SYNC_LOST", "CNT_AXI_WR_ERR", "CNT_AXI_RD_ERR", "CNT_AXI_TIMEOUT",
                 "CNT_RT_ABORT", "CNT_BCH_FAIL", "CNT_TS_DROP", "CNT_APB_ERR")

LOCK_CHANGE_IRQ = 1 << 22


def field(regs, value, register, name):
    shift = regs[f"DLD_{register}_{name}_SHIFT"]
    mask = regs[f"DLD_{register}_{name}_MASK"]
    return (value & mask) >> shift


async def check_registers(bench, regs, mode, monitor):
    """Registers read over APB once the stream has drained, against the
    stream that was sent and the packets that the TS port delivered."""
    apb = bench.apb
    errors = []

    def expect(name, value, want):
        if value != want:
            errors.append(f"{name} reads {value:#x}, expected {want:#x}")

    expect("ID", await apb.read(regs["DLD_REG_ID"]), regs["DLD_ID_VALUE"])

    # Lock held, the mode of the stream in use
    status = await apb.read(regs["DLD_REG_STATUS"])
    for name in ("LOCK", "FRAME_SYNC", "SI_LOCK", "TDI_FILLED"):
        expect(f"STATUS.{name}", field(regs, status, "STATUS", name), 1)
    expect("STATUS.TDI_HUNG", field(regs, status, "STATUS", "TDI_HUNG"), 0)
    expect("STATUS.LDPC_TBL_BAD", field(regs, status, "STATUS", "LDPC_TBL_BAD"), 0)
    expect("lock", int(bench.dut.lock.value), 1)
    rx_mode = await apb.read(regs["DLD_REG_RX_MODE"])
    for name, want in (("CARRIER", mode.carrier), ("HDR_MODE", mode.hdr_mode),
                       ("QAM", mode.qam), ("RATE", mode.rate), ("TDI_M", mode.tdi_m)):
        expect(f"RX_MODE.{name}", field(regs, rx_mode, "RX_MODE", name), want)
    irq_status = await apb.read(regs["DLD_REG_IRQ_STATUS"])
    expect("IRQ_STATUS.LOCK_CHANGE", irq_status & LOCK_CHANGE_IRQ, LOCK_CHANGE_IRQ)

    # Packets and codewords
    counts = {name: await apb.read(regs[f"DLD_REG_{name}"])
              for name in ("CNT_CW", "CNT_PKT", "CNT_PKT_ERR") + ZERO_COUNTERS}
    expect("CNT_PKT", counts["CNT_PKT"], monitor.received)
    expect("CNT_PKT_ERR", counts["CNT_PKT_ERR"], monitor.flagged)
    for name in ZERO_COUNTERS:
        expect(name, counts[name], 0)
    iterations = await apb.read(regs["DLD_REG_LDPC_ITER_ACC"])
    codewords = counts["CNT_CW"]
    if codewords == 0:
        errors.append("CNT_CW reads 0 after a decoded stream")
    if not codewords <= iterations <= codewords * bench.max_iters:
        errors.append(f"LDPC_ITER_ACC reads {iterations} for {codewords} codewords")
    bench.dut._log.info(f"registers: {codewords} codewords in {iterations} iterations, "
                        f"{counts['CNT_PKT']} packets, STATUS {status:#010x}, "
                        f"RX_MODE {rx_mode:#010x}")
    return errors


@cocotb.test()
async def stream_mc_16qam_pn420(dut):
    """Multi-carrier 16QAM rate 0.6 PN420 at 25 dB, the stream of
    decode_mc_16qam_pn420, from a random state. Every packet after the first
    correct one is the next one sent, unflagged, and the registers agree
    with the stream at the end."""
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    frames, seed, min_good = 8, 11, 12
    regs = Registers()

    # Both resets fall after time zero, before the first clock edge, so that
    # every flop with a reset takes it from whatever state the image drew
    dut.rst_n.value = 1
    dut.adc_rst_n.value = 1
    await Timer(100, "ps")
    bench = Bench(dut, axi_stall=0.2, seed=seed)
    bench.max_iters = 15
    # Bench leaves the two kicks as the image started them, and a random one
    # would be taken for an edge at the first clock
    dut.loader_kick.value = 0
    dut.dram_erase_kick.value = 0
    sender, i_samples, q_samples = harness.make_stream(mode, frames, seed)
    harness.write_samples(seed, i_samples, q_samples)
    monitor = TimedMonitor(dut, sender.packets)

    # Run from reset to the register read
    await bench.reset()
    cpu_start = time.process_time()
    await bench.load_tables(bch_t=mode.bch_t, test_m=mode.test_m)
    await configure(bench, regs, mode)
    dut.ts_stall_level.value = 32
    cocotb.start_soon(monitor.run())
    frame_cycles = FRAME_CYCLES[mode.hdr_mode]
    bench.arm_watchdog(int(1.5 * frames * frame_cycles) + PORT_QUIET_CYCLES + 200_000)
    await bench.play(seed)
    await bench.wait_played()
    played = int(dut.core_cycles.value)
    await harness.wait_drained(dut, PORT_QUIET_CYCLES, 2 * frame_cycles)
    dut._log.info(f"samples played by core cycle {played}, drained by {int(dut.core_cycles.value)}, "
                  f"last packet in cycle {monitor.cycles[-1] if monitor.cycles else None}")
    failures = await check_registers(bench, regs, mode, monitor)

    # Speed of the whole run after reset
    cycles, rate = bench.throughput()
    cpu = time.process_time() - cpu_start
    wall = cycles / rate
    dut._log.info(f"{cycles} core cycles in {wall:.0f} s wall and {cpu:.0f} s CPU, "
                  f"{cycles / wall:.0f} and {cycles / max(cpu, 1e-9):.0f} cycles per second")
    with (harness.build_dir() / "speed.txt").open("a") as log:
        log.write(f"stream_mc_16qam_pn420 {cycles} {wall:.1f} {cpu:.1f}\n")

    dut._log.info(f"TS: {monitor.received} packets, {monitor.good} correct, "
                  f"{monitor.flagged} flagged, {len(monitor.errors)} errors")
    failures += [f"TS: {error}" for error in monitor.errors[:10]]
    if monitor.good < min_good:
        failures.append(f"TS: {monitor.good} good packets of {monitor.received}, "
                        f"at least {min_good} expected")
    assert not failures, failures

# ============================================================================
# test_top_stop.py : enable cleared while units are busy
# ============================================================================

import cocotb

import harness
import ledger
from harness import Bench, Cycles, Registers, TimedMonitor, tables, tx
from stream import FRAME_CYCLES, configure

UNIT_NAMES = ("outer", "ldpc", "demap", "tdi", "eq", "xform", "hdrrm", "chest", "acq",
              "frontend")
UNIT_IDLE_SHIFT = 16

# The interface specification bounds STATUS.IDLE at 40,000 cycles after the
# write, plus the DRAM's answer time. The harness DRAM's time is counted
# inside the limit here, which makes the check stricter.
IDLE_LIMIT = 40_000

# The decoder and the demapper drop their work within a few cycles of the
# stop, so the STATUS read that follows the write can already find them idle.
DROPS_AT_ONCE = ("ldpc", "demap")


def busy_units(status, regs):
    idle = (status & regs["DLD_STATUS_UNIT_IDLE_MASK"]) >> regs["DLD_STATUS_UNIT_IDLE_SHIFT"]
    return [name for n, name in enumerate(UNIT_NAMES) if not idle >> n & 1]


async def poll(bench, predicate, limit, step):
    """First STATUS value that satisfies predicate within limit cycles, and
    the cycles taken, or None and the last value read."""
    regs, dut = bench.regs, bench.dut
    start = int(dut.core_cycles.value)
    status = 0
    while int(dut.core_cycles.value) - start < limit:
        status = await bench.apb.read(regs["DLD_REG_STATUS"])
        if predicate(status):
            return status, int(dut.core_cycles.value) - start
        await Cycles(dut, step)
    return None, status


def unit_busy(status, name):
    return not status >> (UNIT_IDLE_SHIFT + UNIT_NAMES.index(name)) & 1


async def stop_when(dut, seed, busy, idle=()):
    """16QAM rate 0.6 PN420 at M = 1. Once the deinterleaver has filled, the
    enable bit is cleared in a cycle in which STATUS shows the units of busy
    working and those of idle idle, and the units of busy that finish their
    step must still be working after the write. The block must then report
    idle and open the tables within IDLE_LIMIT cycles, and every packet seen
    is a sent one, in order."""
    regs = Registers()
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    frames = 10
    bench = Bench(dut, seed=seed)
    bench.regs = regs
    sender, i_samples, q_samples = harness.make_stream(mode, frames, seed)
    harness.write_samples(seed, i_samples, q_samples)
    monitor = TimedMonitor(dut, sender.packets, allow_gaps=True)

    await bench.reset()
    await bench.load_tables(bch_t=mode.bch_t, test_m=mode.test_m)
    await configure(bench, regs, mode)
    dut.ts_stall_level.value = 32
    cocotb.start_soon(monitor.run())
    bench.arm_watchdog(frames * FRAME_CYCLES[0])
    await bench.play(seed)
    failures = []

    def wanted(status):
        return (all(unit_busy(status, name) for name in busy)
                and not any(unit_busy(status, name) for name in idle))

    filled, _ = await poll(bench, lambda s: s & regs["DLD_STATUS_TDI_FILLED_MASK"],
                           8 * FRAME_CYCLES[0], 4096)
    assert filled is not None, "the deinterleaver never filled within 8 frames"
    held, waited = await poll(bench, wanted, 2 * FRAME_CYCLES[0], 256)
    assert held is not None, f"{' and '.join(busy)} never busy within 2 frames of the fill"
    dut._log.info(f"{' and '.join(busy)} busy {waited} cycles after the fill, "
                  f"STATUS {held:#010x}")

    await bench.apb.write(regs["DLD_REG_CTRL"], regs["DLD_CTRL_AUTO_MODE_MASK"])
    ledger.mark_event(bench)
    stopped = int(dut.core_cycles.value)
    after = await bench.apb.read(regs["DLD_REG_STATUS"])
    finishing = [name for name in busy if name not in DROPS_AT_ONCE]
    dut._log.info(f"STATUS {after:#010x} after the stop")
    assert all(unit_busy(after, name) for name in finishing), \
        f"{' or '.join(finishing)} idle again when the stop took effect, STATUS {after:#010x}"

    idle_status, taken = await poll(bench, lambda s: s & regs["DLD_STATUS_IDLE_MASK"],
                                    IDLE_LIMIT, 1024)
    if idle_status is None:
        failures.append(f"no idle within {IDLE_LIMIT} cycles of the stop, STATUS {taken:#010x}, "
                        f"units not idle: {', '.join(busy_units(taken, regs))}")
    else:
        dut._log.info(f"idle {taken} cycles after the stop")
        if not idle_status & regs["DLD_STATUS_TBL_OPEN_MASK"]:
            failures.append(f"idle without TBL_OPEN, STATUS {idle_status:#010x}")

    await Cycles(dut, 20_000)
    dut._log.info(f"TS: {monitor.received} packets, {monitor.good} correct, "
                  f"{len(monitor.after(stopped))} after the stop, {monitor.flagged} flagged")
    failures += [f"TS: {error}" for error in monitor.errors[:5]]
    failures += await ledger.check_stream(bench, monitor)
    if int(dut.watchdog_expired.value):
        failures.append("watchdog expired")
    assert not failures, failures


@cocotb.test()
async def stop_with_busy_decoder(dut):
    """The stop falls while the LDPC decoder holds a complete codeword. The
    decoder drops it, the outer decoder takes and drops what is offered
    between codewords, and the block must reach idle."""
    await stop_when(dut, 71, busy=("ldpc",))


@cocotb.test()
async def stop_in_equalizer_work(dut):
    """The stop falls while the equalizer works and the decoder is idle, so
    only the frame processing has to abandon its step."""
    await stop_when(dut, 74, busy=("eq",), idle=("ldpc",))


@cocotb.test()
async def stop_in_readout(dut):
    """The stop falls in the equalizer's readout, while the demapper takes
    symbols and the decoder holds no complete codeword yet. The
    deinterleaver drops the rest of the readout and the demapper its
    partial beat, and the block must reach idle."""
    await stop_when(dut, 75, busy=("eq", "demap"), idle=("ldpc",))

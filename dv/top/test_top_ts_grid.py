# ============================================================================
# test_top_ts_grid.py : packet grid slip in the transport stream
# ============================================================================

import cocotb
import numpy as np

import counters
import harness
import ledger
import replay
from harness import Bench, Cycles, Registers, TimedMonitor, ldpc_code, tables, tx
from dld_model import constellation, ctrl, outer
from stream import FRAME_CYCLES, LDPC_MAX_ITERS, LDPC_OFFSET, TS_FLYWHEEL, configure

SLIP_BYTE = 0xB8


class SlipTransmitter(tx.Transmitter):
    """Transmitter whose TS byte stream carries one extra byte after packet
    slip_after, so that every later packet lies one byte off the grid. The
    packets themselves are sent whole, and the stream is cut by one byte at
    its end to keep whole codewords."""

    def __init__(self, mode, seed, slip_after):
        super().__init__(mode, seed)
        self.slip_after = slip_after

    def data_symbols(self, frames, mode=None):
        mode = mode or self.mode
        per_cw = tx.ts_bits_per_codeword(mode.rate, mode.bch_t)
        needed = frames * tables.DATA_LEN * constellation.BITS[mode.qam]
        codewords = -(-needed // ldpc_code.CODE_LEN)
        packets = tx.ts_packets(-(-codewords * per_cw // (8 * tx.TS_LEN)) + 1, self.rng)
        stream = tx.bytes_to_bits(packets.reshape(-1))
        cut = 8 * tx.TS_LEN * (self.slip_after + 1)
        stream = np.concatenate([stream[:cut], tx.bytes_to_bits([SLIP_BYTE]), stream[cut:]])
        coded = np.concatenate([
            tx.encode_codeword(stream[i * per_cw:(i + 1) * per_cw], mode, self.code(mode.rate))
            for i in range(codewords)])
        self.packets = packets
        self.codewords = codewords
        self.ts_bits = codewords * per_cw
        return constellation.map_bits(coded, mode.qam)[:frames * tables.DATA_LEN]


@cocotb.test()
async def ts_grid_slip(dut):
    """16QAM rate 0.6 PN420 at 25 dB and M = 1, six packets a frame. One byte
    is sent between packets 43 and 44, in the middle of the codeword that
    starts with packet 42, so the next sync byte on the grid is wrong in a
    codeword that converges. The outer decoder must hold the packets from
    that byte to the end of the codeword, lose sync there and raise
    TS_SYNC_LOST, then lock on the new grid. Every packet seen equals the
    outer decoder model fed with the recorded LDPC output, in data and flag,
    no unflagged packet is one that was never sent, at least 12 correct
    packets follow the slip, TS_SYNC_LOST is pending exactly when the model
    loses sync, and it is masked and cleared. Each packet freed where the
    lock ends and each packet that the search passes over before the next
    lock is counted in CNT_TS_DROP as the model counts it, and the packet
    ledger closes within the slack of a one-byte slip."""
    regs = Registers()
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    frames = 12
    seed = 72
    slip_after = 43
    bench = Bench(dut, seed=seed)
    bench.regs = regs
    sender = SlipTransmitter(mode, seed, slip_after)
    samples = sender.samples(frames)
    i_samples, q_samples = harness.receive(samples, seed)
    harness.write_samples(seed, i_samples, q_samples)
    monitor = TimedMonitor(dut, sender.packets, allow_gaps=True)
    ledger.mark_slip(bench, 1)

    await bench.reset()
    await bench.load_tables(bch_t=mode.bch_t, test_m=mode.test_m)
    await configure(bench, regs, mode)
    dut.ts_stall_level.value = 32
    cocotb.start_soon(monitor.run())
    bench.arm_watchdog(int(1.5 * frames * FRAME_CYCLES[0]) + 200_000)
    await bench.play(seed)
    await bench.wait_played()
    await Cycles(dut, 2 * FRAME_CYCLES[0])

    failures = [f"TS: {error}" for error in monitor.errors[:5]]
    failures += await ledger.check_stream(bench, monitor)
    irq_status = await bench.apb.read(regs["DLD_REG_IRQ_STATUS"])
    start, end = bench.start_cycles, int(dut.core_cycles.value)
    decoded = replay.ldpc_outputs(start, end)
    model = outer.outer_stream(decoded, mode.bch_t, TS_FLYWHEEL)
    slipped = [monitor.lookup[data] for data, error in monitor.seen
               if not error and data in monitor.lookup and monitor.lookup[data] > slip_after]
    dut._log.info(f"TS: {monitor.received} packets, {monitor.good} correct, "
                  f"{monitor.flagged} flagged, {len(slipped)} correct after the slip, "
                  f"model sync losses {model.sync_lost}, IRQ_STATUS {irq_status:#010x}")
    if len(slipped) < 12:
        failures.append(f"{len(slipped)} correct packets after the slip, at least 12 expected")
    if not model.sync_lost:
        failures.append("the model loses no sync, so the slip was not decoded")

    # Every packet freed where the lock ends or passed over after it is
    # counted as dropped
    dropped = await bench.apb.read(ctrl.counter_offset("TS_DROP"))
    dut._log.info(f"CNT_TS_DROP {dropped}, the model drops {model.drops} "
                  f"({model.packetizer.freed} freed, {model.packetizer.passed_over} passed over)")
    if not model.drops:
        failures.append("the model frees no packet at the loss of sync")
    if dropped != model.drops:
        failures.append(f"CNT_TS_DROP {dropped}, the model drops {model.drops}")
    pending = bool(irq_status & ctrl.irq_bit("TS_SYNC_LOST"))
    if pending != bool(model.sync_lost):
        failures.append(f"IRQ_STATUS.TS_SYNC_LOST is {int(pending)}, the model loses sync "
                        f"{model.sync_lost} times")

    checks = [
        ("demapper", lambda: replay.check_demap(start, end)),
        ("LDPC decoder", lambda: replay.check_ldpc(start, end, LDPC_MAX_ITERS, LDPC_OFFSET)),
        ("outer decoder", lambda: replay.check_ts(monitor.seen, start, end, mode.bch_t,
                                                  TS_FLYWHEEL)),
    ]
    failures += replay.run_checks(dut._log, checks)[0]

    if pending:
        await bench.apb.write(regs["DLD_REG_CTRL"], regs["DLD_CTRL_AUTO_MODE_MASK"])
        await Cycles(dut, FRAME_CYCLES[0] // 4)
        failures += await counters.check_irq_mask(dut, bench.apb, regs, "TS_SYNC_LOST")
    if int(dut.watchdog_expired.value):
        failures.append("watchdog expired")
    assert not failures, failures

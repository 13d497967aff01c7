# ============================================================================
# test_outer.py : outer decoder against the Python reference
# ============================================================================

import functools
import os
import random
import sys

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import (ClockCycles, Event, FallingEdge, First, ReadOnly, RisingEdge, Timer,
                             ValueChange)
from cocotb.utils import get_sim_time

# The reference model package sits under dv/model.
sys.path.insert(0, os.path.join(os.environ.get("DLD_ROOT", "."), "dv", "model"))

from dld_model import outer as m  # noqa: E402

SYNC_BITS = [(m.SYNC >> (7 - i)) & 1 for i in range(8)]

SCR_POLY = (1 << 14) | (1 << 13)          # x^15 + x^14 + 1
SCR_SEED = 0x4A80
ALT_POLY = (1 << 22) | (1 << 17)          # x^23 + x^18 + 1
ALT_SEED = 0x5A5A5A
TBL_OUTER = 0xB

EVT_BITS = {"bch_fail": 6, "bch_corrected": 5, "pkt_out": 4, "pkt_error": 3,
            "pkt_discard": 2, "ts_drop": 1, "ts_sync_lost": 0}


def beat_value(bits, nbits, cw_start, cw_last, rate, converged, disc):
    v = 0
    for i, b in enumerate(bits):
        v |= b << i
    return ((v << 18) | ((nbits & 0x3F) << 12) | (cw_start << 11) | (cw_last << 10)
            | (rate << 8) | (converged << 7) | (disc & 1))


class Harness:
    def __init__(self, dut, t=2, flywheel=3, poly=SCR_POLY, seed=SCR_SEED, confirm=3):
        self.dut = dut
        self.t = t
        self.flywheel = flywheel
        self.confirm = confirm
        self.poly = poly
        self.seed = seed
        self.field = m.Field(m.FIELD_POLY)
        self.g = m.generator(self.field, t)
        self.received = []
        self.events = {k: 0 for k in EVT_BITS}
        self.mode_set = Event()
        self.ready_mode = "always"
        self.rng = random.Random(11)
        self.rx_enable = 1
        self.t_field = None
        self.gen_loaded = None
        self.beat_cycles = []

    @property
    def ready_mode(self):
        return self._ready_mode

    @ready_mode.setter
    def ready_mode(self, mode):
        self._ready_mode = mode
        self.mode_set.set()

    def cfg(self):
        self.dut.cfg_rx.value = self.rx_enable << 21
        t_field = self.t_field if self.t_field is not None else self.t
        self.dut.cfg_outer.value = (((self.confirm & 7) << 5) | ((t_field & 3) << 3)
                                    | (self.flywheel & 7))

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns", impl="gpi").start())
        dut.rst_n.value = 0
        dut.ldpc_outer_valid.value = 0
        dut.ldpc_outer_data.value = 0
        dut.tbl_req.value = 0
        dut.ts_ready.value = 0
        self.cfg()
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        await self.load_tables()
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.consumer())

    def cycle(self):
        return int(get_sim_time("ps")) // 2000

    async def tbl(self, write, addr, data=0):
        self.dut.tbl_req.value = (1 << 47) | (write << 46) | (TBL_OUTER << 42) | (addr << 32) | data
        await RisingEdge(self.dut.clk)
        self.dut.tbl_req.value = 0
        if write:
            return None
        await RisingEdge(self.dut.clk)
        await ReadOnly()
        value = int(self.dut.outer_ctrl_tbl_rdata.value)
        await RisingEdge(self.dut.clk)
        return value

    async def load_tables(self):
        gen = self.g if self.gen_loaded is None else self.gen_loaded
        for addr, data in enumerate([gen, m.FIELD_POLY, self.poly, self.seed]):
            await self.tbl(1, addr, data)

    async def consumer(self):
        dut = self.dut
        while True:
            if self.ready_mode == "random":
                dut.ts_ready.value = int(self.rng.random() < 0.4)
                await RisingEdge(dut.clk)
            elif self.ready_mode == "slow":
                dut.ts_ready.value = 1
                await RisingEdge(dut.clk)
                dut.ts_ready.value = 0
                await cycles(dut.clk, 119)
            else:
                # A level held until the mode changes, taken at the next edge
                dut.ts_ready.value = int(self.ready_mode == "always")
                self.mode_set.clear()
                await self.mode_set.wait()
                await RisingEdge(dut.clk)

    async def monitor(self):
        dut = self.dut
        cur = None
        rst_n = dut.rst_n
        evt_port = dut.outer_ctrl_evt
        ts_valid = dut.ts_valid
        ts_ready = dut.ts_ready
        # Every input is written at a rising edge, so the falling edge sees
        # what ReadOnly after the rising edge saw, in one wake-up.
        sample = FallingEdge(dut.clk)
        while True:
            await sample
            if not int(rst_n.value):
                assert not int(ts_valid.value), "ts_valid in reset"
                cur = None
                continue
            evt = int(evt_port.value)
            if evt:
                for name, bit in EVT_BITS.items():
                    if (evt >> bit) & 1:
                        self.events[name] += 1
            valid = int(ts_valid.value)
            ready = int(ts_ready.value)
            if not evt and not (valid and ready):
                # Cycles with no event, no byte taken and no reset add nothing,
                # so the monitor sleeps until one of these ports changes.
                await First(ValueChange(rst_n), ValueChange(evt_port), ValueChange(ts_valid),
                            ValueChange(ts_ready))
                continue
            if valid and ready:
                data = int(dut.ts_data.value)
                start = int(dut.ts_start.value)
                err = int(dut.ts_error.value)
                if start:
                    assert cur is None or len(cur[0]) == 0, "ts_start inside a packet"
                    cur = ([], err)
                assert cur is not None, "byte outside a packet"
                assert err == cur[1], "ts_error changed inside a packet"
                cur[0].append(data)
                if len(cur[0]) == m.PKT:
                    self.received.append((bytes(cur[0]), bool(cur[1])))
                    cur = None

    async def send_codeword(self, words, rate, converged=True, disc=False):
        dut = self.dut
        bits = [b for w in words for b in w]
        beats = [bits[i:i + 32] for i in range(0, len(bits), 32)]
        ready = dut.outer_ldpc_ready
        settled = ReadOnly()
        edge = RisingEdge(dut.clk)
        for n, chunk in enumerate(beats):
            first = n == 0
            last = n == len(beats) - 1
            dut.ldpc_outer_data.value = beat_value(chunk, len(chunk), int(first), int(last),
                                                   rate, int(converged), int(disc and first))
            dut.ldpc_outer_valid.value = 1
            while True:
                await settled
                if not int(ready.value):
                    # The offered beat stays put, so ready can rise only after
                    # an edge, and the driver waits for it instead of polling.
                    await ValueChange(ready)
                    continue
                await edge
                self.beat_cycles.append(self.cycle())
                break
        dut.ldpc_outer_valid.value = 0

    async def drain(self, expected, limit=200000):
        for _ in range(limit // 100):
            if len(self.received) >= expected:
                break
            await cycles(self.dut.clk, 100)
        await cycles(self.dut.clk, 400)

    def model(self):
        return m.RxModel(self.field, self.g, self.t, self.poly, self.seed, self.flywheel,
                         check_gen=self.gen_loaded, confirm=self.confirm)


# ============================================================================
# Helpers
# ============================================================================
async def cycles(clk, count):
    """ClockCycles(clk, count) from the high phase, as one timer and one edge."""
    # The clock is high from each rising edge to the falling edge 1 ns later,
    # so a timer of one period less 1 ns lands before the last edge.
    assert int(clk.value) == 1, "cycles() called while the clock is low"
    await Timer(2 * count - 1, "ns")
    await RisingEdge(clk)


def compare(h, model, label):
    exp = model.packets
    got = h.received
    assert len(got) == len(exp), f"{label}: {len(got)} packets, model {len(exp)}"
    for i, ((gd, ge), (ed, ee)) in enumerate(zip(got, exp)):
        assert gd[0] == m.SYNC, f"{label}: packet {i} starts with {gd[0]:#04x}"
        assert ge == ee, f"{label}: packet {i} error flag {ge}, model {ee}"
        assert gd == ed, f"{label}: packet {i} data differs"
    assert h.events["pkt_out"] == len(exp)
    assert h.events["pkt_error"] == sum(1 for _, e in exp if e)


def fail_sync_bytes(h, cws, rate, packets):
    """Inverts the sync byte of each given packet in the received words and
    adds parity errors until every word that holds one of its bits fails."""
    k = m.k_of(h.t)
    per_cw = m.WORDS_PER_CW[rate]
    for n in packets:
        touched = set()
        for bit in range(n * 8 * m.PKT, n * 8 * m.PKT + 8):
            word, offset = divmod(bit, k)
            cw, index = divmod(word, per_cw)
            cws[cw][index][offset] ^= 1
            touched.add((cw, index))
        for cw, index in touched:
            extra = k
            while m.chien_decode(h.field, cws[cw][index], h.t)[1]:
                cws[cw][index][extra] ^= 1
                extra += 1


async def run_stream(h, rate, n_cw, errors=None, converged=None, seed=5, bad_sync=(),
                     failed_sync=()):
    """Send n_cw codewords of a continuous TS stream; errors[c][w] bit flips,
    bad_sync the packets whose sync byte is sent as 0xB8, failed_sync the
    packets whose sync byte is received inverted in failed words."""
    rng = random.Random(seed)
    k = m.k_of(h.t)
    info = k * m.WORDS_PER_CW[rate] * n_cw
    pkts = m.make_packets(rng, info // (8 * m.PKT) + 1)
    for n in bad_sync:
        pkts[n] = bytes([0xB8]) + pkts[n][1:]
    cws = m.build_codewords(m.ts_bitstream(pkts), rate, h.t, h.g, h.poly, h.seed, n_cw)
    fail_sync_bytes(h, cws, rate, failed_sync)
    model = h.model()
    for c, words in enumerate(cws):
        if errors:
            words = [m.inject_errors(rng, w, errors[c][i]) for i, w in enumerate(words)]
        conv = True if converged is None else converged[c]
        model.codeword(words, conv)
        await h.send_codeword(words, rate, conv)
    h.sent = pkts
    return model


async def bch_case(dut, t):
    h = Harness(dut, t=t, poly=ALT_POLY if t == 1 else SCR_POLY,
                seed=ALT_SEED if t == 1 else SCR_SEED)
    await h.start()
    rng = random.Random(20 + t)
    # Word 0 of every codeword stays clean so that sync holds
    errors = [[0] + [rng.choice([0, 1, 2, 3]) for _ in range(7)] for _ in range(4)]
    errors[0][1:5] = [0, 1, 2, 3]
    model = await run_stream(h, 2, 4, errors=errors)
    await h.drain(len(model.packets))
    compare(h, model, f"t={t}")
    assert h.events["bch_fail"] == model.bch_fail
    assert h.events["bch_corrected"] == model.bch_corrected
    assert model.bch_fail > 0 and model.bch_corrected > 0


def checked(test):
    """Fails the test when a bound assertion fired during it."""

    @functools.wraps(test)
    async def run(dut):
        before = int(dut.u_outer_checker.fail_count.value)
        await test(dut)
        await ClockCycles(dut.clk, 2)
        assert int(dut.u_outer_checker.fail_count.value) == before, "a bound assertion failed"

    return run


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
@checked
async def bch_t2_errors(dut):
    """t = 2: words with 0 to 3 errors; data, flags and BCH events match."""
    await bch_case(dut, 2)


@cocotb.test()
@checked
async def bch_t1_errors(dut):
    """t = 1 with another descrambler polynomial: 0 to 3 errors per word."""
    await bch_case(dut, 1)


@cocotb.test()
@checked
async def table_readback(dut):
    """The four polynomial words read back two cycles after the request."""
    h = Harness(dut)
    await h.start()
    values = [0x1ABCDE, 0x409, 0xC00001, 0x123456]
    for a, v in enumerate(values):
        await h.tbl(1, a, v)
    masks = [(1 << 21) - 1, (1 << 11) - 1, (1 << 24) - 1, (1 << 24) - 1]
    for a, v in enumerate(values):
        assert await h.tbl(0, a, 0) == v & masks[a]
    assert await h.tbl(0, 7, 0) == 0
    await ReadOnly()
    assert int(dut.outer_ctrl_tbl_rdata.value) == 0


@cocotb.test()
@checked
async def backpressure_rate06(dut):
    """Rate 0.6 at t = 2 (packets straddle codewords) under random ts_ready."""
    h = Harness(dut)
    await h.start()
    h.ready_mode = "random"
    model = await run_stream(h, 1, 5, seed=9)
    await h.drain(len(model.packets), limit=400000)
    compare(h, model, "backpressure")
    assert h.events["ts_drop"] == 0


@cocotb.test()
@checked
async def slow_consumer_two_frames(dut):
    """Six rate-0.8 codewords back to back, a byte taken every 120 cycles."""
    h = Harness(dut)
    await h.start()
    h.ready_mode = "slow"
    model = await run_stream(h, 2, 6, seed=13)
    assert len(model.packets) == 23
    # Input of three codewords (one PN420 frame at 64QAM rate 0.8)
    per_cw = len(h.beat_cycles) // 6
    frame_cycles = h.beat_cycles[3 * per_cw - 1] - h.beat_cycles[0]
    word_period = (h.beat_cycles[6 * per_cw - 1] - h.beat_cycles[3 * per_cw - 1]) / 24
    dut._log.info(f"three codewords taken in {frame_cycles} cycles, "
                  f"{word_period:.1f} cycles per BCH word in steady state")
    assert frame_cycles <= 20000
    await h.drain(len(model.packets), limit=600000)
    assert h.events["ts_drop"] == 0, "packets dropped at 40 Mbit/s"
    compare(h, model, "slow consumer")


@cocotb.test()
@checked
async def disc_discards_open_packet(dut):
    """A dropped codeword at t = 2: the open packet is discarded, none is spliced."""
    h = Harness(dut)
    await h.start()
    rng = random.Random(31)
    rate = 1
    k = m.k_of(h.t)
    pkts = m.make_packets(rng, 40)
    cws = m.build_codewords(m.ts_bitstream(pkts), rate, h.t, h.g, h.poly, h.seed, 5)
    model = h.model()
    for c, words in enumerate(cws):
        if c == 2:
            continue
        disc = c == 3
        model.codeword(words, True, disc)
        await h.send_codeword(words, rate, True, disc)
    await h.drain(len(model.packets), limit=300000)
    compare(h, model, "disc")
    assert model.discards == 1
    assert h.events["pkt_discard"] == 1
    sent = set(pkts)
    for data, err in h.received:
        assert data in sent, "a packet mixes bytes across the dropped codeword"
    assert k > 0


@cocotb.test()
@checked
async def failed_codeword_flagged(dut):
    """Packets carrying bytes of a non-converged codeword are flagged exactly."""
    h = Harness(dut)
    await h.start()
    model = await run_stream(h, 1, 4, converged=[True, False, True, True], seed=17)
    await h.drain(len(model.packets), limit=300000)
    compare(h, model, "failed codeword")
    flagged = [e for _, e in model.packets]
    assert any(flagged) and not all(flagged)


@cocotb.test()
@checked
async def reset_mid_traffic(dut):
    """Reset during a codeword, then a clean stream from the first cycle after."""
    h = Harness(dut)
    await h.start()
    task = cocotb.start_soon(run_stream(h, 2, 2, seed=3))
    await cycles(dut.clk, 3000)
    task.cancel()
    dut.rst_n.value = 0
    dut.ldpc_outer_valid.value = 0
    await ClockCycles(dut.clk, 2)
    await ReadOnly()
    assert not int(dut.ts_valid.value)
    assert not int(dut.outer_ldpc_ready.value)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    h.received.clear()
    for key in h.events:
        h.events[key] = 0
    await h.load_tables()
    model = await run_stream(h, 2, 2, seed=4)
    await h.drain(len(model.packets))
    compare(h, model, "after reset")


@cocotb.test()
@checked
async def stop_discards_and_idles(dut):
    """Enable cleared mid-stream: the codeword completes, the open packet is
    discarded and the unit reports idle; packets already committed still leave.
    Between codewords the stopped unit keeps ready high to drop what is offered."""
    h = Harness(dut)
    await h.start()
    rng = random.Random(41)
    pkts = m.make_packets(rng, 20)
    cws = m.build_codewords(m.ts_bitstream(pkts), 1, h.t, h.g, h.poly, h.seed, 2)
    model = h.model()
    model.codeword(cws[0])
    await h.send_codeword(cws[0], 1)
    h.rx_enable = 0
    h.cfg()
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.outer_ldpc_ready.value), "a stopped unit must take and drop beats"
    await RisingEdge(dut.clk)
    model.stop()
    for _ in range(100):
        await cycles(dut.clk, 100)
        if int(dut.outer_ctrl_idle.value):
            break
    assert int(dut.outer_ctrl_idle.value)
    await h.drain(len(model.packets))
    compare(h, model, "stop")
    assert h.events["pkt_discard"] == model.discards == 1


@cocotb.test()
@checked
async def full_fifo_drops_whole_packets(dut):
    """Consumer stalled: 24 packets are kept, later ones dropped whole and
    counted, and the kept ones leave complete and in order."""
    h = Harness(dut)
    await h.start()
    h.ready_mode = "stalled"
    model = await run_stream(h, 2, 7, seed=19)
    assert len(model.packets) == 27
    await cycles(dut.clk, 2000)
    assert h.events["ts_drop"] == len(model.packets) - 24
    h.ready_mode = "always"
    await h.drain(24)
    model.packets = model.packets[:24]
    compare(h, model, "full fifo")


@cocotb.test()
@checked
async def flywheel_loses_and_regains_sync(dut):
    """Flywheel of two: one sync byte received wrong in a failed word is
    bridged, two in a row lose sync, and sync is found again."""
    h = Harness(dut, flywheel=2)
    await h.start()
    model = await run_stream(h, 2, 5, seed=23, failed_sync=(4, 9, 10))
    await h.drain(len(model.packets))
    compare(h, model, "flywheel")
    assert model.sync_lost == 1
    assert h.events["ts_sync_lost"] == 1
    assert h.events["bch_fail"] >= 3
    indices = [h.sent.index(data) for data, _ in h.received]
    assert 4 in indices, "the bridged packet is missing"
    assert max(indices) > 10, "sync not found again"


@cocotb.test()
@checked
async def clean_wrong_sync_byte_drops_lock(dut):
    """A wrong sync byte in words that decoded is misframing: the lock drops
    at the end of its codeword, and the hunt starts again. Each packet freed
    there, from the wrong byte to the codeword end, is counted by ts_drop,
    and they are exactly the packets missing before the new lock. Packets
    found after the new lock leave once it is confirmed."""
    h = Harness(dut, flywheel=3)
    await h.start()
    model = await run_stream(h, 2, 4, seed=23, bad_sync=(4,))
    await h.drain(len(model.packets))
    compare(h, model, "clean wrong sync byte")
    assert model.sync_lost == 1 and h.events["ts_sync_lost"] == 1
    assert h.events["bch_fail"] == 0
    sent = set(h.sent)
    assert all(data in sent and not e for data, e in h.received)
    indices = [h.sent.index(data) for data, _ in h.received]
    assert indices[:4] == [0, 1, 2, 3] and 4 not in indices
    assert indices[4:] == list(range(indices[4], indices[4] + len(indices) - 4))

    # Packets that start before the end of the codeword holding the last bit
    # of the wrong sync byte
    cw_bits = m.k_of(h.t) * m.WORDS_PER_CW[2]
    settle = ((4 * 8 * m.PKT + 7) // cw_bits + 1) * cw_bits
    freed = sum(1 for n in range(4, len(h.sent)) if n * 8 * m.PKT < settle)
    assert h.events["ts_drop"] == freed, f"ts_drop {h.events['ts_drop']}, {freed} freed"
    assert indices[4] - 4 == freed, f"{indices[4] - 4} packets lost, {freed} counted"


@cocotb.test()
@checked
async def unconverged_sync_byte_bridged(dut):
    """A wrong sync byte in BCH words that decoded, inside an LDPC codeword
    that did not converge, is bridged when that codeword ends: sync holds,
    the packet leaves with 0x47 and flagged, and every packet is the next one
    sent."""
    h = Harness(dut, flywheel=3)
    await h.start()
    model = await run_stream(h, 2, 4, seed=23, bad_sync=(4,),
                             converged=[True, False, True, True])
    await h.drain(len(model.packets))
    compare(h, model, "unconverged sync byte")
    assert model.sync_lost == 0 and h.events["ts_sync_lost"] == 0
    assert h.events["bch_fail"] == 0
    assert len(h.received) == 15
    for n, (data, flag) in enumerate(h.received):
        assert data[1:] == h.sent[n][1:], f"packet {n} differs from the one sent"
    assert h.received[4][1] and not h.received[8][1]


@cocotb.test()
@checked
async def flywheel_restores_sync_byte(dut):
    """A sync byte hit by an error in a failed word is bridged by the
    flywheel: the packet still leaves with 0x47 and carries the error flag,
    and the following packets are unflagged."""
    h = Harness(dut, flywheel=3)
    await h.start()
    rng = random.Random(64)
    rate = 2
    k = m.k_of(h.t)
    pkts = m.make_packets(rng, k * m.WORDS_PER_CW[rate] * 3 // (8 * m.PKT) + 1)
    cws = m.build_codewords(m.ts_bitstream(pkts), rate, h.t, h.g, h.poly, h.seed, 3)

    # Three errors on the sync byte of packet 5, which lies inside one word
    start = 5 * 8 * m.PKT
    word, offset = divmod(start, k)
    assert offset + 8 <= k
    cw, index = divmod(word, m.WORDS_PER_CW[rate])
    for pattern in ((0, 2, 5), (0, 1, 7), (1, 3, 6), (2, 4, 7)):
        bad = list(cws[cw][index])
        for j in pattern:
            bad[offset + j] ^= 1
        _, ok, _ = m.chien_decode(h.field, bad, h.t)
        if not ok:
            break
    assert not ok, "no pattern made the word fail"
    cws[cw][index] = bad

    model = h.model()
    for words in cws:
        model.codeword(words, True)
        await h.send_codeword(words, rate, True)
    await h.drain(len(model.packets), limit=300000)
    compare(h, model, "flywheel sync byte")
    assert h.events["ts_sync_lost"] == 0 and model.sync_lost == 0
    data, flag = h.received[5]
    assert data[0] == m.SYNC and flag, "bridged packet must start with 0x47 and be flagged"
    assert not h.received[6][1] and h.received[6][0] == pkts[6]


@cocotb.test()
@checked
async def random_mix(dut):
    """Random rates, 0 to 3 errors a word, non-converged codewords, dropped
    codewords with disc and random ts_ready, against the model."""
    h = Harness(dut)
    await h.start()
    h.ready_mode = "random"
    rng = random.Random(77)
    k = m.k_of(h.t)
    pkts = m.make_packets(rng, 200)
    bits = m.ts_bitstream(pkts)
    model = h.model()
    pos = 0
    disc = False
    sent = 0
    while sent < 10:
        rate = rng.choice([0, 1, 2])
        n_words = m.WORDS_PER_CW[rate]
        chunk = bits[pos:pos + k * n_words]
        pos += k * n_words
        if rng.random() < 0.15 and sent > 0:
            disc = True                    # this codeword is lost upstream
            continue
        z = m.scrambler_bits(h.poly, h.seed, k * n_words)
        scr = [b ^ s for b, s in zip(chunk, z)]
        words = [m.encode(scr[w * k:(w + 1) * k], h.g, h.t) for w in range(n_words)]
        words = [m.inject_errors(rng, w, rng.choice([0, 0, 1, 2, 3])) for w in words]
        conv = rng.random() > 0.1
        model.codeword(words, conv, disc)
        await h.send_codeword(words, rate, conv, disc)
        disc = False
        sent += 1
    await h.drain(len(model.packets), limit=400000)
    compare(h, model, "random mix")
    assert h.events["bch_fail"] == model.bch_fail
    assert h.events["bch_corrected"] == model.bch_corrected
    assert h.events["pkt_discard"] == model.discards
    dut._log.info(f"{len(model.packets)} packets, {model.bch_fail} failed words, "
                  f"{model.discards} discards")


@cocotb.test()
@checked
async def generator_check_fails_words(dut):
    """bch_t = 3 decodes as t = 2. A generator that does not match the field
    polynomial fails every word in the generator check and flags its packets."""
    h = Harness(dut)
    h.t_field = 3
    h.gen_loaded = h.g ^ (1 << 7)
    await h.start()
    model = await run_stream(h, 2, 2, seed=29)
    await h.drain(len(model.packets))
    compare(h, model, "generator check")
    assert model.bch_fail == 16 and h.events["bch_fail"] == 16
    assert all(e for _, e in model.packets)


@cocotb.test()
@checked
async def generator_fail_uncorrected(dut):
    """Words with one or two errors that the search corrects but that fail
    the generator check leave with their received bits, as other failed
    words do, and are not counted as corrected."""
    h = Harness(dut)
    h.gen_loaded = h.g ^ (1 << 7)
    await h.start()
    rng = random.Random(31)
    rate = 2
    k = m.k_of(h.t)
    pkts = m.make_packets(rng, k * m.WORDS_PER_CW[rate] * 2 // (8 * m.PKT) + 1)
    cws = m.build_codewords(m.ts_bitstream(pkts), rate, h.t, h.g, h.poly, h.seed, 2)
    # Errors on information bits away from the sync bytes of word 0
    flipped = 0
    for words in cws:
        for index in range(1, len(words)):
            positions = rng.sample(range(16, k - 16), rng.choice([1, 2]))
            for j in positions:
                words[index][j] ^= 1
            flipped += len(positions)
            _, ok, roots = m.chien_decode(h.field, words[index], h.t)
            assert ok and roots == len(positions)
    model = h.model()
    for words in cws:
        model.codeword(words, True)
        await h.send_codeword(words, rate, True)
    await h.drain(len(model.packets))
    compare(h, model, "generator fail")
    assert model.bch_fail == 16 and h.events["bch_fail"] == 16
    assert model.bch_corrected == 0 and h.events["bch_corrected"] == 0
    sent = set(pkts)
    assert any(data not in sent for data, _ in h.received), "the received errors were corrected"


@cocotb.test()
@checked
async def stop_inside_codeword(dut):
    """Enable cleared while a codeword enters: the codeword is still taken
    whole and decoded, the first beat of the next one is taken and dropped,
    the unit goes idle, and the next codeword sent whole after the restart
    decodes as the first one after a stop."""
    h = Harness(dut)
    await h.start()
    rng = random.Random(43)
    pkts = m.make_packets(rng, 30)
    cws = m.build_codewords(m.ts_bitstream(pkts), 2, h.t, h.g, h.poly, h.seed, 2)
    model = h.model()
    model.codeword(cws[0])
    task = cocotb.start_soon(h.send_codeword(cws[0], 2))
    await cycles(dut.clk, 1500)
    h.rx_enable = 0
    h.cfg()
    await task
    model.stop()
    dut.ldpc_outer_data.value = beat_value(cws[1][0][:32], 32, 1, 0, 2, 1, 0)
    dut.ldpc_outer_valid.value = 1
    for _ in range(200):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.outer_ldpc_ready.value):
            break
    assert int(dut.outer_ldpc_ready.value), "the stopped unit never took the offered beat"
    await RisingEdge(dut.clk)
    dut.ldpc_outer_valid.value = 0
    for _ in range(100):
        await cycles(dut.clk, 100)
        if int(dut.outer_ctrl_idle.value):
            break
    assert int(dut.outer_ctrl_idle.value)
    await RisingEdge(dut.clk)
    h.rx_enable = 1
    h.cfg()
    model.codeword(cws[1])
    await h.send_codeword(cws[1], 2)
    await h.drain(len(model.packets))
    compare(h, model, "stop inside codeword")
    assert h.events["pkt_discard"] == model.discards == 1


# ============================================================================
# Word alignment and failed words
# ============================================================================
@cocotb.test()
@checked
async def short_codeword_realigned(dut):
    """A codeword that ends inside a BCH word: the open word is dropped at the
    next codeword start, that codeword starts a new word with disc, and its
    packets decode cleanly."""
    h = Harness(dut)
    await h.start()
    rng = random.Random(61)
    rate = 1
    pkts = m.make_packets(rng, 40)
    cws = m.build_codewords(m.ts_bitstream(pkts), rate, h.t, h.g, h.poly, h.seed, 5)
    model = h.model()
    for c, words in enumerate(cws):
        if c == 2:
            # Two whole words and 300 bits of a third, then the next start
            short = words[:2] + [words[2][:300]]
            model.codeword(words[:2], True, whole=False)
            await h.send_codeword(short, rate, True)
            continue
        model.codeword(words, True, disc=(c == 3))
        await h.send_codeword(words, rate, True)
    await h.drain(len(model.packets), limit=300000)
    compare(h, model, "realign")
    assert model.discards == 1 and h.events["pkt_discard"] == 1
    assert h.events["bch_fail"] == 0
    assert sum(1 for _, e in h.received if e) == 0
    sent = set(pkts)
    assert all(data in sent for data, _ in h.received), "a packet was spliced"
    assert len(h.received) >= 8


def plant_sync(pkts, offset, planted):
    """Writes 0x47 at a bit offset of the listed packets, off the byte grid.
    Returns the packets as they now stand, their bit stream from one byte in
    and the whole bit stream, after checking that the planted pattern is the
    first one the hunt meets."""
    bits = m.ts_bitstream(pkts)
    for p in planted:
        at = p * 8 * m.PKT + offset
        bits[at:at + 8] = SYNC_BITS
    pkts = [bytes(np.packbits(np.array(bits[p * 8 * m.PKT:(p + 1) * 8 * m.PKT], dtype=np.uint8)))
            for p in range(len(pkts))]
    stream = bits[8:]
    window = 0
    for n, bit in enumerate(stream):
        window = ((window << 1) | bit) & 0xFF
        if n >= 7 and window == m.SYNC:
            break
    assert n == offset - 1, "another 0x47 pattern lies ahead of the hidden one"
    return pkts, stream, bits


def partial_root_errors(field, word, t, rng):
    """Three errors for which the search finds a root but the word fails."""
    for _ in range(2000):
        bad = m.inject_errors(rng, word, 3)
        _, ok, roots = m.chien_decode(field, bad, t)
        if not ok and roots > 0:
            return bad
    raise AssertionError("no partial-root pattern found")


@cocotb.test()
@checked
async def failed_word_uncorrected(dut):
    """A word whose search finds one root of a degree-2 locator fails and
    leaves its bits uncorrected, so its packets carry the received bits."""
    h = Harness(dut)
    await h.start()
    rng = random.Random(62)
    rate = 2
    k = m.k_of(h.t)
    info = k * m.WORDS_PER_CW[rate] * 3
    pkts = m.make_packets(rng, info // (8 * m.PKT) + 1)
    cws = m.build_codewords(m.ts_bitstream(pkts), rate, h.t, h.g, h.poly, h.seed, 3)
    cws[1][3] = partial_root_errors(h.field, cws[1][3], h.t, rng)
    model = h.model()
    for words in cws:
        model.codeword(words, True)
        await h.send_codeword(words, rate, True)
    await h.drain(len(model.packets), limit=300000)
    compare(h, model, "failed word")
    assert h.events["bch_fail"] == 1 and model.bch_fail == 1
    assert h.events["bch_corrected"] == 0
    flagged = [data for data, e in h.received if e]
    assert flagged, "the failed word flagged no packet"
    # The flagged packets differ from the sent ones only where errors were received
    assert any(data not in set(pkts) for data in flagged)


@cocotb.test()
@checked
async def payload_sync_false_lock(dut):
    """Every codeword decodes, but the stream starts one byte into a packet
    and the payload holds 0x47 at the same bit offset in two packets in a
    row. The hunt meets that pattern ahead of the true sync byte and locks
    on it, and the flywheel then bridges two wrong sync bytes. No unflagged
    packet may differ from the sent ones."""
    h = Harness(dut, flywheel=3)
    await h.start()
    rng = random.Random(66)
    rate = 2
    k = m.k_of(h.t)
    count = k * m.WORDS_PER_CW[rate] * 3 // (8 * m.PKT) + 2
    pkts = m.make_packets(rng, count)

    # Hidden sync pattern at bit 37 of packets 0 and 1, off the byte grid
    pkts, stream, _ = plant_sync(pkts, 37, (0, 1))

    cws = m.build_codewords(stream, rate, h.t, h.g, h.poly, h.seed, 3)
    model = h.model()
    for words in cws:
        model.codeword(words, True)
        await h.send_codeword(words, rate, True)
    await h.drain(len(model.packets), limit=300000)
    compare(h, model, "false lock")
    assert h.events["bch_fail"] == 0
    sent = set(pkts)
    wrong = [i for i, (data, e) in enumerate(h.received) if not e and data not in sent]
    assert not wrong, f"packets {wrong} unflagged and not sent"


@cocotb.test()
@checked
async def false_start_rejected_within_confirm(dut):
    """TS_CONFIRM of five. The stream starts one byte into a packet and the
    payload holds 0x47 at the same bit offset in four packets in a row, so
    the hunt meets it ahead of the true sync byte and finds it again at four
    sync byte positions. The fifth misses, the held packets are freed, and
    the lock found later on the true sync bytes delivers only sent packets,
    in order and unflagged."""
    h = Harness(dut, flywheel=3, confirm=5)
    await h.start()
    rng = random.Random(68)
    rate = 2
    count = m.k_of(h.t) * m.WORDS_PER_CW[rate] * 6 // (8 * m.PKT) + 2
    pkts = m.make_packets(rng, count)

    # Hidden sync pattern at bit 53 of packets 0 to 3, off the byte grid
    offset = 53
    pkts, stream, bits = plant_sync(pkts, offset, range(4))
    at = 4 * 8 * m.PKT + offset
    assert bits[at:at + 8] != SYNC_BITS

    cws = m.build_codewords(stream, rate, h.t, h.g, h.poly, h.seed, 6)
    model = h.model()
    for words in cws:
        model.codeword(words, True)
        await h.send_codeword(words, rate, True)
    await h.drain(len(model.packets), limit=400000)
    compare(h, model, "false start")
    assert h.events["bch_fail"] == 0 and h.events["ts_sync_lost"] == 0
    sent = set(pkts)
    assert all(data in sent and not e for data, e in h.received)
    indices = [pkts.index(data) for data, _ in h.received]
    dut._log.info(f"packets {indices[0] if indices else None} to "
                  f"{indices[-1] if indices else None} delivered")
    assert indices and indices[0] >= 5, "a packet of the false grid or before it left"
    assert indices == list(range(indices[0], indices[0] + len(indices)))
    assert len(indices) >= 8

    # With a count of four the same stream locks on the false grid
    weak = m.RxModel(h.field, h.g, h.t, h.poly, h.seed, 3, confirm=4)
    for words in cws:
        weak.codeword(words, True)
    assert any(data not in sent for data, _ in weak.packets), "the pattern never locks"


@cocotb.test()
@checked
async def long_stall_drops_whole_packets(dut):
    """ts_ready held low over twelve rate-0.8 codewords, about 46 packets,
    then high while the stream goes on with a codeword that does not
    converge. The 24 packets stored first leave complete and in order, every
    packet that started with all slots allocated is dropped whole and
    counted, and the stream resumes with the next packet stored, flags as
    the model gives them."""
    h = Harness(dut)
    await h.start()
    h.ready_mode = "stalled"
    rate = 2
    rng = random.Random(71)
    k = m.k_of(h.t)
    n_cw = 16
    pkts = m.make_packets(rng, k * m.WORDS_PER_CW[rate] * n_cw // (8 * m.PKT) + 1)
    cws = m.build_codewords(m.ts_bitstream(pkts), rate, h.t, h.g, h.poly, h.seed, n_cw)
    model = h.model()
    for c, words in enumerate(cws):
        if c == 12:
            assert not h.received and int(dut.ts_valid.value)
            h.ready_mode = "always"
        converged = c != 14
        model.codeword(words, converged)
        await h.send_codeword(words, rate, converged)
    expected = model.packets
    dropped = h.events["ts_drop"]
    await h.drain(len(expected) - dropped, limit=300000)
    dropped = h.events["ts_drop"]
    got = h.received
    dut._log.info(f"{len(got)} packets delivered, {dropped} dropped of {len(expected)}")
    assert dropped >= 15, "too few packets dropped for the stall"
    assert len(got) + dropped == len(expected)
    assert got[:24] == [(data, bool(e)) for data, e in expected[:24]]
    assert got[24:] == [(data, bool(e)) for data, e in expected[24 + dropped:]]
    assert any(e for _, e in got[24:]) and not all(e for _, e in got[24:])
    assert h.events["pkt_out"] == len(got)


@cocotb.test()
@checked
async def held_packets_dropped_at_confirmation(dut):
    """Consumer stalled with all 24 slots taken, a codeword lost upstream and
    the next one marked disc, so sync is found and confirmed again while no
    slot is free. The packets held for that lock are dropped whole at the
    confirmation, each counted once, and the stream resumes in order once
    the consumer takes bytes again."""
    h = Harness(dut)
    await h.start()
    h.ready_mode = "stalled"
    rate = 2
    rng = random.Random(73)
    k = m.k_of(h.t)
    n_cw = 13
    pkts = m.make_packets(rng, k * m.WORDS_PER_CW[rate] * n_cw // (8 * m.PKT) + 1)
    cws = m.build_codewords(m.ts_bitstream(pkts), rate, h.t, h.g, h.poly, h.seed, n_cw)
    model = h.model()
    for c, words in enumerate(cws):
        if c == 7:
            before = len(model.packets)
            continue
        if c == 10:
            h.ready_mode = "always"
        model.codeword(words, True, c == 8)
        await h.send_codeword(words, rate, True, c == 8)
    expected = model.packets
    await h.drain(len(expected) - h.events["ts_drop"], limit=300000)
    dropped = h.events["ts_drop"]
    got = h.received
    dut._log.info(f"{len(got)} packets delivered, {dropped} dropped of {len(expected)}")
    assert dropped > before - 24 + 1, "no held packet was dropped at the confirmation"
    assert len(got) + dropped == len(expected)
    assert got[:24] == [(data, bool(e)) for data, e in expected[:24]]
    assert got[24:] == [(data, bool(e)) for data, e in expected[24 + dropped:]]
    assert h.events["pkt_discard"] == 1

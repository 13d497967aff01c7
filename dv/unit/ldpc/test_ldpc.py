# ============================================================================
# test_ldpc.py : LDPC decoder unit tests
# ============================================================================

import functools
import os
import random
import sys

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import (ClockCycles, Edge, Event, FallingEdge, First, ReadOnly, RisingEdge,
                             Timer)

# The reference model package sits under dv/model.
sys.path.insert(0, os.path.join(os.environ.get("DLD_ROOT", "."), "dv", "model"))

from dld_model import ldpc as team_model  # noqa: E402
from dld_model.ldpc import channel, decode_traced as decode  # noqa: E402
from dld_model.ldpc_code import LdpcCode  # noqa: E402

# Simulated-time watchdog per test, about ten times the longest test
WATCHDOG_MS = 2

CW_BEATS = 936
PERIOD_PS = 2000
TBL_LDPC0 = 9
RATE_STRIDE = 512
FRAME_CYCLES = 336_000
CODES = {rate: LdpcCode(rate) for rate in (0, 1, 2)}
SNR = {0: -2.0, 1: 0.0, 2: 3.0}


# ============================================================================
# Packing of the port structs
# ============================================================================
def pack_beat(llrs, start, rate, disc):
    word = 0
    for index, value in enumerate(llrs):
        word |= (int(value) & 0x3F) << (6 * index)
    return word << 4 | int(start) << 3 | rate << 1 | int(disc)


def pack_tbl(valid, write, sel, addr, wdata):
    return (int(valid) << 47 | int(write) << 46 | sel << 42 | addr << 32
            | (wdata & 0xFFFF_FFFF))


def pack_cfg(max_iters, offset, rt_abort):
    return max_iters << 3 | offset << 1 | int(rt_abort)


def unpack_out(word):
    return {
        "bits": word >> 18 & 0xFFFF_FFFF,
        "nbits": word >> 12 & 0x3F,
        "cw_start": word >> 11 & 1,
        "cw_last": word >> 10 & 1,
        "rate": word >> 8 & 3,
        "converged": word >> 7 & 1,
        "iters": word >> 1 & 0x3F,
        "disc": word & 1,
    }


# ============================================================================
# Testbench
# ============================================================================
class Tb:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ready_rng = random.Random(self.rng.random())
        self.origin = None
        self.out_stall = 0.0
        self.words = []
        self.word_taken = Event()
        self.current = None
        self.done = []
        self.rt_events = 0
        self.inputs_done = []

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns", impl="gpi").start())
        self.dut.rst_n.value = 0
        self.dut.demap_ldpc_valid.value = 0
        self.dut.demap_ldpc_data.value = 0
        self.dut.outer_ldpc_ready.value = 0
        self.dut.tbl_req.value = 0
        self.dut.cfg_ldpc.value = pack_cfg(30, 1, 0)
        # rx_enable is the top bit of cfg_rx
        self.dut.cfg_rx.value = 1 << (len(self.dut.cfg_rx) - 1)
        await ClockCycles(self.dut.clk, 3)
        await ReadOnly()
        assert int(self.dut.ldpc_demap_ready.value) == 0, "ready during reset"
        assert int(self.dut.ldpc_outer_valid.value) == 0, "valid during reset"
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        cocotb.start_soon(self.monitor())

    @property
    def cycle(self):
        """Cycles since reset ended, counted as the monitor did when it woke at
        every edge: read at an edge, before the read-only phase."""
        return (round(get_sim_time("ps")) - self.origin) // PERIOD_PS

    async def monitor(self):
        # The monitor sleeps while the outputs are quiet and wakes on the first
        # change that it has to look at. A cycle in which valid, the done pulse
        # and every event bit are low needs no check, so nothing is missed.
        dut = self.dut
        self.origin = round(get_sim_time("ps"))
        clock_edge = RisingEdge(dut.clk)
        while True:
            if self.out_stall:
                dut.outer_ldpc_ready.value = int(self.ready_rng.random() >= self.out_stall)
            else:
                dut.outer_ldpc_ready.value = 1
            await ReadOnly()
            busy = True
            if int(dut.rst_n.value) == 0:
                self.current = None
            else:
                valid = int(dut.ldpc_outer_valid.value)
                if valid and int(dut.outer_ldpc_ready.value):
                    self.take_beat(unpack_out(int(dut.ldpc_outer_data.value)))
                done = int(dut.ldpc_demap_cw_done.value)
                evt = int(dut.ldpc_ctrl_evt.value)
                assert (evt >> 8 & 1) == done
                if done:
                    self.done.append({"cycle": self.cycle + 1,
                                      "fail": int(dut.ldpc_demap_cw_fail.value),
                                      "iters": evt & 0x3F,
                                      "rt_abort": evt >> 6 & 1})
                    self.rt_events += evt >> 6 & 1
                busy = valid or done or evt
            if busy:
                await clock_edge
            else:
                await First(RisingEdge(dut.ldpc_outer_valid), RisingEdge(dut.ldpc_demap_cw_done),
                            Edge(dut.ldpc_ctrl_evt), FallingEdge(dut.rst_n))

    def take_beat(self, beat):
        if beat["cw_start"]:
            assert self.current is None, "cw_start inside a codeword"
            self.current = {"bits": [], "rate": beat["rate"], "disc": beat["disc"]}
        assert self.current is not None, "beat outside a codeword"
        assert beat["rate"] == self.current["rate"]
        word = beat["bits"]
        self.current["bits"].extend((word >> i) & 1 for i in range(beat["nbits"]))
        if beat["cw_last"]:
            self.current["converged"] = beat["converged"]
            self.current["iters"] = beat["iters"]
            self.current["cycle"] = self.cycle + 1
            self.words.append(self.current)
            self.word_taken.set()
            self.current = None

    # ------------------------------------------------------------------------
    async def tbl_cycle(self, write, linear, wdata=0):
        self.dut.tbl_req.value = pack_tbl(1, write, TBL_LDPC0 + (linear >> 10),
                                          linear & 0x3FF, wdata)
        await RisingEdge(self.dut.clk)
        self.dut.tbl_req.value = 0

    async def load_code(self, code):
        for index, word in enumerate(code.table_entries()):
            await self.tbl_cycle(1, code.rate * RATE_STRIDE + index, word)

    def config(self, max_iters, offset=1, rt_abort=False):
        self.dut.cfg_ldpc.value = pack_cfg(max_iters, offset, rt_abort)

    async def send(self, llr, rate, disc=0, gap=0.0, start=True):
        dut = self.dut
        llr = np.asarray(llr)
        beat = 0
        clock_edge = RisingEdge(dut.clk)
        while beat < CW_BEATS:
            valid = not gap or self.rng.random() >= gap
            dut.demap_ldpc_valid.value = int(valid)
            dut.demap_ldpc_data.value = pack_beat(llr[8 * beat:8 * beat + 8],
                                                  start and beat == 0, rate, disc)
            await ReadOnly()
            ready = int(dut.ldpc_demap_ready.value)

            # A beat held without gaps waits for ready instead of every edge
            if not gap and not ready:
                await RisingEdge(dut.ldpc_demap_ready)
                continue
            await clock_edge
            if valid and ready:
                beat += 1
        dut.demap_ldpc_valid.value = 0
        self.inputs_done.append(self.cycle)

    async def wait_words(self, count, limit):
        # Woken by the monitor instead of at every edge, it returns at the
        # edge after the word's last beat, as a loop over the edges would
        if len(self.words) >= count:
            return
        deadline = round(get_sim_time("ps")) + 2000 * limit
        while len(self.words) < count:
            left = deadline - round(get_sim_time("ps"))
            self.word_taken.clear()
            timeout = Timer(max(left, 1), unit="ps")
            if left <= 0 or await First(self.word_taken.wait(), timeout) is timeout:
                raise AssertionError(f"{len(self.words)} of {count} codewords after {limit} "
                                     f"cycles")
        await RisingEdge(self.dut.clk)


def make_word(rate, rng, snr=None, code=None):
    code = code or CODES[rate]
    info = rng.integers(0, 2, code.info_bits).astype(np.uint8)
    bits = code.encode(info)
    if snr is None:
        llr = np.where(bits == 0, 20, -20).astype(np.int64)
    else:
        llr = channel(bits, snr, rng)
    return info, llr


def check_word(got, code, info, llr, max_iters, offset, disc=0, expect_converged=None):
    """Compares a decoded word with the team model, and a converged word with
    the encoder's information bits."""
    hard, converged, iters = team_model.decode(code, llr, max_iters, offset)
    expect_bits = hard[:code.info_bits]
    assert got["rate"] == code.rate
    assert got["disc"] == disc
    assert len(got["bits"]) == code.info_bits, len(got["bits"])
    bits = np.array(got["bits"], dtype=np.uint8)
    assert got["iters"] == iters, (got["iters"], iters)
    assert got["converged"] == int(converged), (got["converged"], converged)
    mismatch = int((bits != expect_bits).sum())
    assert mismatch == 0, f"{mismatch} bits differ from the model"
    if expect_converged is not None:
        assert converged == expect_converged
    if converged:
        assert int((bits != info).sum()) == 0, "converged word differs from the encoder"
    return iters


async def setup(dut, seed=1, codes=None):
    tb = Tb(dut, seed)
    await tb.start()
    await ClockCycles(dut.clk, 2)
    for code in codes or CODES.values():
        await tb.load_code(code)
    return tb


def checker_failures(dut):
    return (int(dut.u_ldpc_checker.fail_count.value)
            + int(dut.u_sched.u_sched_checker.fail_count.value))


def checked(body):
    """Fails the test when a bound checker counted an assertion failure."""
    @functools.wraps(body)
    async def run(dut):
        before = checker_failures(dut)
        await body(dut)
        await RisingEdge(dut.clk)
        failures = checker_failures(dut) - before
        assert failures == 0, f"{failures} checker assertion failures"
    return run


# ============================================================================
# Tests
# ============================================================================
@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@checked
async def table_readback(dut):
    """Table words read back in entry format two cycles after the request."""
    tb = Tb(dut, 3)
    await tb.start()
    rng = random.Random(5)
    written = {}
    for linear in rng.sample(range(2048), 64):
        value = rng.getrandbits(32)
        written[linear] = value
        await tb.tbl_cycle(1, linear, value)
    for linear, value in written.items():
        dut.tbl_req.value = pack_tbl(1, 0, TBL_LDPC0 + (linear >> 10), linear & 0x3FF, 0)
        await RisingEdge(dut.clk)
        dut.tbl_req.value = 0
        await ReadOnly()
        assert int(dut.ldpc_ctrl_tbl_rdata.value) == 0
        await RisingEdge(dut.clk)
        await ReadOnly()
        expect = value & 0x3_3F7F if linear < 1536 else 0
        assert int(dut.ldpc_ctrl_tbl_rdata.value) == expect, (linear, hex(value))
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.ldpc_ctrl_tbl_rdata.value) == 0
        await RisingEdge(dut.clk)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@checked
async def noise_free(dut):
    """Noise-free words of every rate decode to the encoder's bits."""
    tb = await setup(dut)
    rng = np.random.default_rng(11)
    for rate in (0, 1, 2):
        info, llr = make_word(rate, rng)
        tb.config(1)
        await tb.send(llr, rate)
        await tb.wait_words(len(tb.words) + 1, 100_000)
        check_word(tb.words[-1], CODES[rate], info, llr, 1, 1)
        assert np.array_equal(np.array(tb.words[-1]["bits"], dtype=np.uint8), info)
        tb.config(30)
        await tb.send(llr, rate)
        await tb.wait_words(len(tb.words) + 1, 100_000)
        iters = check_word(tb.words[-1], CODES[rate], info, llr, 30, 1, expect_converged=True)
        assert iters <= 2
        dut._log.info("rate %d noise-free: %d iterations", rate, iters)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@checked
async def noisy_all_rates(dut):
    """Noisy words at three SNRs per rate match the model and the encoder."""
    tb = await setup(dut)
    rng = np.random.default_rng(12)
    tb.config(20, 1)
    for rate in (0, 1, 2):
        for step in (0.0, 1.0, 2.0):
            info, llr = make_word(rate, rng, SNR[rate] + step)
            await tb.send(llr, rate)
            await tb.wait_words(len(tb.words) + 1, 400_000)
            iters = check_word(tb.words[-1], CODES[rate], info, llr, 20, 1,
                               expect_converged=True)
            dut._log.info("rate %d at %.1f dB: %d iterations", rate, SNR[rate] + step, iters)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@checked
async def offsets(dut):
    """Offsets 0, 2 and 3 follow the model bit for bit."""
    tb = await setup(dut)
    rng = np.random.default_rng(13)
    for offset in (0, 2, 3):
        tb.config(12, offset)
        info, llr = make_word(2, rng, 2.5)
        await tb.send(llr, 2)
        await tb.wait_words(len(tb.words) + 1, 200_000)
        check_word(tb.words[-1], CODES[2], info, llr, 12, offset)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@checked
async def not_converged(dut):
    """A word far below threshold runs to the limit and is flagged failed."""
    tb = await setup(dut)
    rng = np.random.default_rng(14)
    tb.config(6)
    info, llr = make_word(2, rng, -1.0)
    await tb.send(llr, 2)
    await tb.wait_words(1, 200_000)
    check_word(tb.words[-1], CODES[2], info, llr, 6, 1, expect_converged=False)
    got = tb.words[-1]
    assert got["converged"] == 0 and got["iters"] == 6
    assert tb.done[-1]["fail"] == 1 and tb.done[-1]["iters"] == 6


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@checked
async def erased(dut):
    """An all-zero LLR word is never reported converged."""
    tb = await setup(dut)
    tb.config(4)
    for rate in (0, 2):
        await tb.send(np.zeros(7488, dtype=np.int64), rate)
        await tb.wait_words(len(tb.words) + 1, 200_000)
        got = tb.words[-1]
        assert got["converged"] == 0 and got["iters"] == 4
        assert tb.done[-1]["fail"] == 1

    # A limit of 0 runs one iteration.
    tb.config(0)
    await tb.send(np.zeros(7488, dtype=np.int64), 1)
    await tb.wait_words(len(tb.words) + 1, 200_000)
    got = tb.words[-1]
    assert got["converged"] == 0 and got["iters"] == 1
    assert tb.done[-1]["fail"] == 1 and tb.done[-1]["iters"] == 1


async def run_crafted(dut, seed, snr, max_iters, flags):
    """Decode a word found by a model search whose layers all check when read
    in some iteration that still must not count as converged."""
    tb = await setup(dut)
    code = CODES[0]
    rng = np.random.default_rng(seed)
    info = rng.integers(0, 2, code.info_bits).astype(np.uint8)
    llr = channel(code.encode(info), snr, rng)
    model = decode(code, llr, max_iters, 1)
    assert model.naive_iter is not None and model.naive_iter < model.iters
    assert model.trace[model.naive_iter - 1] == flags
    tb.config(max_iters, 1)
    await tb.send(llr, 0)
    await tb.wait_words(1, 400_000)
    got = tb.words[-1]
    check_word(got, code, info, llr, max_iters, 1)
    assert got["iters"] > model.naive_iter
    dut._log.info("crafted word: layers clean at iteration %d, reported %d (%s)",
                  model.naive_iter, got["iters"],
                  "converged" if got["converged"] else "failed")


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@checked
async def later_layer_flip(dut):
    """Every layer checks when read, yet a later layer flips a hard decision:
    that iteration is not reported converged."""
    await run_crafted(dut, [78, 0, 140], -2.5, 20, (False, True, False))


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@checked
async def zero_app_not_converged(dut):
    """Every layer checks when read, yet an APP value is zero: that iteration
    is not reported converged."""
    await run_crafted(dut, [78, 0, 23], -2.5, 20, (False, False, True))


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@checked
async def realtime_at_limits(dut):
    """Three rate-0.8 words of 15 iterations on an 11 x 40 table fit a PN420 frame."""
    dense = LdpcCode(2, dense=True)
    assert dense.circulants == 440 and max(len(r) for r in dense.layers) == 40
    tb = await setup(dut, codes=[dense])
    tb.config(15)
    rng = np.random.default_rng(15)
    first = tb.cycle
    sent = [rng.integers(-31, 32, 7488) for _ in range(3)]
    for llr in sent:
        await tb.send(llr, 2)
    await tb.wait_words(3, 400_000)
    total = tb.done[2]["cycle"] - first
    per_word = [tb.done[i]["cycle"] - tb.done[i - 1]["cycle"] for i in (1, 2)]
    for item in tb.done[:3]:
        assert item["iters"] == 15 and item["fail"] == 1
    dut._log.info("realtime: %d cycles for three words, %s per word, %.0f per iteration",
                  total, per_word, per_word[-1] / 15)
    assert total <= FRAME_CYCLES, total

    # The same words follow the model, and a noisy codeword of this table decodes.
    for got, llr in zip(tb.words, sent):
        check_word(got, dense, None, llr, 15, 1, expect_converged=False)
    info, llr = make_word(2, rng, 3.5, code=dense)
    await tb.send(llr, 2)
    await tb.wait_words(4, 200_000)
    check_word(tb.words[3], dense, info, llr, 15, 1, expect_converged=True)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@checked
async def table_reads_during_decode(dut):
    """Table reads that meet the decoder's fetches return the entries and
    leave the decoding unchanged."""
    tb = await setup(dut)
    rng = np.random.default_rng(20)
    tb.config(20, 1)
    info, llr = make_word(1, rng, 0.5)
    entries = CODES[1].table_entries()
    cocotb.start_soon(tb.send(llr, 1))
    await ClockCycles(dut.clk, 1200)
    for step in range(300):
        index = (7 * step) % len(entries)
        dut.tbl_req.value = pack_tbl(1, 0, TBL_LDPC0, RATE_STRIDE + index, 0)
        await RisingEdge(dut.clk)
        dut.tbl_req.value = 0
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.ldpc_ctrl_tbl_rdata.value) == entries[index], index
        await RisingEdge(dut.clk)
    await tb.wait_words(1, 200_000)
    check_word(tb.words[0], CODES[1], info, llr, 20, 1, expect_converged=True)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@checked
async def back_to_back_backpressure(dut):
    """Mixed-rate words with input gaps and output stalls, in order."""
    tb = await setup(dut)
    rng = np.random.default_rng(16)
    tb.config(20, 1)
    tb.out_stall = 0.6
    sent = []
    for index in range(6):
        rate = index % 3
        info, llr = make_word(rate, rng, SNR[rate] + 1.5)
        sent.append((rate, info, llr, index & 1))
    for rate, info, llr, disc in sent:
        await tb.send(llr, rate, disc=disc, gap=0.3)
    await tb.wait_words(6, 600_000)
    for got, (rate, info, llr, disc) in zip(tb.words, sent):
        check_word(got, CODES[rate], info, llr, 20, 1, disc=disc, expect_converged=True)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@checked
async def output_stall_holds_decoder(dut):
    """A nearly stopped output holds a decoded word until the one before has
    left, and no bits are lost or reordered."""
    tb = await setup(dut)
    rng = np.random.default_rng(22)
    tb.config(20, 1)
    tb.out_stall = 0.98
    sent = [make_word(rate, rng) for rate in (2, 2, 0)]
    for (info, llr), rate in zip(sent, (2, 2, 0)):
        await tb.send(llr, rate)
    await tb.wait_words(3, 600_000)
    assert tb.done[1]["cycle"] < tb.words[0]["cycle"], "second word did not wait"
    for got, (info, llr), rate in zip(tb.words, sent, (2, 2, 0)):
        check_word(got, CODES[rate], info, llr, 20, 1, expect_converged=True)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@checked
async def rt_abort(dut):
    """With the real-time abort on, a failing word stops once the next is complete."""
    tb = await setup(dut)
    rng = np.random.default_rng(17)
    tb.config(40, 1, rt_abort=True)
    info0, llr0 = make_word(2, rng, -1.0)
    info1, llr1 = make_word(2, rng, 4.0)
    await tb.send(llr0, 2)
    await tb.send(llr1, 2)
    await tb.wait_words(2, 600_000)
    first, second = tb.words[0], tb.words[1]
    assert first["converged"] == 0 and first["iters"] < 40
    assert tb.done[0]["rt_abort"] == 1 and tb.rt_events == 1
    # The abort comes at the first iteration end after the second word is in.
    hard, _, _ = team_model.decode(CODES[2], llr0, first["iters"], 1)
    assert np.array_equal(np.array(first["bits"], dtype=np.uint8), hard[:CODES[2].info_bits])
    per_iter = (tb.done[0]["cycle"] - tb.inputs_done[0]) / first["iters"]
    assert tb.done[0]["cycle"] >= tb.inputs_done[1]
    assert tb.done[0]["cycle"] - tb.inputs_done[1] <= 2 * per_iter
    check_word(second, CODES[2], info1, llr1, 40, 1, expect_converged=True)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@checked
async def reserved_rate(dut):
    """The reserved rate code 3 decodes and reports as rate 0.8."""
    tb = await setup(dut)
    rng = np.random.default_rng(21)
    tb.config(20, 1)
    info, llr = make_word(2, rng, 4.0)
    await tb.send(llr, 3)
    await tb.wait_words(1, 200_000)
    check_word(tb.words[0], CODES[2], info, llr, 20, 1, expect_converged=True)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@checked
async def partial_dropped(dut):
    """A new cw_start drops a partial word, and beats outside a word are ignored."""
    tb = await setup(dut)
    rng = np.random.default_rng(18)
    tb.config(20)
    _, junk = make_word(1, rng, 3.0)
    dut.demap_ldpc_valid.value = 1
    for beat in range(5):
        dut.demap_ldpc_data.value = pack_beat(junk[8 * beat:8 * beat + 8], 0, 1, 0)
        await RisingEdge(dut.clk)
    truncated = junk.copy()
    truncated[400:] = 0
    for beat in range(50):
        dut.demap_ldpc_data.value = pack_beat(truncated[8 * beat:8 * beat + 8], beat == 0, 1, 0)
        await RisingEdge(dut.clk)
    dut.demap_ldpc_valid.value = 0
    info, llr = make_word(1, rng, 1.0)
    await tb.send(llr, 1, disc=1)
    await tb.wait_words(1, 200_000)
    assert len(tb.words) == 1
    check_word(tb.words[0], CODES[1], info, llr, 20, 1, disc=1, expect_converged=True)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@checked
async def reset_mid_decode(dut):
    """Reset during a decode and output; the first cycle after reset takes a beat."""
    tb = await setup(dut)
    rng = np.random.default_rng(19)
    tb.config(30)
    _, llr = make_word(2, rng, 2.0)
    await tb.send(llr, 2)
    _, llr2 = make_word(0, rng, 0.0)
    cocotb.start_soon(tb.send(llr2, 0, gap=0.5))
    await ClockCycles(dut.clk, 3000)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    await ReadOnly()
    assert int(dut.ldpc_demap_ready.value) == 0
    assert int(dut.ldpc_outer_valid.value) == 0
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    words_before = len(tb.words)
    info, llr3 = make_word(1, rng, 1.0)
    sending = cocotb.start_soon(tb.send(llr3, 1))
    await ReadOnly()
    assert int(dut.demap_ldpc_valid.value) == 1
    assert int(dut.ldpc_demap_ready.value) == 0, "ready in the first cycle after reset"
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.ldpc_demap_ready.value) == 1, "beat not taken in the second cycle"
    await sending
    await tb.wait_words(words_before + 1, 200_000)
    assert len(tb.words) == words_before + 1
    check_word(tb.words[-1], CODES[1], info, llr3, 30, 1, expect_converged=True)


# ============================================================================
# Table limits
# ============================================================================
def entry(col, shift=0, last_layer=False, last_rate=False):
    return int(last_rate) << 17 | int(last_layer) << 16 | col << 8 | shift


def layered_table(sizes):
    """Entry words of a table with one layer of each given size."""
    words = []
    for layer, size in enumerate(sizes):
        for index in range(size):
            last = index == size - 1
            words.append(entry((layer + index) % 59, index % 127, last,
                               last and layer == len(sizes) - 1))
    return words


async def load_words(tb, rate, words):
    for index, word in enumerate(words):
        await tb.tbl_cycle(1, rate * RATE_STRIDE + index, word)


async def table_check(tb, limit=4_000):
    """Waits for the check to finish and returns the error pulses seen."""
    dut = tb.dut
    errors = 0
    for _ in range(limit):
        await ReadOnly()
        errors += int(dut.ldpc_ctrl_evt.value) >> 9 & 1
        busy = int(dut.u_table.check_busy.value)
        await RisingEdge(dut.clk)
        if not busy:
            for _ in range(4):
                await ReadOnly()
                errors += int(dut.ldpc_ctrl_evt.value) >> 9 & 1
                await RisingEdge(dut.clk)
            return errors
    raise AssertionError("table check never ended")


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@checked
async def table_limits_refused(dut):
    """Tables past 40 circulants in a layer, 440 in a rate or 35 layers are
    flagged when loaded, their codewords leave undecoded and failed with no
    iteration, other rates decode, and a good reload clears the flag."""
    tb = await setup(dut)
    assert await table_check(tb) == 0
    assert int(dut.ldpc_ctrl_status.value) == 0

    # At the limits: 11 x 40 = 440 circulants is accepted
    await load_words(tb, 1, layered_table([40] * 11))
    assert await table_check(tb) == 0
    assert int(dut.ldpc_ctrl_status.value) == 0

    # 41 circulants in one layer of rate 0.8
    await load_words(tb, 2, layered_table([10, 41, 10]))
    assert await table_check(tb) == 1
    assert int(dut.ldpc_ctrl_status.value) == 0b100

    # 444 circulants in rate 0.6, no layer over 40
    await load_words(tb, 1, layered_table([37] * 12))
    assert await table_check(tb) == 1
    assert int(dut.ldpc_ctrl_status.value) == 0b110

    # 36 layers in rate 0.4
    await load_words(tb, 0, layered_table([2] * 36))
    assert await table_check(tb) == 1
    assert int(dut.ldpc_ctrl_status.value) == 0b111

    # Good tables back for rates 0.4 and 0.6
    await tb.load_code(CODES[0])
    await tb.load_code(CODES[1])
    assert await table_check(tb) == 0
    assert int(dut.ldpc_ctrl_status.value) == 0b100

    # A rate-0.8 word is refused: failed, no iteration, channel hard decisions
    rng = np.random.default_rng(41)
    tb.config(20, 1)
    info, llr = make_word(2, rng)
    await tb.send(llr, 2)
    await tb.wait_words(1, 50_000)
    got = tb.words[0]
    assert got["converged"] == 0 and got["iters"] == 0, got
    assert tb.done[0]["fail"] == 1 and tb.done[0]["iters"] == 0, tb.done[0]
    hard = [int(v < 0) for v in llr[:CODES[2].info_bits]]
    assert got["bits"] == hard, "refused word is not the channel's hard decision"

    # Rate 0.6 still decodes
    info, llr = make_word(1, rng, SNR[1] + 1.0)
    await tb.send(llr, 1)
    await tb.wait_words(2, 200_000)
    check_word(tb.words[1], CODES[1], info, llr, 20, 1)

    # A good rate-0.8 table clears its flag and decodes again
    await tb.load_code(CODES[2])
    assert await table_check(tb) == 0
    assert int(dut.ldpc_ctrl_status.value) == 0
    info, llr = make_word(2, rng, SNR[2] + 1.0)
    await tb.send(llr, 2)
    await tb.wait_words(3, 200_000)
    check_word(tb.words[2], CODES[2], info, llr, 20, 1)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@checked
async def table_repeated_column(dut):
    """A block column twice in one layer is flagged, wherever the repeat
    falls, and the same column in two consecutive layers is not."""
    tb = await setup(dut)
    assert await table_check(tb) == 0

    # Column 5 opens layer 0 and closes it again
    words = layered_table([6, 6, 6])
    words[5] = entry(5, 3, last_layer=True)
    words[0] = entry(5, 9)
    await load_words(tb, 2, words)
    assert await table_check(tb) == 1
    assert int(dut.ldpc_ctrl_status.value) == 0b100

    # A repeat in the last entry of the rate, which ends the check
    words = layered_table([6, 6, 6])
    words[-1] = entry(words[-3] >> 8 & 0x3F, 1, last_layer=True, last_rate=True)
    await load_words(tb, 2, words)
    assert await table_check(tb) == 1
    assert int(dut.ldpc_ctrl_status.value) == 0b100

    # The last column of one layer opens the next
    words = layered_table([6, 6, 6])
    words[5] = entry(40, 2, last_layer=True)
    words[6] = entry(40, 0)
    await load_words(tb, 2, words)
    assert await table_check(tb) == 0
    assert int(dut.ldpc_ctrl_status.value) == 0

    # Rate 0.6 flagged while rate 0.8 stays good
    words = layered_table([12] * 4)
    words[20] = entry(words[14] >> 8 & 0x3F, 7)
    await load_words(tb, 1, words)
    assert await table_check(tb) == 1
    assert int(dut.ldpc_ctrl_status.value) == 0b010


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@checked
async def stray_beats_after_reset(dut):
    """Two codewords of beats without cw_start after reset are all dropped."""
    tb = await setup(dut)
    rng = np.random.default_rng(23)
    tb.config(20)

    # No codeword is open after reset, so none of these beats may be placed
    for _ in range(2):
        _, junk = make_word(1, rng, 3.0)
        await tb.send(junk, 1, start=False)

    info, llr = make_word(1, rng, 1.0)
    await tb.send(llr, 1)
    await tb.wait_words(1, 200_000)
    await ClockCycles(dut.clk, 20_000)
    assert len(tb.words) == 1, f"{len(tb.words)} codewords out, one sent"
    assert len(tb.done) == 1, f"{len(tb.done)} decode events, one codeword sent"
    check_word(tb.words[0], CODES[1], info, llr, 20, 1, expect_converged=True)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@checked
async def stop_drops_codewords(dut):
    """Enable cleared while one codeword decodes and another waits: both are
    dropped without a result, the unit is idle within a few cycles, beats
    offered while stopped are taken and dropped, and after the restart a
    new codeword decodes as the model gives."""
    tb = await setup(dut)
    rng = np.random.default_rng(29)
    enabled = 1 << (len(dut.cfg_rx) - 1)
    tb.config(30)

    # A failing word runs to the limit, so it is still decoding
    for _ in range(2):
        _, llr = make_word(2, rng, -1.0)
        await tb.send(llr, 2)
    await ClockCycles(dut.clk, 200)
    await ReadOnly()
    assert not int(dut.ldpc_ctrl_idle.value), "decoder idle before the stop"

    await RisingEdge(dut.clk)
    dut.cfg_rx.value = 0
    waited = 0
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        waited += 1
        if int(dut.ldpc_ctrl_idle.value):
            break
        assert waited < 16, "decoder not idle 16 cycles after the stop"
    dut._log.info("idle %d cycles after the stop", waited)

    await RisingEdge(dut.clk)
    start = tb.cycle
    _, junk = make_word(1, rng, 3.0)
    await tb.send(junk, 1)
    assert tb.cycle - start <= CW_BEATS + 2, "beats were held while stopped"
    await ClockCycles(dut.clk, 1_000)
    await ReadOnly()
    assert int(dut.ldpc_ctrl_idle.value)
    assert not tb.words and not tb.done, "a dropped codeword left the decoder"

    await RisingEdge(dut.clk)
    dut.cfg_rx.value = enabled
    tb.config(20)
    info, llr = make_word(1, rng, 1.0)
    await tb.send(llr, 1, disc=1)
    await tb.wait_words(1, 200_000)
    await ClockCycles(dut.clk, 2_000)
    assert len(tb.words) == 1 and len(tb.done) == 1, (len(tb.words), len(tb.done))
    check_word(tb.words[0], CODES[1], info, llr, 20, 1, disc=1, expect_converged=True)

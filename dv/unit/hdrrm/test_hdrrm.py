# ============================================================================
# test_hdrrm.py : header removal against NumPy reconstructions
# ============================================================================

import collections
import os
import random
import sys

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from unit.chest import dtmb_frame as fr

sys.path.insert(0, os.path.join(os.environ.get("DLD_ROOT", "."), "dv", "model"))
from dld_model import hdrrm  # noqa: E402

HR_STEP_BODY_LOAD = 0
NOISE_STD = 400 / 10 ** (25 / 20)


# ============================================================================
# Reference model on the frame's ring contents
# ============================================================================
def model_body(frame, taps):
    """Body load words of the reference model, as integers (re, im)."""
    def sample(address):
        address %= fr.RING_SIZE
        return int(frame.ring_re[address]), int(frame.ring_im[address])

    body = [sample(frame.hdr_base + frame.length + n) for n in range(fr.BODY_LEN)]
    following = [sample(frame.next_base + n) for n in range(frame.length)]
    return hdrrm.body_words(body, following, taps, frame.mode,
                            header_bits=fr.header_bits(frame.mode))


def quantized_taps(frame):
    return [(d, int(round(v.real)), int(round(v.imag))) for d, v in sorted(frame.tap_words().items())]


# ============================================================================
# Harness
# ============================================================================
class HdrrmHarness:

    def __init__(self, dut, seed, ring_ready=0.7, load_ready=0.5):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ring_ready_p = ring_ready
        self.load_ready_p = load_ready
        self.frame = None
        self.pending = collections.deque()
        self.cycle = 0
        self.last_due = 0
        self.loads = []
        self.done_count = 0
        self.tap_queue = collections.deque()
        self.tbl_queue = collections.deque()
        self.step_request = None
        self.enable = 1

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        for name in ("tbl_req", "fseq_hdrrm_step_valid", "fseq_hdrrm_step", "fseq_hdrrm_frame",
                     "fring_hdrrm_rd_ready", "fring_hdrrm_rd_data_valid", "fring_hdrrm_rd_data",
                     "chest_hdrrm_tap_valid", "chest_hdrrm_tap", "chest_hdrrm_win_ready",
                     "xf_hdrrm_load_ready", "xf_hdrrm_rd_data", "xf_hdrrm_result_exp"):
            getattr(dut, name).value = 0
        dut.cfg_rx.value = fr.cfg_rx(1)
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        tap_offered = None
        while True:
            ring_ready = self.rng.random() < self.ring_ready_p
            load_ready = self.rng.random() < self.load_ready_p
            dut.fring_hdrrm_rd_ready.value = int(ring_ready)
            dut.xf_hdrrm_load_ready.value = int(load_ready)
            dut.cfg_rx.value = fr.cfg_rx(self.enable)
            if self.pending and self.pending[0][0] <= self.cycle:
                _, addr = self.pending.popleft()
                dut.fring_hdrrm_rd_data_valid.value = 1
                dut.fring_hdrrm_rd_data.value = fr.cplx12(self.frame.ring_re[addr],
                                                          self.frame.ring_im[addr])
            else:
                dut.fring_hdrrm_rd_data_valid.value = 0
            if tap_offered is None and self.tap_queue and self.rng.random() < 0.7:
                tap_offered = self.tap_queue.popleft()
            dut.chest_hdrrm_tap_valid.value = int(tap_offered is not None)
            dut.chest_hdrrm_tap.value = tap_offered or 0
            dut.tbl_req.value = self.tbl_queue.popleft() if self.tbl_queue else 0
            if self.step_request is not None:
                dut.fseq_hdrrm_step_valid.value = 1
                dut.fseq_hdrrm_step.value = HR_STEP_BODY_LOAD
                dut.fseq_hdrrm_frame.value = self.step_request
                self.step_request = None
            else:
                dut.fseq_hdrrm_step_valid.value = 0

            await ReadOnly()
            if int(dut.rst_n.value):
                if int(dut.hdrrm_fring_rd_valid.value) and ring_ready:
                    due = max(self.cycle + self.rng.randint(1, 6), self.last_due + 1)
                    self.last_due = due
                    self.pending.append((due, int(dut.hdrrm_fring_rd_addr.value)))
                if tap_offered is not None and int(dut.hdrrm_chest_tap_ready.value):
                    tap_offered = None
                if int(dut.hdrrm_xf_load_valid.value) and load_ready:
                    self.loads.append(fr.load_fields(int(dut.hdrrm_xf_load_data.value)))
                if int(dut.hdrrm_fseq_done.value):
                    self.done_count += 1
            await RisingEdge(dut.clk)
            self.cycle += 1

    async def load_header(self, mode):
        for addr, word in fr.table_words(mode):
            self.tbl_queue.append(fr.tbl_write(addr, word))
        while self.tbl_queue:
            await RisingEdge(self.dut.clk)
        await ClockCycles(self.dut.clk, 2)

    def send_taps(self, taps):
        for i, (pos, re, im) in enumerate(taps):
            self.tap_queue.append(fr.tap_pack(pos, re, im, i == len(taps) - 1))

    async def body_load(self, frame, timeout=200_000):
        self.frame = frame
        before = self.done_count
        self.loads = []
        self.step_request = fr.ring_frame(frame.hdr_base, frame.next_base, frame.mode, 1)
        for _ in range(timeout):
            await RisingEdge(self.dut.clk)
            if self.done_count > before:
                return
        raise AssertionError("no done for the body load")


def check_checker(dut):
    failures = int(dut.u_hdrrm_checker.failures.value)
    assert failures == 0, f"{failures} bound checker assertion failures, see the simulator log"


def check_words(loads, expected):
    assert len(loads) == fr.BODY_LEN, f"{len(loads)} words"
    for n, ((re, im, last), (exp_re, exp_im)) in enumerate(zip(loads, expected)):
        assert (re, im) == (exp_re, exp_im), f"word {n}: {(re, im)} against {(exp_re, exp_im)}"
        assert last == (n == fr.BODY_LEN - 1)


def check_cyclic(loads, frame, tolerance):
    ideal = frame.ideal_body()
    got = np.array([complex(re, im) for re, im, _ in loads]) / 4
    error = np.max(np.abs(got - ideal))
    assert error <= tolerance, f"largest error {error:.2f} LSB against the cyclic convolution"


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def echo_clamp_full_scale(dut):
    """128 taps near full scale drive the echo sums past both clamps at
    +-(2^17 - 1): bit-exact with the model."""
    h = HdrrmHarness(dut, seed=24)
    await h.start()
    await h.load_header(0)
    rng = np.random.default_rng(9)
    frame = fr.Frame(0, [(0, 1.0)], NOISE_STD, seed=34)
    lags = sorted(int(d) for d in rng.choice(np.arange(420), 128, replace=False))
    taps = [(d, int(rng.integers(-20000, 20001)), int(rng.integers(-20000, 20001))) for d in lags]
    echo = hdrrm.echo(taps, 0, header_bits=fr.header_bits(0))
    limit = hdrrm.ECHO_LIMIT
    assert any(v == limit for e in echo for v in e) and any(v == -limit for e in echo for v in e)
    h.send_taps(taps)
    await h.body_load(frame)
    check_words(h.loads, model_body(frame, taps))
    check_checker(dut)


@cocotb.test()
async def two_path_pn420_noiseless(dut):
    """Two paths, no noise: bit-exact with the model and cyclic within 2 LSB."""
    h = HdrrmHarness(dut, seed=21)
    await h.start()
    await h.load_header(0)
    frame = fr.Frame(0, [(0, 1.0), (40, -0.5)], 0.0, seed=31)
    taps = quantized_taps(frame)
    h.send_taps(taps)
    await h.body_load(frame)
    check_words(h.loads, model_body(frame, taps))
    check_cyclic(h.loads, frame, 2.0)
    assert int(dut.hdrrm_xf_load_exp.value.to_signed()) == -2


@cocotb.test()
async def long_echo_pn945_noisy(dut):
    """Three paths with a 600-symbol echo at PN945 and noise, bit-exact with the model."""
    h = HdrrmHarness(dut, seed=22, load_ready=0.3)
    await h.start()
    await h.load_header(2)
    frame = fr.Frame(2, [(2, 0.9), (75, 0.25 + 0.25j), (600, -0.5j)], NOISE_STD, seed=32)
    taps = quantized_taps(frame)
    h.send_taps(taps)
    await h.body_load(frame)
    check_words(h.loads, model_body(frame, taps))
    # Head words carry two samples' noise, so the bound is wider
    check_cyclic(h.loads, frame, 6 * NOISE_STD)
    check_checker(dut)



@cocotb.test()
async def full_tap_list(dut):
    """128 taps, step issued before the taps arrive; bit-exact with the model."""
    h = HdrrmHarness(dut, seed=23)
    await h.start()
    await h.load_header(0)
    rng = np.random.default_rng(5)
    delays = sorted(rng.choice(np.arange(1, 420), 127, replace=False))
    paths = [(0, 1.0)] + [(int(d), 0.01 * complex(*rng.standard_normal(2))) for d in delays]
    frame = fr.Frame(0, paths, 0.0, seed=33)
    taps = quantized_taps(frame)
    assert len(taps) == 128
    task = cocotb.start_soon(h.body_load(frame))
    await ClockCycles(dut.clk, 200)
    assert not h.loads
    h.send_taps(taps)
    await task
    check_words(h.loads, model_body(frame, taps))
    check_checker(dut)



@cocotb.test()
async def reset_mid_stream(dut):
    """Reset while the body streams, then a whole step is bit-exact."""
    h = HdrrmHarness(dut, seed=24)
    await h.start()
    await h.load_header(0)
    frame = fr.Frame(0, [(0, 1.0), (9, 0.3)], NOISE_STD, seed=34)
    taps = quantized_taps(frame)
    h.send_taps(taps)
    h.frame = frame
    h.step_request = fr.ring_frame(frame.hdr_base, frame.next_base, 0, 1)
    await ClockCycles(dut.clk, 4000)
    assert h.loads, "stream had not started"
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    h.pending.clear()
    dut.rst_n.value = 1
    await ReadOnly()
    assert int(dut.hdrrm_xf_load_valid.value) == 0
    assert int(dut.hdrrm_ctrl_idle.value) == 1
    await RisingEdge(dut.clk)
    h.send_taps(taps)
    await h.body_load(frame)
    check_words(h.loads, model_body(frame, taps))
    check_checker(dut)



@cocotb.test()
async def enable_cleared_mid_stream(dut):
    """Enable cleared mid-stream: reads drain, idle, list dropped; the next step is exact."""
    h = HdrrmHarness(dut, seed=25)
    await h.start()
    await h.load_header(0)
    frame = fr.Frame(0, [(0, 1.0), (3, -0.2j)], NOISE_STD, seed=35)
    taps = quantized_taps(frame)
    h.send_taps(taps)
    h.frame = frame
    h.step_request = fr.ring_frame(frame.hdr_base, frame.next_base, 0, 1)
    await ClockCycles(dut.clk, 4000)
    h.enable = 0
    for _ in range(100):
        await RisingEdge(dut.clk)
        if int(dut.hdrrm_ctrl_idle.value):
            break
    assert int(dut.hdrrm_ctrl_idle.value) == 1
    assert not h.pending
    assert h.done_count == 0
    h.enable = 1
    await ClockCycles(dut.clk, 2)
    h.send_taps(taps)
    await h.body_load(frame)
    check_words(h.loads, model_body(frame, taps))
    check_checker(dut)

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
from cocotb.triggers import ClockCycles, Event, ReadOnly, RisingEdge, SimTimeoutError, with_timeout

from unit.chest import dtmb_frame as fr

sys.path.insert(0, os.path.join(os.environ.get("DLD_ROOT", "."), "dv", "model"))
from dld_model import eq, hdrrm, xform  # noqa: E402

HR_STEP_BODY_LOAD = 0
HR_STEP_WIN_LOAD = 1
HR_STEP_DEC_READ = 2
HR_STEP_ECHO_READ = 3
XF_RD_LAT = 3
NOISE_STD = 400 / 10 ** (25 / 20)


# ============================================================================
# Reference model on the frame's ring contents
# ============================================================================
def model_body(frame, taps, phase=None):
    """Body load words of the reference model, as integers (re, im)."""
    def sample(address):
        address %= fr.RING_SIZE
        return int(frame.ring_re[address]), int(frame.ring_im[address])

    body = [sample(frame.hdr_base + frame.length + n) for n in range(fr.BODY_LEN)]
    following = [sample(frame.next_base + n) for n in range(frame.length)]
    return hdrrm.body_words(body, following, taps, frame.mode,
                            header_bits=fr.header_bits(frame.mode), phase=phase)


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
        self.done_seen = Event()
        self.step_resumed = Event()
        self.step_waiting = False
        self.tap_queue = collections.deque()
        self.tbl_queue = collections.deque()
        self.step_request = None
        self.step_code = HR_STEP_BODY_LOAD
        self.enable = 1
        self.engine_words = [(0, 0)] * fr.BODY_LEN
        self.engine_exp = 0
        self.engine_reads = collections.deque()
        self.win_ready_p = 0.7
        self.windows = []
        self.load_exps = []
        self.two_iter = 0
        self.phase = (1024, 0)

    async def start(self):
        dut = self.dut
        # The first rising edge comes half a period after reset is asserted,
        # because the bound checker would otherwise sample the random state
        # before reset at an edge of time zero
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns", impl="gpi").start(start_high=False))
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

        # Inputs are written only when their value changes, because every
        # write costs a call into the simulator and most hold for many cycles
        inputs = {name: getattr(dut, name) for name in (
            "fring_hdrrm_rd_ready", "xf_hdrrm_load_ready", "cfg_rx", "fring_hdrrm_rd_data_valid",
            "fring_hdrrm_rd_data", "chest_hdrrm_tap_valid", "chest_hdrrm_tap",
            "chest_hdrrm_win_ready", "xf_hdrrm_result_exp", "xf_hdrrm_rd_data", "tbl_req",
            "chest_hdrrm_phase", "fseq_hdrrm_step_valid", "fseq_hdrrm_step", "fseq_hdrrm_frame")}
        driven = {}

        def drive(name, value):
            if driven.get(name) != value:
                driven[name] = value
                inputs[name].value = value

        tap_offered = None
        while True:
            ring_ready = self.rng.random() < self.ring_ready_p
            load_ready = self.rng.random() < self.load_ready_p
            drive("fring_hdrrm_rd_ready", int(ring_ready))
            drive("xf_hdrrm_load_ready", int(load_ready))
            drive("cfg_rx", fr.cfg_rx(self.enable))
            if self.pending and self.pending[0][0] <= self.cycle:
                _, addr = self.pending.popleft()
                drive("fring_hdrrm_rd_data_valid", 1)
                drive("fring_hdrrm_rd_data", fr.cplx12(self.frame.ring_re[addr],
                                                       self.frame.ring_im[addr]))
            else:
                drive("fring_hdrrm_rd_data_valid", 0)
            if tap_offered is None and self.tap_queue and self.rng.random() < 0.7:
                tap_offered = self.tap_queue.popleft()
            drive("chest_hdrrm_tap_valid", int(tap_offered is not None))
            drive("chest_hdrrm_tap", tap_offered or 0)
            win_ready = self.rng.random() < self.win_ready_p
            drive("chest_hdrrm_win_ready", int(win_ready))
            drive("xf_hdrrm_result_exp", self.engine_exp & 0x3F)
            if self.engine_reads and self.engine_reads[0][0] == self.cycle:
                _, addr = self.engine_reads.popleft()
                re, im = self.engine_words[addr]
                drive("xf_hdrrm_rd_data", (fr.s(re, 16) << 16) | fr.s(im, 16))
            else:
                drive("xf_hdrrm_rd_data", self.rng.getrandbits(32))
            drive("tbl_req", self.tbl_queue.popleft() if self.tbl_queue else 0)
            drive("chest_hdrrm_phase", (fr.s(self.phase[0], 12) << 12) | fr.s(self.phase[1], 12))
            if self.step_request is not None:
                drive("fseq_hdrrm_step_valid", 1)
                drive("fseq_hdrrm_step", self.step_code)
                drive("fseq_hdrrm_frame", self.step_request)
                self.step_request = None
            else:
                drive("fseq_hdrrm_step_valid", 0)

            done_now = False
            await ReadOnly()
            if int(dut.rst_n.value):
                if ring_ready and int(dut.hdrrm_fring_rd_valid.value):
                    due = max(self.cycle + self.rng.randint(1, 6), self.last_due + 1)
                    self.last_due = due
                    self.pending.append((due, int(dut.hdrrm_fring_rd_addr.value)))
                if tap_offered is not None and int(dut.hdrrm_chest_tap_ready.value):
                    tap_offered = None
                if load_ready and int(dut.hdrrm_xf_load_valid.value):
                    self.loads.append(fr.load_fields(int(dut.hdrrm_xf_load_data.value)))
                    self.load_exps.append(fr.signed(int(dut.hdrrm_xf_load_exp.value), 6))
                if int(dut.hdrrm_xf_rd_en.value):
                    addr = int(dut.hdrrm_xf_rd_addr.value)
                    assert addr < fr.BODY_LEN, f"engine read at {addr}"
                    self.engine_reads.append((self.cycle + XF_RD_LAT, addr))
                if win_ready and int(dut.hdrrm_chest_win_valid.value):
                    value = int(dut.hdrrm_chest_win_data.value)
                    self.windows.append((fr.signed(value >> 16, 16), fr.signed(value, 16)))
                if int(dut.hdrrm_fseq_done.value):
                    self.done_count += 1
                    done_now = True
            await RisingEdge(dut.clk)

            # A waiting step and the test code after it run at this edge ahead
            # of the next draws, as they did when the step sampled every edge
            if done_now and self.step_waiting:
                self.step_resumed.clear()
                self.done_seen.set()
                await self.step_resumed.wait()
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

    async def body_load(self, frame, timeout=200_000, frame_num=1):
        await self.step(HR_STEP_BODY_LOAD, frame, frame_num, timeout)

    async def step(self, code, frame, frame_num, timeout=200_000):
        self.frame = frame
        self.loads = []
        self.load_exps = []
        self.windows = []
        self.step_code = code
        self.step_request = (fr.ring_frame(frame.hdr_base, frame.next_base, frame.mode, frame_num)
                             | (self.two_iter << fr.FRAME_TWO_ITER_BIT))

        # Sleep until the edge after the done pulse, where sampling every edge
        # returned
        self.done_seen.clear()
        self.step_waiting = True
        try:
            await with_timeout(self.done_seen.wait(), 2 * timeout, "ns")
        except SimTimeoutError:
            raise AssertionError(f"no done for step {code}") from None
        self.step_waiting = False
        self.step_resumed.set()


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
async def random_state_before_reset(dut):
    """Registers hold random values before the first reset. The test reads
    them at time zero without waiting, so the next test also starts there."""
    names = ("state", "frame", "tap_wr_idx", "tap_total", "echo_loaded_group", "common_phase")
    handles = {name: getattr(dut, name) for name in names}
    values = {name: int(handle.value) for name, handle in handles.items()}
    dut._log.info(f"before reset: {values}")

    # A zero or all-ones fill is a fixed start, not a random one
    fixed = [values[name] in (0, (1 << len(handle)) - 1) for name, handle in handles.items()]
    assert not all(fixed), f"every register is zero or all ones before reset: {values}"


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



# ============================================================================
# Iteration 2
# ============================================================================
def decided_body(rng):
    """Engine buffer after slicing 4QAM carriers and the inverse job."""
    level = 2896
    words = [(int(rng.choice([-level, level])), int(rng.choice([-level, level])))
             for _ in range(fr.BODY_LEN)]
    out, exponent = xform.engine_job(words, eq.RMW_SYMBOL_EXP, inverse=True)
    return [(int(re), int(im)) for re, im in out], exponent


def echo_buffer(window, taps):
    """Engine buffer after the window load, multiply by H and the inverse."""
    cir = [(0, 0)] * fr.BODY_LEN
    for lag, re, im in taps:
        cir[lag] = (re, im)
    cfr, cfr_exp = xform.engine_job(cir, -3)
    carriers = xform.output_location(np.arange(fr.BODY_LEN))
    h, store_shift = eq.h_store([(int(cfr[a][0]), int(cfr[a][1])) for a in carriers])
    spectrum, window_exp = xform.engine_job(window, hdrrm.WIN_EXP)
    product, product_exp = eq.rmw_mul_h([(int(re), int(im)) for re, im in spectrum], window_exp,
                                        h, cfr_exp + store_shift)
    out, exponent = xform.engine_job(product, product_exp, inverse=True)
    return [(int(re), int(im)) for re, im in out], exponent


def ring_reader(frame):
    def ring(m):
        address = (frame.hdr_base + m) % fr.RING_SIZE
        return int(frame.ring_re[address]), int(frame.ring_im[address])
    return ring


def check_window_load(h, expected):
    check_words(h.loads, expected)
    assert all(e == hdrrm.WIN_EXP for e in h.load_exps[-1:]), h.load_exps[-1:]


def check_cleaned(h, expected):
    assert len(h.windows) == len(expected), f"{len(h.windows)} window words"
    for m, (got, want) in enumerate(zip(h.windows, expected)):
        assert got == want, f"window word {m}: {got} against {want}"


async def decision_read(h, buffer, frame, frame_num, words, exponent):
    h.engine_words, h.engine_exp = words, exponent
    await h.step(HR_STEP_DEC_READ, frame, frame_num)
    buffer.read(words, exponent, frame.mode, frame_num)


@cocotb.test()
async def iteration2_pn945_long_echo(dut):
    """Both iterations at PN945 with a 0 dB echo at 302 symbols: decision
    reads of two frames, the window load with the previous tail, the data
    echo and cleaned window, then a body load whose header echo saturates
    negatively. Bit-exact with the model at every step."""
    h = HdrrmHarness(dut, seed=41, load_ready=0.6)
    await h.start()
    await h.load_header(2)
    rng = np.random.default_rng(41)
    frame = fr.Frame(2, [(0, 0.707), (302, -0.707)], NOISE_STD, seed=42)
    buffer = hdrrm.DecisionBuffer()

    words, exponent = decided_body(rng)
    await decision_read(h, buffer, frame, 6, words, exponent)
    assert not h.loads and not h.windows
    words, exponent = decided_body(rng)
    await decision_read(h, buffer, frame, 7, words, exponent)

    await h.step(HR_STEP_WIN_LOAD, frame, 7)
    window = buffer.window(2, 7)
    assert any(w != (0, 0) for w in window[:944]), "previous tail missing from the model window"
    check_window_load(h, window)

    taps = quantized_taps(frame)
    h.engine_words, h.engine_exp = echo_buffer(window, taps)
    await h.step(HR_STEP_ECHO_READ, frame, 7)
    check_cleaned(h, hdrrm.echo_read(h.engine_words, h.engine_exp, ring_reader(frame), 2))

    # Refined taps large enough that the header echo clamps at -(2^17 - 1)
    refined = [(0, 20000, -20000), (302, -20000, 20000), (450, 20000, -20000),
               (600, 20000, -20000), (811, -20000, 20000), (900, 20000, -20000)]
    echo = hdrrm.echo(refined, 2, header_bits=fr.header_bits(2))
    assert any(v == -hdrrm.ECHO_LIMIT for e in echo for v in e)
    h.send_taps(refined)
    await h.body_load(frame, frame_num=7)
    check_words(h.loads, model_body(frame, refined))
    assert all(e == -2 for e in h.load_exps[-1:])
    check_checker(dut)


@cocotb.test()
async def common_phase_turns(dut):
    """A two-iteration frame at PN420 with a 0 dB echo at 302 after a carrier
    phase step: chest offers a common phase of 62 degrees, so the first body
    load is turned back by it and the decision window forward, while the
    second body load is not turned. The header k+1 region lies a further 40
    degrees on, which every body load measures and turns back before it
    restores the tail, so the second load is cyclic within the noise.
    Bit-exact with the model at every step."""
    h = HdrrmHarness(dut, seed=47, load_ready=0.6)
    h.two_iter = 1
    h.phase = (481, 904)
    await h.start()
    await h.load_header(0)
    rng = np.random.default_rng(47)
    frame = fr.Frame(0, [(0, 0.707), (302, -0.707)], NOISE_STD, seed=48)
    turn = np.exp(1j * np.deg2rad(40.0))
    for n in range(frame.length):
        address = (frame.next_base + n) % fr.RING_SIZE
        value = complex(frame.ring_re[address], frame.ring_im[address]) * turn
        frame.ring_re[address] = int(np.clip(np.round(value.real), -2048, 2047))
        frame.ring_im[address] = int(np.clip(np.round(value.imag), -2048, 2047))
    buffer = hdrrm.DecisionBuffer()
    taps = quantized_taps(frame)
    echo = hdrrm.echo(taps, 0, header_bits=fr.header_bits(0))
    following = [(int(frame.ring_re[(frame.next_base + n) % fr.RING_SIZE]),
                  int(frame.ring_im[(frame.next_base + n) % fr.RING_SIZE]))
                 for n in range(frame.length)]
    measured = np.degrees(np.angle(complex(*hdrrm.next_phase(following, echo))))
    assert abs(measured - 40.0) < 3.0, f"header k+1 measured at {measured:.1f} degrees"

    # Frame 6 ends with its second body load, which is not turned
    words, exponent = decided_body(rng)
    await decision_read(h, buffer, frame, 6, words, exponent)
    h.send_taps(taps)
    await h.body_load(frame, frame_num=6)
    check_words(h.loads, model_body(frame, taps))

    h.send_taps(taps)
    await h.body_load(frame, frame_num=7)
    check_words(h.loads, model_body(frame, taps, phase=h.phase))

    words, exponent = decided_body(rng)
    await decision_read(h, buffer, frame, 7, words, exponent)
    await h.step(HR_STEP_WIN_LOAD, frame, 7)
    check_window_load(h, buffer.window(0, 7, h.phase))

    h.send_taps(taps)
    await h.body_load(frame, frame_num=7)
    check_words(h.loads, model_body(frame, taps))
    check_cyclic(h.loads, frame, 6 * NOISE_STD)
    check_checker(dut)


@cocotb.test()
async def iteration2_scaling_extremes(dut):
    """Full-scale engine words at exponents that saturate the decisions and
    the data echo, a right shift past the word width, and a window load with
    no tail because the frame numbers are not consecutive. PN420."""
    h = HdrrmHarness(dut, seed=43, load_ready=0.4)
    h.win_ready_p = 0.4
    await h.start()
    await h.load_header(0)
    rng = np.random.default_rng(43)
    frame = fr.Frame(0, [(0, 1.0), (17, 0.4j)], NOISE_STD, seed=44)
    buffer = hdrrm.DecisionBuffer()

    def full_scale():
        return [(int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768)))
                for _ in range(fr.BODY_LEN)]

    await decision_read(h, buffer, frame, 3, full_scale(), -10)
    await decision_read(h, buffer, frame, 4, full_scale(), 2)
    await h.step(HR_STEP_WIN_LOAD, frame, 4)
    window = buffer.window(0, 4)
    assert any(abs(v) == hdrrm.DEC_LIMIT for w in window[838:] for v in w)
    check_window_load(h, window)

    await decision_read(h, buffer, frame, 9, full_scale(), -22)
    await h.step(HR_STEP_WIN_LOAD, frame, 9)
    window = buffer.window(0, 9)
    assert all(w == (0, 0) for w in window)
    check_window_load(h, window)

    for exponent in (20, 31, -5):
        h.engine_words, h.engine_exp = full_scale(), exponent
        await h.step(HR_STEP_ECHO_READ, frame, 9)
        check_cleaned(h, hdrrm.echo_read(h.engine_words, exponent, ring_reader(frame), 0))
    check_checker(dut)


@cocotb.test()
async def iteration2_enable_cleared(dut):
    """Enable cleared during a window load and during an echo read, each with
    the consumer stalled: the word on offer stays until it is taken, the unit
    goes idle, and the following steps are bit-exact."""
    h = HdrrmHarness(dut, seed=45, load_ready=0.5)
    await h.start()
    await h.load_header(0)
    rng = np.random.default_rng(45)
    frame = fr.Frame(0, [(0, 1.0), (5, -0.3)], NOISE_STD, seed=46)
    buffer = hdrrm.DecisionBuffer()
    words, exponent = decided_body(rng)
    await decision_read(h, buffer, frame, 1, words, exponent)

    for code in (HR_STEP_WIN_LOAD, HR_STEP_ECHO_READ):
        h.step_code = code
        h.frame = frame
        h.loads, h.windows = [], []
        h.step_request = fr.ring_frame(frame.hdr_base, frame.next_base, 0, 1)
        await ClockCycles(dut.clk, 300)
        h.load_ready_p, h.win_ready_p = 0.0, 0.0
        await ClockCycles(dut.clk, 5)
        offered = int(dut.hdrrm_xf_load_valid.value) or int(dut.hdrrm_chest_win_valid.value)
        assert offered, "no word on offer when the enable falls"
        h.enable = 0
        await ClockCycles(dut.clk, 20)
        assert int(dut.hdrrm_ctrl_idle.value) == 0, "idle with a word still on offer"
        h.load_ready_p, h.win_ready_p = 0.5, 0.7
        for _ in range(200):
            await RisingEdge(dut.clk)
            if int(dut.hdrrm_ctrl_idle.value):
                break
        assert int(dut.hdrrm_ctrl_idle.value) == 1
        assert h.done_count == 1
        h.enable = 1
        await ClockCycles(dut.clk, 2)

    # The decisions were dropped with the enable, so the window has no tail
    buffer.clear()
    await decision_read(h, buffer, frame, 2, words, exponent)
    await h.step(HR_STEP_WIN_LOAD, frame, 2)
    window = buffer.window(0, 2)
    check_window_load(h, window)
    h.engine_words, h.engine_exp = echo_buffer(window, quantized_taps(frame))
    await h.step(HR_STEP_ECHO_READ, frame, 2)
    check_cleaned(h, hdrrm.echo_read(h.engine_words, h.engine_exp, ring_reader(frame), 0))
    check_checker(dut)

# ============================================================================
# test_fseq.py : frame sequencer with the three engine clients in Python
# ============================================================================

import os
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, Event, FallingEdge, First, ReadOnly, RisingEdge, Timer

sys.path.insert(0, os.path.join(os.environ.get("DLD_ROOT", "."), "dv", "model"))
from dld_model import xform  # noqa: E402

N = xform.N
CLK_NS = 2
RD_LAT = 3
READS_PER_STEP = 48

# Step codes of the shared package
CH_CORR, CH_CFR_LOAD, CH_WIN_CORR = 0, 1, 2
HR_BODY_LOAD, HR_WIN_LOAD, HR_DEC_READ, HR_ECHO_READ = 0, 1, 2, 3
EQ_H_READ, EQ_SLICE, EQ_MUL_H, EQ_MUL_W, EQ_OUTPUT = 0, 1, 2, 3, 4
OP_FWD, OP_INV, OP_RMW = 0, 1, 2

# Job lists of the unit specification: (client, step, engine job)
CORR = ("chest", CH_CORR, None)
CFR = ("chest", CH_CFR_LOAD, OP_FWD)
WIN_CORR = ("chest", CH_WIN_CORR, None)
H_READ = ("eq", EQ_H_READ, None)
BODY = ("hdrrm", HR_BODY_LOAD, OP_FWD)
WINDOW = ("hdrrm", HR_WIN_LOAD, OP_FWD)
DEC_READ = ("hdrrm", HR_DEC_READ, None)
ECHO_READ = ("hdrrm", HR_ECHO_READ, None)
SLICE = ("eq", EQ_SLICE, OP_RMW)
MUL_H = ("eq", EQ_MUL_H, OP_RMW)
MUL_W = ("eq", EQ_MUL_W, OP_RMW)
INVERSE = (None, None, OP_INV)
OUTPUT = ("eq", EQ_OUTPUT, None)

LISTS = {
    ("multi", 1): [CORR, CFR, H_READ, BODY, OUTPUT],
    ("multi", 2): [CORR, BODY, SLICE, INVERSE, DEC_READ, WINDOW, MUL_H, INVERSE, ECHO_READ,
                   WIN_CORR, CFR, H_READ, BODY, OUTPUT],
    ("single", 1): [CORR, CFR, H_READ, BODY, MUL_W, INVERSE, OUTPUT],
    ("single", 2): [CORR, BODY, MUL_W, INVERSE, SLICE, DEC_READ, WINDOW, MUL_H, INVERSE,
                    ECHO_READ, WIN_CORR, CFR, H_READ, BODY, MUL_W, INVERSE, OUTPUT],
}

READ_STEPS = {("eq", EQ_H_READ): "eq", ("hdrrm", HR_DEC_READ): "hdrrm",
              ("hdrrm", HR_ECHO_READ): "hdrrm", ("eq", EQ_OUTPUT): "fdi"}


def s16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def pack_cplx(re, im):
    return ((re & 0xFFFF) << 16) | (im & 0xFFFF)


def unpack_cplx(word):
    return s16(word >> 16), s16(word)


def cfg_rx(enable, single, two_iter):
    return (int(enable) << 21) | (int(two_iter) << 16) | (int(single) << 15)


def frame_word(low, single, two_iter):
    """Announcement with the carrier mode and iteration count in its tag
    above the 47 bits of base, next base, header mode, number and lost."""
    return (int(two_iter) << 63) | (int(single) << 62) | (low & ((1 << 47) - 1))


def modify(word):
    re, im = word
    return (s16(re // 2 + 3), s16(-(im // 2)))


def s6(value):
    value &= 0x3F
    return value - 0x40 if value & 0x20 else value


def pack_rmw(addr, word, exp, last):
    return (addr << 39) | (pack_cplx(*word) << 7) | ((exp & 0x3F) << 1) | last


# Result exponent that the eq stub gives each pass, from the buffer's exponent
PASS_EXP = {EQ_SLICE: lambda e: -12, EQ_MUL_H: lambda e: e + 9, EQ_MUL_W: lambda e: -12}
OP_NAMES = {OP_FWD: "forward", OP_INV: "inverse", OP_RMW: "read-modify-write"}


# ============================================================================
# Bench: three clients, an engine buffer model and a step log
# ============================================================================
class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.buffer = [(0, 0)] * N
        self.exp = 0
        self.log = []
        self.errors = []
        self.releases = 0
        self.release_cycles = []
        self.released = Event()
        self.logged = Event()
        self.job_cycles = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns", impl="gpi").start())
        cocotb.start_soon(self.watch_jobs())
        cocotb.start_soon(self.watch_done())
        cocotb.start_soon(self.watch_release())
        await self.reset()

    def stop_clients(self):
        for task in self.clients:
            task.cancel()

    async def reset(self, hold=None):
        """Assert reset with every input idle, then start the three clients.
        hold runs while reset is asserted."""
        dut = self.dut
        dut.rst_n.value = 0
        dut.cfg_rx.value = 0
        for name in ("fring_fseq_frame_valid", "chest_fseq_done", "hdrrm_fseq_done",
                     "eq_fseq_done", "chest_xf_load_valid", "hdrrm_xf_load_valid",
                     "hdrrm_xf_rd_en", "eq_xf_rd_en", "fdi_xf_rd_en", "eq_xf_rmw_ready",
                     "eq_xf_rmw_valid"):
            getattr(dut, name).value = 0
        for name in ("fring_fseq_frame", "chest_xf_load_data", "chest_xf_load_exp",
                     "hdrrm_xf_load_data", "hdrrm_xf_load_exp", "hdrrm_xf_rd_addr",
                     "eq_xf_rd_addr", "fdi_xf_rd_addr", "eq_xf_rmw_data"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk, 3)
        if hold is not None:
            await hold()
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.clients = [
            cocotb.start_soon(self.client("chest", dut.fseq_chest_step_valid,
                                          dut.fseq_chest_step, dut.chest_fseq_done)),
            cocotb.start_soon(self.client("hdrrm", dut.fseq_hdrrm_step_valid,
                                          dut.fseq_hdrrm_step, dut.hdrrm_fseq_done)),
            cocotb.start_soon(self.client("eq", dut.fseq_eq_step_valid, dut.fseq_eq_step,
                                          dut.eq_fseq_done)),
        ]

    @property
    def cycle(self):
        # Rising edges so far, from the time, so that no coroutine wakes at
        # every clock edge
        return int(get_sim_time("ns")) // CLK_NS + 1

    def record(self, name, code):
        self.log.append((self.cycle, name != "job", name, code))
        self.logged.set()

    async def wait_logged(self, entry):
        """Return at the falling edge after entry is logged."""
        if entry in self.ordered():
            return
        while entry not in self.ordered():
            self.logged.clear()
            await self.logged.wait()
        await FallingEdge(self.dut.clk)

    async def wait_releases(self, count, limit):
        """Return at the falling edge after the release count reaches count,
        or raise after limit cycles."""
        deadline = get_sim_time("ns") + limit * CLK_NS
        while self.releases < count:
            self.released.clear()
            watchdog = Timer(max(1, int(deadline - get_sim_time("ns"))), "ns")
            if await First(self.released.wait(), watchdog) is watchdog:
                return False
        await FallingEdge(self.dut.clk)
        return True

    async def wait_high(self, signal, limit):
        """Return at the first falling edge with signal high, within limit
        falling edges."""
        dut = self.dut
        await FallingEdge(dut.clk)
        deadline = get_sim_time("ns") + (limit - 1) * CLK_NS
        while not int(signal.value):
            watchdog = Timer(max(1, int(deadline - get_sim_time("ns")) + 1), "ns")
            if await First(RisingEdge(signal), watchdog) is watchdog:
                return False
            await FallingEdge(dut.clk)
        return True

    def ordered(self):
        """Steps and jobs in issue order; a load or read-modify-write step and
        its job share one cycle and are listed client first."""
        return [(name, code) for _, _, name, code in sorted(self.log, key=lambda e: (e[0], not e[1]))]

    def pairs(self):
        """Number of engine jobs that started in the same cycle as a client step."""
        steps = {c for c, is_client, _, _ in self.log if is_client}
        return sum(1 for c, is_client, _, _ in self.log if not is_client and c in steps)

    # job_valid, job_done, the step valids and the release are one-cycle
    # pulses with at least one low cycle between them, so the monitors below
    # wait for their rising edges instead of sampling every clock
    async def watch_jobs(self):
        dut = self.dut
        self.job_start = (OP_FWD, 0)
        while True:
            await RisingEdge(dut.u_fseq.job_valid)
            await ReadOnly()
            op = int(dut.u_fseq.job_op.value)
            self.record("job", op)
            self.job_start = (op, self.cycle)
            if op == OP_INV:
                cocotb.start_soon(self.model_inverse())

    async def watch_done(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.u_engine.job_done)
            await ReadOnly()
            op, start = self.job_start
            self.job_cycles.append((op, self.cycle - start))

    async def model_inverse(self):
        if self.buffer is not None:
            self.buffer, self.exp = xform.inverse(self.buffer, self.exp)

    async def watch_release(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.fseq_fring_release)
            await ReadOnly()
            self.releases += 1
            self.release_cycles.append(self.cycle)
            self.released.set()

    async def client(self, name, step_valid, step, done):
        dut = self.dut
        while True:
            await RisingEdge(step_valid)
            await ReadOnly()
            code = int(step.value)
            self.record(name, code)
            await FallingEdge(dut.clk)
            await ClockCycles(dut.clk, self.rng.randrange(1, 40), rising=False)
            if (name, code) in (("chest", CH_CFR_LOAD), ("hdrrm", HR_BODY_LOAD),
                                ("hdrrm", HR_WIN_LOAD)):
                await self.load(name)
            elif (name, code) in READ_STEPS:
                await self.read(READ_STEPS[(name, code)])
            elif (name, code) in (("eq", EQ_SLICE), ("eq", EQ_MUL_H), ("eq", EQ_MUL_W)):
                await self.rmw(code)
            await FallingEdge(dut.clk)
            # chest and hdrrm abandon a step without done when the enable falls
            if name != "eq" and not self.enabled():
                continue
            done.value = 1
            await FallingEdge(dut.clk)
            done.value = 0

    async def load(self, name):
        dut = self.dut
        valid = getattr(dut, f"{name}_xf_load_valid")
        ready = getattr(dut, f"xf_{name}_load_ready")
        data = getattr(dut, f"{name}_xf_load_data")
        exp = getattr(dut, f"{name}_xf_load_exp")
        words = [(self.rng.randrange(-30000, 30000), self.rng.randrange(-30000, 30000))
                 for _ in range(N)]
        load_exp = self.rng.randrange(-4, 5)
        index = 0
        while index < N:
            if not self.enabled():
                valid.value = 0
                self.buffer = None
                return
            send = self.rng.random() < 0.8
            valid.value = int(send)
            data.value = (pack_cplx(*words[index]) << 1) | int(index == N - 1)
            exp.value = load_exp & 0x3F
            await ReadOnly()
            if send and int(ready.value):
                index += 1
            await FallingEdge(dut.clk)
        valid.value = 0
        self.buffer, self.exp = xform.forward(words, load_exp)

    def enabled(self):
        return (int(self.dut.cfg_rx.value) >> 21) & 1

    async def wait_engine_idle(self):
        dut = self.dut
        while not int(dut.u_engine.engine_idle.value):
            await FallingEdge(dut.clk)

    async def read(self, reader):
        """Read through the granted port while the other two drive other addresses."""
        dut = self.dut
        await self.wait_engine_idle()
        ports = {"hdrrm": (dut.hdrrm_xf_rd_en, dut.hdrrm_xf_rd_addr),
                 "eq": (dut.eq_xf_rd_en, dut.eq_xf_rd_addr),
                 "fdi": (dut.fdi_xf_rd_en, dut.fdi_xf_rd_addr)}
        pending = []
        for cycle in range(READS_PER_STEP + RD_LAT):
            for port, (en, addr) in ports.items():
                en.value = int(cycle < READS_PER_STEP)
                addr.value = self.rng.randrange(N)
            en, addr = ports[reader]
            want = self.rng.randrange(N)
            addr.value = want
            pending.append(want if cycle < READS_PER_STEP else None)
            await ReadOnly()
            if (len(pending) > RD_LAT and pending[-RD_LAT - 1] is not None
                    and self.buffer is not None):
                got = unpack_cplx(int(dut.xf_all_rd_data.value))
                expect = self.buffer[pending[-RD_LAT - 1]]
                if got != expect:
                    self.errors.append(f"{reader} read {pending[-RD_LAT - 1]}: {got} != {expect}")
                if int(dut.xf_all_result_exp.value.to_signed()) != self.exp:
                    self.errors.append(f"{reader} exponent differs from the model")
            await FallingEdge(dut.clk)
        for en, _ in ports.values():
            en.value = 0

    async def rmw(self, code):
        """Act as eq: take every word in order, return it modified with the
        pass's result exponent, with stalls."""
        dut = self.dut
        result_exp = PASS_EXP[code](self.exp)
        pending = []
        expect_addr = 0
        returned = 0
        while returned < N:
            dut.eq_xf_rmw_ready.value = int(self.rng.random() < 0.7)
            send = bool(pending) and self.rng.random() < 0.7
            dut.eq_xf_rmw_valid.value = int(send)
            if send:
                dut.eq_xf_rmw_data.value = pending[0]
            await ReadOnly()
            if int(dut.xf_eq_rmw_valid.value) and int(dut.eq_xf_rmw_ready.value):
                word = int(dut.xf_eq_rmw_data.value)
                addr = word >> 39
                last = word & 1
                if addr != expect_addr:
                    self.errors.append(f"read-modify-write address {addr}, expected {expect_addr}")
                if self.buffer is not None and s6(word >> 1) != self.exp:
                    self.errors.append(f"read-modify-write exponent {s6(word >> 1)}, "
                                       f"expected {self.exp}")
                value = modify(unpack_cplx((word >> 7) & 0xFFFFFFFF))
                pending.append(pack_rmw(addr, value, result_exp, last))
                expect_addr += 1
            if send and int(dut.xf_eq_rmw_ready.value):
                pending.pop(0)
                returned += 1
            await FallingEdge(dut.clk)
        dut.eq_xf_rmw_valid.value = 0
        dut.eq_xf_rmw_ready.value = 0
        if self.buffer is not None:
            self.buffer = [modify(w) for w in self.buffer]
            self.exp = result_exp

    async def frame(self, single, two_iter, frame=None, announced=False, limit=400000):
        """Announce one frame, unless it was just taken, and run it to its release."""
        dut = self.dut
        frame = frame_word(self.rng.getrandbits(47) if frame is None else frame, single, two_iter)
        self.log = []
        releases = self.releases
        if not announced:
            await FallingEdge(dut.clk)
            # The bus holds the other mode, which the lists must not follow
            dut.cfg_rx.value = cfg_rx(True, not single, not two_iter)
            dut.fring_fseq_frame.value = frame
            dut.fring_fseq_frame_valid.value = 1
            while True:
                await ReadOnly()
                accepted = int(dut.fseq_fring_frame_ready.value)
                await FallingEdge(dut.clk)
                if accepted:
                    break
        dut.fring_fseq_frame_valid.value = 0
        start = self.cycle
        await ReadOnly()
        assert int(dut.fseq_all_frame.value) == frame
        if not await self.wait_releases(releases + 1, limit):
            raise AssertionError("frame not released within the cycle watchdog")
        self.frame_cycles = self.cycle - start
        await ClockCycles(dut.clk, 4, rising=False)
        assert self.releases == releases + 1
        await ReadOnly()
        assert int(dut.xform_ctrl_idle.value) == 1
        return self.ordered()


def checker_failures(dut):
    return (int(dut.u_xform_checker.fail_count.value)
            + int(dut.u_engine.u_engine_checker.fail_count.value)
            + int(dut.u_engine.u_pass.u_pass_checker.fail_count.value))


def expected_log(entries):
    log = []
    for client, step, job in entries:
        if client is not None:
            log.append((client, step))
        if job is not None:
            log.append(("job", job))
    return log


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def job_lists(dut):
    """Every carrier mode and iteration count runs its list in order."""
    bench = Bench(dut, 21)
    await bench.start()
    for (carrier, iterations), entries in LISTS.items():
        bench.job_cycles = []
        log = await bench.frame(carrier == "single", iterations == 2)
        dut._log.info("%s carrier, %d iteration(s): %d steps and jobs, %d cycles from "
                      "announcement to release", carrier, iterations, len(log),
                      bench.frame_cycles)
        for number, (op, cycles) in enumerate(bench.job_cycles):
            dut._log.info("  engine job %d, %s: %d cycles from job start to done",
                          number + 1, OP_NAMES[op], cycles)
        assert len(bench.job_cycles) == sum(1 for _, _, job in entries if job is not None)
        assert log == expected_log(entries), f"{carrier} {iterations}: {log}"
        paired = sum(1 for client, _, job in entries if client is not None and job is not None)
        assert bench.pairs() == paired, "a load or read-modify-write job did not start with its step"
        assert not bench.errors, bench.errors[:5]
    assert checker_failures(dut) == 0, "bound checker assertion failed"


@cocotb.test()
async def enable_cleared(dut):
    """A cleared enable lets the open step finish or be abandoned, runs no new
    step, releases the frame and goes idle. Cleared during a chest step, a body
    load, a read-modify-write pass and an inverse job."""
    bench = Bench(dut, 22)
    await bench.start()
    full = expected_log(LISTS[("multi", 2)])
    cases = ((("chest", CH_CORR), 5), (("hdrrm", HR_BODY_LOAD), 500),
             (("eq", EQ_SLICE), 1000), (("job", OP_INV), 3000))
    for number, (trigger, delay) in enumerate(cases):
        releases = bench.releases
        bench.log = []
        await FallingEdge(dut.clk)
        dut.cfg_rx.value = cfg_rx(True, False, True)
        dut.fring_fseq_frame.value = frame_word(number, False, True)
        dut.fring_fseq_frame_valid.value = 1
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.fring_fseq_frame_valid.value = 0
        await bench.wait_logged(trigger)
        await ClockCycles(dut.clk, delay, rising=False)
        assert int(dut.xform_ctrl_idle.value) == 0
        dut.cfg_rx.value = cfg_rx(False, False, True)
        cleared = bench.ordered()
        if not await bench.wait_high(dut.xform_ctrl_idle, 60000):
            raise AssertionError(f"no idle within the cycle watchdog after {trigger}")
        await ClockCycles(dut.clk, 50, rising=False)
        log = bench.ordered()
        dut._log.info("enable cleared after %s: %d steps and jobs", trigger, len(log))
        assert log == cleared, f"new step after enable cleared: {log}"
        assert log == full[:len(log)], log
        assert bench.releases == releases + 1
        assert int(dut.xform_ctrl_idle.value) == 1

    # No new frame is taken while disabled, and the held one runs once enabled
    await FallingEdge(dut.clk)
    dut.fring_fseq_frame.value = 0x1234
    dut.fring_fseq_frame_valid.value = 1
    for _ in range(50):
        await ReadOnly()
        assert int(dut.fseq_fring_frame_ready.value) == 0
        assert int(dut.xform_ctrl_idle.value) == 1
        await FallingEdge(dut.clk)
    log = await bench.frame(False, False, frame=0x1234)
    assert log == expected_log(LISTS[("multi", 1)])
    assert not bench.errors, bench.errors[:5]
    assert checker_failures(dut) == 0, "bound checker assertion failed"


@cocotb.test()
async def reset_mid_frame(dut):
    """Reset during a read-modify-write pass. A frame offered through reset is
    taken at the second clock edge after release and runs correctly."""
    bench = Bench(dut, 23)
    await bench.start()
    running = cocotb.start_soon(bench.frame(False, True))
    await bench.wait_logged(("eq", EQ_SLICE))
    await ClockCycles(dut.clk, 2000, rising=False)
    assert int(dut.xform_ctrl_idle.value) == 0
    running.cancel()
    bench.stop_clients()

    async def during_reset():
        # Frame offered and enable high while reset is asserted
        dut.cfg_rx.value = cfg_rx(True, False, False)
        dut.fring_fseq_frame.value = 0x777
        dut.fring_fseq_frame_valid.value = 1
        for _ in range(3):
            await ReadOnly()
            for name in ("fseq_fring_frame_ready", "xf_chest_load_ready",
                         "xf_hdrrm_load_ready", "xf_eq_rmw_ready", "xf_eq_rmw_valid",
                         "fseq_chest_step_valid", "fseq_hdrrm_step_valid",
                         "fseq_eq_step_valid", "fseq_fring_release"):
                assert int(getattr(dut, name).value) == 0, name
            await FallingEdge(dut.clk)

    await bench.reset(hold=during_reset)
    await ReadOnly()
    assert int(dut.fseq_fring_frame_ready.value) == 0
    await FallingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.fseq_fring_frame_ready.value) == 1, "frame not taken after reset"
    await FallingEdge(dut.clk)
    log = await bench.frame(False, False, frame=0x777, announced=True)
    assert log[:1] == [("chest", CH_CORR)]
    assert log == expected_log(LISTS[("multi", 1)]), log
    assert not bench.errors, bench.errors[:5]
    assert checker_failures(dut) == 0, "bound checker assertion failed"


@cocotb.test()
async def readout_overlap(dut):
    """A second frame offered throughout is taken when the first one's readout
    is issued. Its ring correlation runs beside the readout, which keeps the
    fdi grant and reads the first frame's result. Its first engine job waits
    for the readout's done, and the two releases come in frame order."""
    bench = Bench(dut, 24)
    await bench.start()
    for carrier, iterations in (("multi", 1), ("multi", 2), ("single", 2)):
        bench.log = []
        releases = bench.releases
        single, two_iter = carrier == "single", iterations == 2
        first = frame_word(bench.rng.getrandbits(47), single, two_iter)
        second = frame_word(bench.rng.getrandbits(47), single, two_iter)
        await FallingEdge(dut.clk)
        dut.cfg_rx.value = cfg_rx(True, not single, not two_iter)
        dut.fring_fseq_frame.value = first
        dut.fring_fseq_frame_valid.value = 1
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.fring_fseq_frame.value = second

        # The second frame is taken once the readout of the first is issued.
        # Ready is sampled after every falling edge, waiting on its rising
        # edge while it is low.
        watchdog = Timer(400000 * CLK_NS, "ns")
        while True:
            await ReadOnly()
            if int(dut.fseq_fring_frame_ready.value):
                issued = ("eq", EQ_OUTPUT) in bench.ordered()
                await FallingEdge(dut.clk)
                break
            if await First(RisingEdge(dut.fseq_fring_frame_ready), watchdog) is watchdog:
                raise AssertionError("second frame never taken")
            await FallingEdge(dut.clk)
        dut.fring_fseq_frame_valid.value = 0
        assert issued, "second frame taken before the readout was issued"
        assert bench.releases == releases, "first frame released before the second was taken"
        await ReadOnly()
        assert int(dut.fseq_all_frame.value) == second

        if not await bench.wait_releases(releases + 2, 400000):
            raise AssertionError("both frames not released within the cycle watchdog")
        await ClockCycles(dut.clk, 4, rising=False)
        first_release, second_release = bench.release_cycles[-2:]
        entries = LISTS[(carrier, iterations)]
        log = bench.ordered()
        assert log == expected_log(entries) * 2, f"{carrier} {iterations}: {log}"

        # Steps of the second frame against the first frame's release
        steps = sorted(bench.log, key=lambda e: (e[0], not e[1]))
        second_steps = steps[len(expected_log(entries)):]
        corr_cycle = second_steps[0][0]
        next_cycle = second_steps[1][0]
        dut._log.info("%s carrier, %d iteration(s): correlation of the second frame %d "
                      "cycles before the first frame's release", carrier, iterations,
                      first_release - corr_cycle)
        assert second_steps[0][2:] == ("chest", CH_CORR)
        assert corr_cycle < first_release, "no correlation beside the readout"
        assert next_cycle > first_release, "engine step before the readout finished"
        assert second_release > first_release
        await ReadOnly()
        assert int(dut.xform_ctrl_idle.value) == 1
    assert not bench.errors, bench.errors[:5]
    assert checker_failures(dut) == 0, "bound checker assertion failed"

# ============================================================================
# test_xform.py : transform engine against numpy.fft and the fixed-point model
# ============================================================================

import os
import random
import sys

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, with_timeout
from cocotb.utils import get_sim_time

sys.path.insert(0, os.path.join(os.environ.get("DLD_ROOT", "."), "dv", "model"))
from dld_model import xform  # noqa: E402

N = xform.N
OP_FWD, OP_INV, OP_RMW, OP_LOAD = 0, 1, 2, 3
CYCLE_TARGET = 25000
SQNR_TARGET = 50.0
RD_LAT = 3


# ============================================================================
# Field packing
# ============================================================================
def s16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def s6(value):
    value &= 0x3F
    return value - 0x40 if value & 0x20 else value


def pack_cplx(re, im):
    return ((re & 0xFFFF) << 16) | (im & 0xFFFF)


def unpack_cplx(word):
    return s16(word >> 16), s16(word)


def pack_rmw(addr, re, im, exp, last):
    return (addr << 39) | (pack_cplx(re, im) << 7) | ((exp & 0x3F) << 1) | last


def unpack_rmw(word):
    """(addr, (re, im), exp, last) of a dld_xf_rmw_t."""
    return word >> 39, unpack_cplx((word >> 7) & 0xFFFFFFFF), s6((word >> 1) & 0x3F), word & 1


# ============================================================================
# Bench
# ============================================================================
class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.clock_start = 0

    async def start(self):
        self.clock_start = get_sim_time("ns")
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns", impl="gpi").start())
        await self.reset()

    @property
    def cycle(self):
        """Rising edges since the clock started, from the simulation time,
        so that no coroutine wakes at every edge to count them."""
        return int(get_sim_time("ns") - self.clock_start) // 2

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("job_valid", "load_valid", "rd_en", "rmw_out_ready", "rmw_in_valid"):
            getattr(dut, name).value = 0
        dut.job_op.value = 0
        dut.job_load.value = 0
        dut.load_abort.value = 0
        dut.load_data.value = 0
        dut.load_exp.value = 0
        dut.rd_addr.value = 0
        dut.rmw_in_data.value = 0
        await ClockCycles(dut.clk, cycles)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    async def start_job(self, op, load, exp=0):
        dut = self.dut
        await FallingEdge(dut.clk)
        assert int(dut.engine_idle.value) == 1
        dut.job_op.value = op
        dut.job_load.value = int(load)
        dut.job_valid.value = 1
        await FallingEdge(dut.clk)
        dut.job_valid.value = 0

    async def load(self, words, exp=0, gaps=0.0):
        """Stream 3,780 words; return the cycle of the last transfer."""
        dut = self.dut
        index = 0
        while index < len(words):
            await FallingEdge(dut.clk)
            valid = self.rng.random() >= gaps
            dut.load_valid.value = int(valid)
            re, im = words[index]
            dut.load_data.value = (pack_cplx(re, im) << 1) | int(index == len(words) - 1)
            dut.load_exp.value = exp & 0x3F
            await ReadOnly()
            if valid and int(dut.load_ready.value):
                index += 1
        last = self.cycle
        await FallingEdge(dut.clk)
        dut.load_valid.value = 0
        return last

    async def wait_done(self, limit=60000):
        dut = self.dut

        # Sleep until the done pulse instead of sampling every edge
        if not int(dut.job_done.value):
            try:
                await with_timeout(RisingEdge(dut.job_done), 2 * limit, "ns")
            except cocotb.triggers.SimTimeoutError:
                raise AssertionError("job did not finish within the cycle watchdog") from None
            await ReadOnly()
            return self.cycle
        for _ in range(limit):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.job_done.value):
                return self.cycle
        raise AssertionError("job did not finish within the cycle watchdog")

    async def readout(self):
        """Read all locations through the read port; return words and cycles."""
        dut = self.dut
        result = [None] * N
        issued = []
        first = self.cycle
        addr = 0
        while len(issued) < N or any(t is not None for t in issued[-RD_LAT:]):
            await FallingEdge(dut.clk)
            if addr < N:
                dut.rd_en.value = 1
                dut.rd_addr.value = addr
                issued.append(addr)
                addr += 1
            else:
                dut.rd_en.value = 0
                issued.append(None)
            await ReadOnly()
            if len(issued) > RD_LAT and issued[-RD_LAT - 1] is not None:
                result[issued[-RD_LAT - 1]] = unpack_cplx(int(dut.rd_data.value))
        await FallingEdge(dut.clk)
        dut.rd_en.value = 0
        return result, self.cycle - first

    async def transform(self, words, op, exp=0, gaps=0.0):
        await self.start_job(op, True, exp)
        loaded = await self.load(words, exp, gaps)
        done = await self.wait_done()
        data, read_cycles = await self.readout()
        result_exp = s6(int(self.dut.result_exp.value))
        return data, result_exp, done - loaded, read_cycles


def checker_failures(dut):
    return (int(dut.u_engine_checker.fail_count.value)
            + int(dut.u_pass.u_pass_checker.fail_count.value))


def full_scale(rng):
    return [(rng.randrange(-32768, 32768), rng.randrange(-32768, 32768)) for _ in range(N)]


def as_complex(words):
    return np.array([complex(re, im) for re, im in words])


def check_forward(words, data, exp, in_exp=0):
    ref_words, ref_exp = xform.forward(words, in_exp)
    assert exp == ref_exp, f"block exponent {exp}, model {ref_exp}"
    mismatches = sum(1 for a, b in zip(data, ref_words) if a != b)
    assert mismatches == 0, f"{mismatches} words differ from the fixed-point model"
    spectrum = xform.to_complex(data, exp)[xform.output_location(np.arange(N))]
    return xform.sqnr_db(np.fft.fft(as_complex(words)) * 2.0 ** in_exp, spectrum)


# ============================================================================
# Tests
# ============================================================================
# Simulated-time watchdog per test, about ten times the longest test
WATCHDOG_MS = 4


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def forward_full_scale(dut):
    """Full-scale random input: bit-exact, SQNR and cycle target."""
    bench = Bench(dut, 11)
    await bench.start()
    words = full_scale(bench.rng)
    data, exp, cycles, read_cycles = await bench.transform(words, OP_FWD, exp=0)
    sqnr = check_forward(words, data, exp)
    dut._log.info("forward: exponent %d, SQNR %.2f dB, %d cycles loaded to readable, "
                  "%d readout", exp, sqnr, cycles, read_cycles)
    dut._log.info("forward whole job: %d cycles", N + cycles + read_cycles)
    assert sqnr >= SQNR_TARGET
    assert cycles <= CYCLE_TARGET
    assert checker_failures(dut) == 0, "bound checker assertion failed"


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def forward_directed(dut):
    """Impulses and single tones, with load gaps and a nonzero load exponent."""
    bench = Bench(dut, 12)
    await bench.start()
    n = np.arange(N)
    vectors = []
    impulse = [(0, 0)] * N
    impulse[0] = (32767, 0)
    vectors.append(("impulse at 0", impulse))
    shifted = [(0, 0)] * N
    shifted[1234] = (-20000, 15000)
    vectors.append(("impulse at 1234", shifted))
    taps = [(0, 0)] * N
    for position, amplitude in ((0, 20000), (100, -9000), (945, 5000), (2000, 3000)):
        taps[position] = (amplitude, amplitude // 2)
    vectors.append(("four taps", taps))
    for bin_index in (1, 63, 1890, 3779):
        tone = 30000 * np.exp(2j * np.pi * bin_index * n / N)
        vectors.append((f"tone {bin_index}",
                        [(int(round(v.real)), int(round(v.imag))) for v in tone]))
    low = []
    for name, words in vectors:
        data, exp, cycles, _ = await bench.transform(words, OP_FWD, exp=-3, gaps=0.2)
        sqnr = check_forward(words, data, exp, in_exp=-3)
        dut._log.info("%s: exponent %d, SQNR %.2f dB, %d cycles", name, exp, sqnr, cycles)
        assert cycles <= CYCLE_TARGET
        if sqnr < SQNR_TARGET:
            low.append(f"{name} {sqnr:.2f} dB")
    assert not low, "SQNR below target: " + ", ".join(low)
    assert checker_failures(dut) == 0, "bound checker assertion failed"


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def inverse_and_round_trip(dut):
    """Inverse alone against numpy.fft.ifft, then forward followed by inverse."""
    bench = Bench(dut, 13)
    await bench.start()
    order = xform.output_location(np.arange(N))

    # Inverse of a full-scale spectrum given in forward output order
    spectrum = full_scale(bench.rng)
    data, exp, cycles, _ = await bench.transform(spectrum, OP_INV)
    ref_words, ref_exp = xform.inverse(spectrum, 0)
    assert exp == ref_exp
    assert data == ref_words, "inverse differs from the fixed-point model"
    bins = np.empty(N, dtype=complex)
    bins[np.arange(N)] = as_complex(spectrum)[order]
    sqnr = xform.sqnr_db(np.fft.ifft(bins) * N, xform.to_complex(data, exp))
    dut._log.info("inverse: exponent %d, SQNR %.2f dB, %d cycles", exp, sqnr, cycles)
    assert sqnr >= SQNR_TARGET
    assert cycles <= CYCLE_TARGET

    # Forward then inverse without reloading returns N times the input
    words = full_scale(bench.rng)
    await bench.start_job(OP_FWD, True)
    await bench.load(words)
    await bench.wait_done()
    await bench.start_job(OP_INV, False)
    start = bench.cycle
    await bench.wait_done()
    cycles = bench.cycle - start
    data, _ = await bench.readout()
    exp = s6(int(dut.result_exp.value))
    sqnr = xform.sqnr_db(as_complex(words) * N, xform.to_complex(data, exp))
    dut._log.info("round trip: exponent %d, SQNR %.2f dB, inverse %d cycles", exp, sqnr, cycles)
    assert sqnr >= SQNR_TARGET
    assert cycles <= CYCLE_TARGET
    assert checker_failures(dut) == 0, "bound checker assertion failed"


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def inverse_directed(dut):
    """Inverse of a single bin, of a flat spectrum and of two bins."""
    bench = Bench(dut, 16)
    await bench.start()
    order = xform.output_location(np.arange(N))
    vectors = []
    for name, bins in (("bin 0", {0: (30000, 0)}),
                       ("bin 1234", {1234: (-20000, 15000)}),
                       ("bins 5 and 3000", {5: (25000, -5000), 3000: (-12000, 9000)})):
        spectrum = [(0, 0)] * N
        for k, value in bins.items():
            spectrum[order[k]] = value
        vectors.append((name, spectrum))
    vectors.append(("flat", [(20000, -20000)] * N))
    low = []
    for name, spectrum in vectors:
        data, exp, cycles, _ = await bench.transform(spectrum, OP_INV, exp=2, gaps=0.1)
        ref_words, ref_exp = xform.inverse(spectrum, 2)
        assert exp == ref_exp, f"{name}: exponent {exp}, model {ref_exp}"
        assert data == ref_words, f"{name}: differs from the fixed-point model"
        bins = as_complex(spectrum)[order] * 4.0
        sqnr = xform.sqnr_db(np.fft.ifft(bins) * N, xform.to_complex(data, exp))
        dut._log.info("inverse %s: exponent %d, SQNR %.2f dB, %d cycles", name, exp, sqnr, cycles)
        assert cycles <= CYCLE_TARGET
        if sqnr < SQNR_TARGET:
            low.append(f"{name} {sqnr:.2f} dB")
    assert not low, "SQNR below target: " + ", ".join(low)
    assert checker_failures(dut) == 0, "bound checker assertion failed"


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def rmw_with_backpressure(dut):
    """Read-modify-write pass: every word out in order with the buffer's
    exponent, results written in place, the exponent of the last returned
    word taken as the result exponent (DR-05)."""
    bench = Bench(dut, 14)
    await bench.start()
    words = full_scale(bench.rng)
    await bench.start_job(OP_LOAD, True, exp=4)
    await bench.load(words, exp=4)
    await bench.wait_done()
    assert s6(int(dut.result_exp.value)) == 4

    def modify(re, im):
        return (s16(im // 2 - 7), s16(re // 3 + 5))

    async def rmw_pass(out_prob, in_prob, in_exp, last_exp):
        """Runs one pass and returns its cycle count. Words other than the
        last are returned with in_exp."""
        await bench.start_job(OP_RMW, False)
        start = bench.cycle
        pending = []
        received = 0
        returned = 0
        while returned < N:
            await FallingEdge(dut.clk)
            dut.rmw_out_ready.value = int(bench.rng.random() < out_prob)
            send = bool(pending) and bench.rng.random() < in_prob
            dut.rmw_in_valid.value = int(send)
            if send:
                dut.rmw_in_data.value = pending[0]
            await ReadOnly()
            if int(dut.rmw_out_valid.value) and int(dut.rmw_out_ready.value):
                addr, (re, im), exp, last = unpack_rmw(int(dut.rmw_out_data.value))
                assert addr == received, f"address {addr}, expected {received}"
                assert (re, im) == expect[addr]
                assert exp == buffer_exp, f"outgoing exponent {exp}, expected {buffer_exp}"
                assert last == int(addr == N - 1)
                word_exp = last_exp if last else in_exp
                pending.append(pack_rmw(addr, *modify(re, im), word_exp, last))
                received += 1
            if send and int(dut.rmw_in_ready.value):
                pending.pop(0)
                returned += 1
        await FallingEdge(dut.clk)
        dut.rmw_in_valid.value = 0
        dut.rmw_out_ready.value = 0
        await bench.wait_done(limit=100)
        return bench.cycle - start

    expect = list(words)
    buffer_exp = 4
    cycles = await rmw_pass(0.6, 0.7, 7, -12)
    dut._log.info("read-modify-write pass with backpressure: %d cycles", cycles)
    assert s6(int(dut.result_exp.value)) == -12
    data, _ = await bench.readout()
    expect = [modify(re, im) for re, im in expect]
    assert data == expect

    # A second pass with eq never stalling, for the pass time
    buffer_exp = -12
    cycles = await rmw_pass(1.0, 1.0, -12, 9)
    dut._log.info("read-modify-write pass without stalls: %d cycles", cycles)
    assert s6(int(dut.result_exp.value)) == 9
    data, _ = await bench.readout()
    expect = [modify(re, im) for re, im in expect]
    assert data == expect
    assert checker_failures(dut) == 0, "bound checker assertion failed"


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def reset_mid_job(dut):
    """Reset in the middle of a transform, then a correct transform."""
    bench = Bench(dut, 15)
    await bench.start()
    words = full_scale(bench.rng)
    await bench.start_job(OP_FWD, True)
    await bench.load(words)
    await ClockCycles(dut.clk, 9000)
    assert int(dut.engine_idle.value) == 0
    await bench.reset()
    await ReadOnly()
    assert int(dut.engine_idle.value) == 1
    assert int(dut.load_ready.value) == 0
    assert int(dut.rmw_out_valid.value) == 0
    assert int(dut.rmw_in_ready.value) == 0
    words = full_scale(bench.rng)
    data, exp, cycles, _ = await bench.transform(words, OP_FWD)
    sqnr = check_forward(words, data, exp)
    assert sqnr >= SQNR_TARGET
    assert checker_failures(dut) == 0, "bound checker assertion failed"


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def short_load(dut):
    """A last flag before the 3,780th word ends the load; the rest of the
    buffer keeps its contents."""
    bench = Bench(dut, 17)
    await bench.start()
    first = full_scale(bench.rng)
    await bench.start_job(OP_LOAD, True, exp=1)
    await bench.load(first, exp=1)
    await bench.wait_done()
    head = full_scale(bench.rng)[:100]
    await bench.start_job(OP_LOAD, True, exp=-2)
    await bench.load(head, exp=-2)
    await bench.wait_done(limit=100)
    assert s6(int(dut.result_exp.value)) == -2
    data, _ = await bench.readout()
    assert data == head + first[100:]
    assert checker_failures(dut) == 0, "bound checker assertion failed"

# ============================================================================
# test_fifo.py : synchronous FIFO against a Python queue
# ============================================================================

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge


async def reset(dut):
    dut.rst_n.value = 0
    dut.clear.value = 0
    dut.in_valid.value = 0
    dut.out_ready.value = 0
    dut.in_data.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


@cocotb.test()
async def random_traffic(dut):
    """Random push and pop with both sides stalling; order and count hold."""
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns", impl="gpi").start())
    await reset(dut)
    rng = random.Random(7)
    model = collections.deque()
    sent = received = 0
    depth = int(dut.DEPTH.value)
    while received < 500:
        dut.in_valid.value = in_v = rng.random() < 0.6 and sent < 500
        dut.in_data.value = sent & 0xFF
        dut.out_ready.value = out_r = rng.random() < 0.5
        await ReadOnly()
        assert int(dut.count.value) == len(model)
        in_ready = int(dut.in_ready.value)
        out_valid = int(dut.out_valid.value)
        assert in_ready == (len(model) < depth)
        assert out_valid == (len(model) > 0)
        if out_valid and out_r:
            assert int(dut.out_data.value) == model.popleft()
            received += 1
        if in_v and in_ready:
            model.append(sent & 0xFF)
            sent += 1
        await RisingEdge(dut.clk)

# ============================================================================
# test_ldpc_budget.py : LDPC real-time budget tests
# ============================================================================

import numpy as np

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, Edge, First, ReadOnly, RisingEdge

from test_ldpc import (CODES, FRAME_CYCLES, PERIOD_PS, WATCHDOG_MS, checked, make_word,
                       setup)
from dld_model import ldpc as team_model
from dld_model.ldpc_code import LdpcCode

ST_IDLE, ST_LOAD, ST_RUN = 0, 1, 2
RESET_BUDGET = 104


def pack_cfg(max_iters, offset, rt_abort, rt_budget):
    return rt_budget << 9 | max_iters << 3 | offset << 1 | int(rt_abort)


class Timeline:
    """Cycles that rule 3 of the stop rule depends on, taken from the
    controller and the input stage: the cycle in which each word is taken,
    its iteration decisions, and the cycle in which the last beat of each
    word was accepted, one cycle before the input stage places it."""

    def __init__(self, dut):
        self.dut = dut
        self.taken = []
        self.ends = []
        self.complete = []

    async def run(self):
        # Woken by the signals it records, and at every edge only while an
        # iteration end or a word end is raised, it counts cycles from the
        # simulated time since it started.
        dut = self.dut
        ctrl, aligner = dut.u_ctrl, dut.u_input
        origin = round(get_sim_time("ps"))
        clock_edge = RisingEdge(dut.clk)
        last_state = ST_IDLE
        await clock_edge
        while True:
            await ReadOnly()
            cycle = (round(get_sim_time("ps")) - origin) // PERIOD_PS
            state = int(ctrl.state.value)
            iter_end = int(ctrl.iter_end.value)
            cw_done = int(aligner.cw_done.value)
            if last_state == ST_IDLE and state == ST_LOAD:
                self.taken.append(cycle - 1)
                self.ends.append([])
            if state == ST_RUN and iter_end:
                self.ends[-1].append(cycle)
            if int(aligner.beat_used.value) and cw_done:
                self.complete.append(cycle - 1)
            last_state = state
            if iter_end or cw_done:
                await clock_edge
            else:
                await First(Edge(ctrl.state), RisingEdge(ctrl.iter_end),
                            RisingEdge(aligner.cw_done))

    def stop_rule(self, index, budget):
        following = self.complete[index + 1] if index + 1 < len(self.complete) else None
        return team_model.realtime_stop(budget, self.taken[index], self.ends[index], following)


def config(dut, max_iters, rt_abort, rt_budget, offset=1):
    dut.cfg_ldpc.value = pack_cfg(max_iters, offset, rt_abort, rt_budget)


def check_against_rule(tb, timeline, index, code, llr, max_iters, budget):
    """The word matches the model stopped by the same rule on the same
    cycles, and the rt_abort event is given exactly when rule 3 stopped it."""
    got, done = tb.words[index], tb.done[index]
    assert len(timeline.ends[index]) == got["iters"], index
    model = team_model.decode_traced(code, llr, max_iters, 1,
                                     stop_after=timeline.stop_rule(index, budget))
    assert got["iters"] == model.iters, (index, got["iters"], model.iters)
    assert got["converged"] == int(model.converged), index
    bits = np.array(got["bits"], dtype=np.uint8)
    assert np.array_equal(bits, model.bits), f"word {index}: bits differ from the model"
    aborted = not model.converged and model.iters < max_iters
    assert done["rt_abort"] == int(aborted), (index, done["rt_abort"])
    return model


# ============================================================================
# Tests
# ============================================================================
@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@checked
async def rt_budget_holds_word(dut):
    """A failing word runs on while the next word waits complete, until more
    than RT_BUDGET x 1,024 cycles have passed since it was taken. When the
    budget runs out first, it stops at the first decision after the next word
    is complete. A budget of 0 stops at the first decision after that."""
    tb = await setup(dut)
    timeline = Timeline(dut)
    cocotb.start_soon(timeline.run())
    rng = np.random.default_rng(31)
    code = CODES[2]
    budget = 8
    cases = [(budget, 0), (budget, 20_000), (0, 0)]
    sent = []
    for rt_budget, delay in cases:
        config(dut, 40, True, rt_budget)
        failing = make_word(2, rng, -1.0)[1]
        clean = make_word(2, rng, 4.0)[1]
        await tb.send(failing, 2)
        await ClockCycles(dut.clk, delay + 1)
        await tb.send(clean, 2)
        await tb.wait_words(len(tb.words) + 2, 400_000)
        sent += [(failing, rt_budget), (clean, rt_budget)]

    for index, (llr, rt_budget) in enumerate(sent):
        check_against_rule(tb, timeline, index, code, llr, 40, rt_budget)
    for index in (0, 2, 4):
        decision = timeline.ends[index][tb.words[index]["iters"] - 1]
        ready = timeline.complete[index + 1] + 2
        held = decision - timeline.taken[index]
        dut._log.info("word %d: budget %d, stopped after %d iterations, %d cycles after "
                      "it was taken and %d after the next word was complete", index,
                      sent[index][1], tb.words[index]["iters"], held, decision - ready)
        assert tb.done[index]["rt_abort"] == 1
        assert held > sent[index][1] * 1024 and decision >= ready
    assert tb.words[0]["iters"] > tb.words[4]["iters"]
    assert tb.rt_events == 3


@cocotb.test(timeout_time=2 * WATCHDOG_MS, timeout_unit="ms")
@checked
async def rt_budget_reset_frame(dut):
    """At the reset budget and a limit of 63 on the 11 x 40 table, three
    failing words that arrive together each stop on the budget, and the three
    decisions fall within the 336,000 cycles of a PN420 frame."""
    dense = LdpcCode(2, dense=True)
    tb = await setup(dut, codes=[dense])
    timeline = Timeline(dut)
    cocotb.start_soon(timeline.run())
    rng = np.random.default_rng(32)
    config(dut, 63, True, RESET_BUDGET)
    first = tb.cycle
    sent = [rng.integers(-31, 32, 7488) for _ in range(3)]
    sent.append(make_word(2, rng, code=dense)[1])
    for llr in sent:
        await tb.send(llr, 2)
    await tb.wait_words(4, 1_000_000)

    for index, llr in enumerate(sent):
        check_against_rule(tb, timeline, index, dense, llr, 63, RESET_BUDGET)
    iters = [word["iters"] for word in tb.words]
    total = tb.done[2]["cycle"] - first
    dut._log.info("reset budget: iterations %s, three words in %d cycles", iters, total)
    for index in range(3):
        assert tb.done[index]["rt_abort"] == 1 and iters[index] < 63
    assert tb.words[3]["converged"] == 1
    assert total <= FRAME_CYCLES, total

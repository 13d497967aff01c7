# ============================================================================
# chest_harness.py : cycle driver for the channel estimator testbench
# ============================================================================

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, ReadOnly, RisingEdge, SimTimeoutError, with_timeout

import dtmb_frame as fr


class ChestHarness:
    """Drives the ring read port, the tap sink and the engine load sink."""

    def __init__(self, dut, seed=1, ring_ready=0.7, tap_ready=0.6, load_ready=0.6):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ring_ready_p = ring_ready
        self.tap_ready_p = tap_ready
        self.load_ready_p = load_ready
        self.ring_re = None
        self.ring_im = None
        self.pending = collections.deque()
        self.cycle = 0
        self.last_due = 0
        self.taps = []
        self.tap_lists = []
        self.loads = []
        self.done_count = 0
        self.done_seen = Event()
        self.step_resumed = Event()
        self.step_waiting = False
        self.overflow_count = 0
        self.enable = 1
        self.step_request = None
        self.tbl_queue = collections.deque()
        self.cfg = (64, 2, 1)
        self.win_queue = collections.deque()
        self.two_iter = 0

    async def start(self):
        dut = self.dut
        # The first rising edge comes half a period after reset is asserted,
        # because the bound checker would otherwise sample the random state
        # before reset at an edge of time zero
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns", impl="gpi").start(start_high=False))
        dut.cfg_rx.value = fr.cfg_rx(1)
        dut.cfg_chest.value = (64 << 5) | (2 << 1) | 1
        dut.tbl_req.value = 0
        dut.fseq_chest_step_valid.value = 0
        dut.fseq_chest_step.value = 0
        dut.fseq_chest_frame.value = 0
        dut.fring_chest_rd_ready.value = 0
        dut.fring_chest_rd_data_valid.value = 0
        dut.fring_chest_rd_data.value = 0
        dut.hdrrm_chest_tap_ready.value = 0
        dut.hdrrm_chest_win_valid.value = 0
        dut.hdrrm_chest_win_data.value = 0
        dut.xf_chest_load_ready.value = 0
        self.win_offered = None
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())

    def set_cfg(self, thresh_factor=64, iir_shift=2, track_enable=1):
        self.cfg = (thresh_factor, iir_shift, track_enable)
        self.dut.cfg_chest.value = (thresh_factor << 5) | (iir_shift << 1) | track_enable

    def load_ring(self, frame):
        self.ring_re = frame.ring_re
        self.ring_im = frame.ring_im

    async def run(self):
        dut = self.dut
        clk = dut.clk
        rst_n = dut.rst_n
        ring_rd_valid = dut.chest_fring_rd_valid
        ring_rd_addr = dut.chest_fring_rd_addr
        tap_valid = dut.chest_hdrrm_tap_valid
        tap_data = dut.chest_hdrrm_tap
        load_valid = dut.chest_xf_load_valid
        load_data = dut.chest_xf_load_data
        win_ready = dut.chest_hdrrm_win_ready
        fseq_done = dut.chest_fseq_done
        ctrl_evt = dut.chest_ctrl_evt

        # Inputs are written only when their value changes, because every
        # write costs a call into the simulator and most hold for many cycles
        inputs = {name: getattr(dut, name) for name in (
            "fring_chest_rd_ready", "hdrrm_chest_tap_ready", "xf_chest_load_ready", "cfg_rx",
            "fring_chest_rd_data_valid", "fring_chest_rd_data", "hdrrm_chest_win_valid",
            "hdrrm_chest_win_data", "tbl_req", "fseq_chest_step_valid", "fseq_chest_step",
            "fseq_chest_frame")}
        driven = {}

        def drive(name, value):
            if driven.get(name) != value:
                driven[name] = value
                inputs[name].value = value

        while True:
            # Drive this cycle's inputs
            ring_ready = self.rng.random() < self.ring_ready_p
            tap_ready = self.rng.random() < self.tap_ready_p
            load_ready = self.rng.random() < self.load_ready_p
            drive("fring_chest_rd_ready", int(ring_ready))
            drive("hdrrm_chest_tap_ready", int(tap_ready))
            drive("xf_chest_load_ready", int(load_ready))
            # The iteration count comes with the frame, and the bus holds the
            # other one to show that it is not read
            drive("cfg_rx", fr.cfg_rx(self.enable) | ((1 - self.two_iter) << fr.CFG_TWO_ITER_BIT))
            if self.pending and self.pending[0][0] <= self.cycle:
                _, addr = self.pending.popleft()
                drive("fring_chest_rd_data_valid", 1)
                drive("fring_chest_rd_data", fr.cplx12(self.ring_re[addr], self.ring_im[addr]))
            else:
                drive("fring_chest_rd_data_valid", 0)
            if self.win_offered is None and self.win_queue and self.rng.random() < 0.8:
                self.win_offered = self.win_queue.popleft()
            drive("hdrrm_chest_win_valid", int(self.win_offered is not None))
            drive("hdrrm_chest_win_data", self.win_offered or 0)
            if self.tbl_queue:
                drive("tbl_req", self.tbl_queue.popleft())
            else:
                drive("tbl_req", 0)
            if self.step_request is not None:
                step, frame_word = self.step_request
                self.step_request = None
                drive("fseq_chest_step_valid", 1)
                drive("fseq_chest_step", step)
                drive("fseq_chest_frame", frame_word | (self.two_iter << fr.FRAME_TWO_ITER_BIT))
            else:
                drive("fseq_chest_step_valid", 0)

            done_now = False
            await ReadOnly()
            if int(rst_n.value):
                if ring_ready and int(ring_rd_valid.value):
                    latency = self.rng.randint(1, 6)
                    due = max(self.cycle + latency, self.last_due + 1)
                    self.last_due = due
                    self.pending.append((due, int(ring_rd_addr.value)))
                if tap_ready and int(tap_valid.value):
                    tap = fr.tap_fields(int(tap_data.value))
                    self.taps.append(tap)
                    if tap["last"]:
                        self.tap_lists.append(self.taps)
                        self.taps = []
                if load_ready and int(load_valid.value):
                    self.loads.append(fr.load_fields(int(load_data.value)))
                if self.win_offered is not None and int(win_ready.value):
                    self.win_offered = None
                if int(fseq_done.value):
                    self.done_count += 1
                    done_now = True
                if int(ctrl_evt.value):
                    self.overflow_count += 1
            await RisingEdge(clk)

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

    async def step(self, step, frame, frame_num=1, timeout=400_000):
        """Issue one step and wait for its done pulse."""
        start = self.cycle
        word = fr.ring_frame(frame.hdr_base, frame.next_base, frame.mode, frame_num)
        self.step_request = (step, word)

        # Sleep until the edge after the done pulse, where sampling every edge
        # returned
        self.done_seen.clear()
        self.step_waiting = True
        try:
            await with_timeout(self.done_seen.wait(), 2 * timeout, "ns")
        except SimTimeoutError:
            raise AssertionError(f"step {step} gave no done within {timeout} cycles") from None
        self.step_waiting = False
        self.step_resumed.set()
        self.dut._log.info(f"step {step} at mode {frame.mode}: {self.cycle - start} cycles")
        return self.cycle - start

    def check_checker(self):
        failures = int(self.dut.u_chest_checker.failures.value)
        assert failures == 0, f"{failures} bound checker assertion failures, see the simulator log"

    def status(self):
        value = int(self.dut.chest_ctrl_status.value)
        return {"noise_var": value >> 24, "snr": (value >> 8) & 0xFFFF, "taps": value & 0xFF}

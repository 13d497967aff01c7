# ============================================================================
# test_ctrl.py : control unit registers, tables, interrupt and counters
# ============================================================================

import functools
import os
import pathlib
import random
import re
import subprocess
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

# The reference model package sits under dv/model.
sys.path.insert(0, os.path.join(os.environ.get("DLD_ROOT", "."), "dv", "model"))

from dld_model import ctrl as cm  # noqa: E402

EVENT_PORTS = ["fe_ctrl_evt", "acq_ctrl_evt", "chest_ctrl_evt", "eq_ctrl_evt", "tdi_ctrl_evt",
               "demap_ctrl_evt", "ldpc_ctrl_evt", "outer_ctrl_evt"]
RDATA_PORTS = sorted({p for p, _ in cm.REGIONS.values()})
IDLE_ALL = (1 << 10) - 1


class TableUnits:
    """Python model of the units' table ports: stores writes, answers reads
    exactly two cycles after the request and drives zero otherwise."""

    def __init__(self, dut):
        self.dut = dut
        self.mem = {}
        self.requests = []

    async def run(self):
        dut = self.dut
        cycle = 0
        due = {}
        while True:
            await RisingEdge(dut.clk)
            cycle += 1
            for port in RDATA_PORTS:
                getattr(dut, port).value = 0
            if cycle in due:
                sel, addr = due.pop(cycle)
                getattr(dut, cm.REGIONS[sel][0]).value = self.mem.get((sel, addr), 0)
            await ReadOnly()
            req = int(dut.ctrl_all_tbl_req.value)
            if (req >> 47) & 1:
                write = (req >> 46) & 1
                sel = (req >> 42) & 0xF
                addr = (req >> 32) & 0x3FF
                data = req & 0xFFFF_FFFF
                self.requests.append((write, sel, addr, data))
                if write:
                    self.mem[(sel, addr)] = data
                else:
                    due[cycle + 2] = (sel, addr)


class Env:
    def __init__(self, dut):
        self.dut = dut
        self.small = int(dut.SMALL.value)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns", impl="gpi").start())
        dut.rst_n.value = 0
        for sig in ["psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"]:
            getattr(dut, sig).value = 0
        for port in EVENT_PORTS + RDATA_PORTS:
            getattr(dut, port).value = 0
        for port in ["fe_ctrl_agc_gain", "acq_ctrl_status", "chest_ctrl_status",
                     "eq_ctrl_status", "tdi_ctrl_status", "ldpc_ctrl_status"]:
            getattr(dut, port).value = 0
        dut.all_ctrl_idle.value = IDLE_ALL
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, ""), dut.clk)
        self.apb.return_int = True
        self.apb.log.setLevel("WARNING")

    async def read(self, addr, error=False):
        return await self.apb.read(addr, error_expected=error)

    async def write(self, addr, data, strb=-1, error=False):
        await self.apb.write(addr, data, strb=strb, error_expected=error)

    async def pulse(self, port, bit, cycles=1):
        sig = getattr(self.dut, port)
        sig.value = 1 << bit
        await ClockCycles(self.dut.clk, cycles)
        sig.value = 0

    async def manual(self, write, addr, data=0, strb=0xF, on_access=None, settle=True):
        """One APB transfer driven by hand. on_access runs in the access
        cycle in which the slave decodes the transfer."""
        dut = self.dut
        # Let the bus master finish releasing the bus first
        if settle:
            await ClockCycles(dut.clk, 2)
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = write
        dut.paddr.value = addr
        dut.pwdata.value = data
        dut.pstrb.value = strb if write else 0
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        if on_access:
            on_access()
        await RisingEdge(dut.clk)
        if on_access:
            on_access(clear=True)
        for _ in range(20):
            await ReadOnly()
            if int(dut.pready.value):
                result = (int(dut.prdata.value), int(dut.pslverr.value))
                await RisingEdge(dut.clk)
                # The bus master drives pwrite only on writes, so release all
                for sig in ["psel", "penable", "pwrite", "paddr", "pwdata", "pstrb"]:
                    getattr(dut, sig).value = 0
                return result
            await RisingEdge(dut.clk)
        raise AssertionError("pready never asserted")

    def cfg(self):
        return cm.decode_cfg(int(self.dut.ctrl_all_cfg.value))


def rw_mask(name, small):
    return cm.RW[name][2] if small else cm.RW[name][1]


def rw_reset(name, small):
    return cm.RW[name][3] & rw_mask(name, small) if name in ("MODE", "DEMAP") else cm.RW[name][3]


def refused(name, value, strb, small):
    """A MODE write that selects a constellation the small build lacks."""
    return bool(small and name == "MODE" and strb & 1 and (value >> 4) & 7 in (0, 3))


def checked(test):
    """Fails the test when a bound assertion fired during it."""

    @functools.wraps(test)
    async def run(dut):
        before = int(dut.u_ctrl_checker.fail_count.value)
        await test(dut)
        await ClockCycles(dut.clk, 2)
        assert int(dut.u_ctrl_checker.fail_count.value) == before, "a bound assertion failed"

    return run


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
@checked
async def reset_values(dut):
    """Every register reads its reset value and the bus follows the fields."""
    env = Env(dut)
    await env.start()
    small = env.small
    assert await env.read(cm.ID) == cm.ID_VALUE
    assert await env.read(cm.BUILD) == (cm.VERSION << 16) | small
    regs = {}
    for name in cm.RW:
        regs[name] = await env.read(cm.RW[name][0])
        assert regs[name] == rw_reset(name, small), f"{name} reset {regs[name]:#x}"
    assert await env.read(cm.MODE_ACTIVE) == rw_reset("MODE", small)
    assert await env.read(cm.IRQ_STATUS) == 0
    assert await env.read(cm.STATUS) == 0x3 | (IDLE_ALL << 16)
    for off in [cm.RX_MODE, cm.SNR, cm.NOISE, cm.MER, cm.AGC_GAIN, cm.CARRIER_FREQ,
                cm.LDPC_ITER, cm.LDPC_ITER_ACC]:
        assert await env.read(off) == 0
    for n in range(len(cm.COUNTERS)):
        assert await env.read(cm.CNT_BASE + 4 * n) == 0
    assert env.cfg() == cm.expected_cfg(regs, regs["MODE"], small)
    assert int(dut.irq.value) == 0 and int(dut.lock.value) == 0


@cocotb.test()
@checked
async def read_write_and_strobes(dut):
    """Random writes read back through the field masks, byte strobes honoured,
    and every configuration field follows its register."""
    env = Env(dut)
    await env.start()
    small = env.small
    rng = random.Random(3)
    regs = {name: rw_reset(name, small) for name in cm.RW}
    for _ in range(3):
        for name in cm.RW:
            value = rng.getrandbits(32)
            strb = rng.choice([0xF, 0x1, 0x2, 0x4, 0x8, 0x5, 0xA])
            if name == "CTRL":
                value &= ~0x1              # receiver stays stopped here
                value &= ~0x100
            error = refused(name, value, strb, small)
            await env.write(cm.RW[name][0], value, strb=strb, error=error)
            lanes = sum(0xFF << (8 * i) for i in range(4) if (strb >> i) & 1)
            mask = 0 if error else lanes & rw_mask(name, small)
            regs[name] = (regs[name] & ~mask) | (value & mask)
            assert await env.read(cm.RW[name][0]) == regs[name], name
    # Stopped receiver: the mode shadow is committed at once
    assert await env.read(cm.MODE_ACTIVE) == regs["MODE"]
    assert env.cfg() == cm.expected_cfg(regs, regs["MODE"], small)
    # Read-only registers ignore writes without error
    await env.write(cm.STATUS, 0xFFFF_FFFF)
    assert await env.read(cm.STATUS) == 0x3 | (IDLE_ALL << 16)


@cocotb.test()
@checked
async def shadow_commit(dut):
    """Running: MODE is committed at frame_start; a write in the commit cycle
    waits for the next frame start."""
    env = Env(dut)
    await env.start()
    small = env.small
    mask = rw_mask("MODE", small)
    await env.write(cm.RW["CTRL"][0], 0x3)
    old = await env.read(cm.MODE_ACTIVE)
    first = 0x0123_0241 & mask
    await env.write(cm.RW["MODE"][0], first)
    await ClockCycles(dut.clk, 5)
    assert await env.read(cm.MODE_ACTIVE) == old

    # The frame start cycle itself already carries the committed fields on
    # the bus, for the header tag that acquisition writes in that cycle
    dut.acq_ctrl_evt.value = 1 << 4
    await ReadOnly()
    during = env.cfg()
    want = cm.expected_cfg({name: rw_reset(name, small) for name in cm.RW}, first, small)
    for field in ("carrier", "qam", "rate", "two_iter", "tdi_m"):
        assert during[field] == want[field], f"{field} {during[field]} in the commit cycle"
    await RisingEdge(dut.clk)
    dut.acq_ctrl_evt.value = 0
    assert await env.read(cm.MODE_ACTIVE) == first
    cfg = env.cfg()
    assert cfg["qam"] == 4 and cfg["rate"] == 2 and cfg["hdr_forced"] == 0

    second = 0x0050_1314 & mask

    def frame_start(clear=False):
        dut.acq_ctrl_evt.value = 0 if clear else 1 << 4

    await env.manual(1, cm.RW["MODE"][0], second, on_access=frame_start)
    assert await env.read(cm.RW["MODE"][0]) == second
    assert await env.read(cm.MODE_ACTIVE) == first
    await env.pulse("acq_ctrl_evt", 4)
    assert await env.read(cm.MODE_ACTIVE) == second


@cocotb.test()
@checked
async def slave_errors(dut):
    """PSLVERR on unmapped addresses, absent tables, tables while running or
    busy, and partial table writes; read data is zero and writes are ignored."""
    env = Env(dut)
    await env.start()
    units = TableUnits(dut)
    cocotb.start_soon(units.run())
    small = env.small
    for region in range(12, 16):
        data, err = await env.manual(0, region << 12)
        assert err == 1 and data == 0
    for off in [0x070, 0x07C, 0x080 + 4 * len(cm.COUNTERS), 0xFFC]:
        data, err = await env.manual(0, off)
        assert err == 1 and data == 0, f"offset {off:#x}"
    # Word past the end of a region
    for region, (_, words) in cm.REGIONS.items():
        if words < 1024:
            _, err = await env.manual(1, (region << 12) | (words << 2), 0x1234)
            assert err == 1
    # Partial strobe on a table
    _, err = await env.manual(1, 0x2000, 0xAAAA, strb=0x3)
    assert err == 1
    # Absent NR codebook in the small build
    _, err = await env.manual(1, 0x8000, 0x55)
    assert err == small
    # Busy unit, then running receiver
    dut.all_ctrl_idle.value = IDLE_ALL & ~(1 << 3)
    _, err = await env.manual(1, 0x1000, 0x77)
    assert err == 1
    dut.all_ctrl_idle.value = IDLE_ALL
    await env.write(cm.RW["CTRL"][0], 0x1)
    data, err = await env.manual(0, 0x1000)
    assert err == 1 and data == 0
    _, err = await env.manual(1, 0x1004, 0x99)
    assert err == 1
    await ClockCycles(dut.clk, 4)
    writes = [r for r in units.requests if r[0] == 1]
    expected = [] if small else [(1, 8, 0, 0x55)]
    assert writes == expected, f"requests issued for refused accesses: {writes}"
    errors = 4 + 4 + sum(1 for _, w in cm.REGIONS.values() if w < 1024) + 1 + small + 1 + 2
    assert await env.read(cm.CNT_BASE + 4 * cm.COUNTERS.index("APB_ERR")) == errors


@cocotb.test()
@checked
async def table_write_read(dut):
    """Stopped receiver: words written to every region read back through the
    units' ports with the two-cycle return."""
    env = Env(dut)
    await env.start()
    units = TableUnits(dut)
    cocotb.start_soon(units.run())
    rng = random.Random(8)
    written = {}
    for region, (_, words) in cm.REGIONS.items():
        if env.small and region == 8:
            continue
        for word in [0, words - 1, rng.randrange(words)]:
            value = rng.getrandbits(32)
            await env.write((region << 12) | (word << 2), value)
            written[(region, word)] = value
    for (region, word), value in written.items():
        assert await env.read((region << 12) | (word << 2)) == value
    sels = {r[1] for r in units.requests}
    assert sels == {r for r in cm.REGIONS if not (env.small and r == 8)}
    assert int(dut.ctrl_all_tbl_req.value) >> 47 == 0


@cocotb.test()
@checked
async def interrupt_mask_clear(dut):
    """Each cause sets its sticky bit, irq follows the enable mask, W1C clears
    and a set in the W1C cycle wins."""
    env = Env(dut)
    await env.start()
    for n, cause in enumerate(cm.IRQ):
        if cause == "LOCK_CHANGE":
            dut.acq_ctrl_status.value = (1 << 28) | (1 << 27)
            dut.eq_ctrl_status.value = 1 << 16
            await ClockCycles(dut.clk, 3)
        else:
            port, bit = cm.EVENTS[cause]
            await env.pulse(port, bit)
        await ClockCycles(dut.clk, 2)
        status = await env.read(cm.IRQ_STATUS)
        assert status == 1 << n, f"{cause}: status {status:#x}"
        assert int(dut.irq.value) == 0
        await env.write(cm.RW["IRQ_ENABLE"][0], 1 << n)
        await ClockCycles(dut.clk, 2)
        assert int(dut.irq.value) == 1
        await env.write(cm.IRQ_STATUS, 1 << n)
        await ClockCycles(dut.clk, 2)
        assert await env.read(cm.IRQ_STATUS) == 0
        assert int(dut.irq.value) == 0
    assert int(dut.lock.value) == 1

    port, bit = cm.EVENTS["BCH_FAIL"]
    idx = cm.IRQ.index("BCH_FAIL")
    await env.pulse(port, bit)

    def fire(clear=False):
        getattr(dut, port).value = 0 if clear else 1 << bit

    await env.manual(1, cm.IRQ_STATUS, 1 << idx, on_access=fire)
    assert await env.read(cm.IRQ_STATUS) == 1 << idx


@cocotb.test()
@checked
async def counters(dut):
    """Counts, clear by write and by CTRL, saturation, iteration sums and a
    read in a cycle with an increment."""
    env = Env(dut)
    await env.start()
    rng = random.Random(5)
    for n, name in enumerate(cm.COUNTERS):
        if name in ("APB_ERR", "RELOCK"):
            continue
        port, bit = cm.EVENTS[name]
        count = rng.randrange(1, 6)
        for _ in range(count):
            await env.pulse(port, bit)
            await ClockCycles(dut.clk, 1)
        assert await env.read(cm.CNT_BASE + 4 * n) == count, name
    await env.write(cm.CNT_BASE, 0)
    assert await env.read(cm.CNT_BASE) == 0
    assert await env.read(cm.CNT_BASE + 4) != 0
    await env.write(cm.RW["CTRL"][0], 0x102)
    for n in range(len(cm.COUNTERS) - 1):
        assert await env.read(cm.CNT_BASE + 4 * n) == 0
    assert await env.read(cm.RW["CTRL"][0]) == 0x2

    # Iterations: last and accumulated
    for iters in [7, 15, 63]:
        dut.ldpc_ctrl_evt.value = (1 << 8) | iters
        await RisingEdge(dut.clk)
        dut.ldpc_ctrl_evt.value = 0
        await RisingEdge(dut.clk)
    assert await env.read(cm.LDPC_ITER) == 63
    assert await env.read(cm.LDPC_ITER_ACC) == 85

    # A narrow counter saturates at 0xFFFF
    idx = cm.COUNTERS.index("SYNC_LOST")
    port, bit = cm.EVENTS["SYNC_LOST"]
    await env.pulse(port, bit, cycles=0x10005)
    assert await env.read(cm.CNT_BASE + 4 * idx) == 0xFFFF

    # Read while counting: the value before the increment of the access cycle
    idx = cm.COUNTERS.index("PKT")
    port, bit = cm.EVENTS["PKT"]
    await env.write(cm.CNT_BASE + 4 * idx, 0)
    state = {"n": 0}

    def count_along(clear=False):
        if not clear:
            state["n"] = 1
            getattr(dut, port).value = 1 << bit

    getattr(dut, port).value = 1 << bit
    await ClockCycles(dut.clk, 10)
    value, _ = await env.manual(0, cm.CNT_BASE + 4 * idx, on_access=count_along)
    getattr(dut, port).value = 0
    # Ten cycles counted, two idle cycles and the setup cycle before the access
    assert value == 10 + 2 + 1, f"read {value}"

    # Clear in the cycle of an event keeps that event
    def event_now(clear=False):
        getattr(dut, port).value = 0 if clear else 1 << bit

    await env.manual(1, cm.CNT_BASE + 4 * idx, 0, on_access=event_now)
    assert await env.read(cm.CNT_BASE + 4 * idx) == 1


@cocotb.test()
@checked
async def status_and_lock(dut):
    """Status words, lock from frame sync, SI lock and carrier lock, the MER
    of frames ended in lock only, idle from every unit."""
    env = Env(dut)
    await env.start()
    dut.acq_ctrl_status.value = (1 << 29) | (1 << 28) | (2 << 24) | 0xFFF000
    dut.eq_ctrl_status.value = (0x1234 << 17) | (1 << 16) | (1 << 15) | (4 << 12) | (2 << 10) | 720
    dut.chest_ctrl_status.value = (0x0ABC << 24) | (0x1A80 << 8) | 37
    dut.fe_ctrl_agc_gain.value = 0x5A5
    dut.tdi_ctrl_status.value = 1
    await ClockCycles(dut.clk, 2)
    assert int(dut.lock.value) == 0, "lock without carrier lock"
    await env.pulse("eq_ctrl_evt", 3)
    await ClockCycles(dut.clk, 2)
    assert await env.read(cm.MER) == 0, "MER of a frame ended before lock"
    dut.acq_ctrl_status.value = (1 << 29) | (1 << 28) | (1 << 27) | (2 << 24) | 0xFFF000
    await ClockCycles(dut.clk, 2)
    assert int(dut.lock.value) == 1
    status = await env.read(cm.STATUS)
    assert status == (0x3 | (1 << 2) | (1 << 3) | (1 << 4) | (1 << 5) | (1 << 7) | (1 << 8)
                      | (IDLE_ALL << 16))
    assert await env.read(cm.MER) == 0, "MER taken without a new frame"
    await env.pulse("eq_ctrl_evt", 3)
    await ClockCycles(dut.clk, 2)
    rx = await env.read(cm.RX_MODE)
    if env.small:
        assert rx == (2 << 2) | (4 << 4) | (2 << 8)
    else:
        assert rx == 1 | (2 << 2) | (4 << 4) | (2 << 8) | (720 << 16)
    assert await env.read(cm.SNR) == (37 << 16) | 0x1A80
    assert await env.read(cm.NOISE) == 0x0ABC
    assert await env.read(cm.MER) == 0x1234
    assert await env.read(cm.AGC_GAIN) == 0x5A5
    assert await env.read(cm.CARRIER_FREQ) == 0xFFFF_F000
    dut.all_ctrl_idle.value = IDLE_ALL & ~1
    await RisingEdge(dut.clk)
    status = await env.read(cm.STATUS)
    assert status & 0x3 == 0 and (status >> 16) == IDLE_ALL & ~1
    dut.eq_ctrl_status.value = 0
    await ClockCycles(dut.clk, 2)
    assert int(dut.lock.value) == 0


@cocotb.test()
@checked
async def relock_without_lock(dut):
    """In frame sync without lock, the frame start that completes
    ACQ_SEARCH.RELOCK_FRAMES frames sends acquisition back to the search once
    and counts it in CNT_RELOCK. Lock, a loss of frame sync or a field of 0
    starts or stops the count."""
    env = Env(dut)
    await env.start()
    search = cm.RW["ACQ_SEARCH"][0]
    relock_index = cm.COUNTERS.index("RELOCK")
    assert (await env.read(search)) >> 28 == 12
    pulses = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.ctrl_acq_relock.value):
                pulses.append(int(dut.ctrl_acq_relock.value))

    cocotb.start_soon(watch())

    async def frames(count):
        for _ in range(count):
            await env.pulse("acq_ctrl_evt", 4)
            await ClockCycles(dut.clk, 3)

    # Frame sync and SI lock, carrier loop not locked
    dut.acq_ctrl_status.value = 1 << 28
    dut.eq_ctrl_status.value = 1 << 16
    await env.write(search, (await env.read(search) & 0x0FFF_FFFF) | (3 << 28))
    await frames(2)
    assert not pulses, "return to acquisition before three frames"
    await frames(1)
    assert len(pulses) == 1, f"{len(pulses)} returns after three frames"
    assert await env.read(cm.CNT_BASE + 4 * relock_index) == 1
    await frames(2)
    assert len(pulses) == 1, "count not restarted after a return"
    await frames(1)
    assert len(pulses) == 2

    # Lock restarts the count, and so does a loss of frame sync
    await frames(2)
    dut.acq_ctrl_status.value = (1 << 28) | (1 << 27)
    await ClockCycles(dut.clk, 3)
    await frames(4)
    dut.acq_ctrl_status.value = 1 << 28
    await frames(2)
    assert len(pulses) == 2, "frames in lock counted"
    dut.acq_ctrl_status.value = 0
    await frames(4)
    assert len(pulses) == 2, "frames out of frame sync counted"
    dut.acq_ctrl_status.value = 1 << 28
    await frames(3)
    assert len(pulses) == 3

    # A field of 0 never returns
    await env.write(search, await env.read(search) & 0x0FFF_FFFF)
    await frames(20)
    assert len(pulses) == 3, "return with RELOCK_FRAMES 0"
    assert await env.read(cm.CNT_BASE + 4 * relock_index) == 3


@cocotb.test()
@checked
async def reset_mid_transfer(dut):
    """Reset during a table read: pready stays low in reset, no request is
    left, and a transfer in the first cycle after reset completes."""
    env = Env(dut)
    await env.start()
    units = TableUnits(dut)
    cocotb.start_soon(units.run())
    await env.write(0x2008, 0xCAFE)
    dut.psel.value = 1
    dut.pwrite.value = 0
    dut.paddr.value = 0x2008
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    await ClockCycles(dut.clk, 2)
    dut.rst_n.value = 0
    for _ in range(4):
        await ReadOnly()
        assert int(dut.pready.value) == 0
        assert int(dut.ctrl_all_tbl_req.value) >> 47 == 0
        await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.rst_n.value = 1
    # Setup phase in the first cycle after reset
    data, err = await env.manual(0, cm.RW["FE_RRC"][0], settle=False)
    assert err == 0 and data == cm.RW["FE_RRC"][3]
    data, err = await env.manual(0, 0x2008)
    assert err == 0 and data == 0xCAFE


@cocotb.test()
async def register_header_matches(dut):
    """The C header compiles with gcc and its offsets, field masks and
    interrupt bits agree with the register map that the other tests check."""
    root = pathlib.Path(os.environ["DLD_ROOT"])
    build = pathlib.Path(os.environ["DLD_BUILD"])
    header = (root / "sw" / "dld_regs.h").read_text()
    names = re.findall(r"#define\s+(DLD_\w+)[ \t]+\S", header)
    assert len(names) > 100
    source = ['#include <stdio.h>', '#include "dld_regs.h"', "int main(void) {"]
    for name in names:
        source.append(f'  printf("%s %lu\\n", "{name}", (unsigned long)({name}));')
    source += ["  return 0;", "}"]
    (build / "regs_check.c").write_text("\n".join(source) + "\n")
    subprocess.run(["gcc", "-O2", "-Wall", "-Werror", "-I", str(root / "sw"),
                    "-o", str(build / "regs_check"), str(build / "regs_check.c")], check=True)
    out = subprocess.run([str(build / "regs_check")], check=True, capture_output=True,
                         text=True).stdout
    value = {n: int(v) for n, v in (line.split() for line in out.splitlines())}

    for name, (offset, mask, _, _) in cm.RW.items():
        assert value[f"DLD_REG_{name}"] == offset, name
        fields = [v for n, v in value.items()
                  if n.startswith(f"DLD_{name}_") and n.endswith("_MASK")]
        if name == "CTRL":
            fields = [value["DLD_CTRL_RX_ENABLE_MASK"], value["DLD_CTRL_AUTO_MODE_MASK"]]
        if name == "IRQ_ENABLE":
            fields = [value["DLD_IRQ_ALL_MASK"]]
        combined = 0
        for f in fields:
            combined |= f
        assert combined == mask, f"{name}: fields {combined:#x}, register map {mask:#x}"
    for n, name in enumerate(cm.COUNTERS):
        assert value[f"DLD_REG_CNT_{name}"] == cm.CNT_BASE + 4 * n
    for n, name in enumerate(cm.IRQ):
        assert value[f"DLD_IRQ_{name}"] == n
    for name, offset in [("ID", cm.ID), ("BUILD", cm.BUILD), ("MODE_ACTIVE", cm.MODE_ACTIVE),
                         ("STATUS", cm.STATUS), ("IRQ_STATUS", cm.IRQ_STATUS),
                         ("RX_MODE", cm.RX_MODE), ("SNR", cm.SNR), ("NOISE", cm.NOISE),
                         ("MER", cm.MER), ("AGC_GAIN", cm.AGC_GAIN),
                         ("CARRIER_FREQ", cm.CARRIER_FREQ), ("LDPC_ITER", cm.LDPC_ITER),
                         ("LDPC_ITER_ACC", cm.LDPC_ITER_ACC)]:
        assert value[f"DLD_REG_{name}"] == offset, name
    assert value["DLD_ID_VALUE"] == cm.ID_VALUE
    assert value["DLD_CTRL_CNT_CLEAR_MASK"] == 0x100


@cocotb.test()
@checked
async def random_traffic(dut):
    """Random register, table and event traffic against a Python model of the
    register map, with the receiver started and stopped along the way."""
    env = Env(dut)
    await env.start()
    units = TableUnits(dut)
    cocotb.start_soon(units.run())
    small = env.small
    rng = random.Random(99)
    regs = {name: rw_reset(name, small) for name in cm.RW}
    active = regs["MODE"]
    irq_status = 0
    counts = {name: 0 for name in cm.COUNTERS}
    tables = {}
    names = list(cm.RW)
    for _ in range(400):
        op = rng.random()
        running = regs["CTRL"] & 1
        if op < 0.35:
            name = rng.choice(names)
            value = rng.getrandbits(32)
            strb = rng.randrange(16)
            if name == "CTRL":
                value &= ~0x100
            error = refused(name, value, strb, small)
            await env.write(cm.RW[name][0], value, strb=strb, error=error)
            counts["APB_ERR"] += error
            lanes = sum(0xFF << (8 * i) for i in range(4) if (strb >> i) & 1)
            mask = 0 if error else lanes & rw_mask(name, small)
            regs[name] = (regs[name] & ~mask) | (value & mask)
            if not regs["CTRL"] & 1:
                active = regs["MODE"]
        elif op < 0.55:
            name = rng.choice(names)
            assert await env.read(cm.RW[name][0]) == regs[name], name
        elif op < 0.65:
            await env.pulse("acq_ctrl_evt", 4)
            active = regs["MODE"]
            await ClockCycles(dut.clk, 1)
            assert await env.read(cm.MODE_ACTIVE) == active
        elif op < 0.8:
            cause = rng.choice([c for c in cm.IRQ if c != "LOCK_CHANGE"])
            port, bit = cm.EVENTS[cause]
            await env.pulse(port, bit)
            irq_status |= 1 << cm.IRQ.index(cause)
            if cause in counts:
                counts[cause] += 1
            await ClockCycles(dut.clk, 1)
            if rng.random() < 0.3:
                clear = rng.getrandbits(23)
                await env.write(cm.IRQ_STATUS, clear)
                irq_status &= ~clear
            assert await env.read(cm.IRQ_STATUS) == irq_status
        else:
            region = rng.choice([r for r in cm.REGIONS if not (small and r == 8)])
            word = rng.randrange(cm.REGIONS[region][1])
            addr = (region << 12) | (word << 2)
            if rng.random() < 0.5:
                value = rng.getrandbits(32)
                await env.write(addr, value, error=bool(running))
                counts["APB_ERR"] += running
                if not running:
                    tables[(region, word)] = value
            else:
                got = await env.read(addr, error=bool(running))
                counts["APB_ERR"] += running
                assert got == (0 if running else tables.get((region, word), 0))
        await ClockCycles(dut.clk, 2)
        enabled = regs["IRQ_ENABLE"] & irq_status
        assert int(dut.irq.value) == int(enabled != 0)
    assert env.cfg() == cm.expected_cfg(regs, active, small)
    for n, name in enumerate(cm.COUNTERS):
        assert await env.read(cm.CNT_BASE + 4 * n) == counts[name], name


@cocotb.test()
@checked
async def mode_reset_and_qam_refusal(dut):
    """MODE resets to one reconstruction iteration. The small build refuses a
    MODE write that selects 4QAM-NR or 32QAM and keeps every field; the large
    build takes it."""
    env = Env(dut)
    await env.start()
    small = env.small
    mode_offset = cm.RW["MODE"][0]
    reset = await env.read(mode_offset)
    assert reset & (1 << 12) == 0, f"TWO_ITER resets set: {reset:#x}"
    assert env.cfg()["two_iter"] == 0
    errors = 0
    for qam in range(5):
        before = await env.read(mode_offset)
        value = (before & ~0x70 & ~0x300) | (qam << 4) | (2 << 8)
        _, err = await env.manual(1, mode_offset, value, strb=0xF)
        after = await env.read(mode_offset)
        expect_refused = bool(small and qam in (0, 3))
        assert err == int(expect_refused), f"QAM {qam}: pslverr {err}"
        errors += err
        if expect_refused:
            assert after == before, f"QAM {qam}: MODE {after:#x}, was {before:#x}"
        else:
            assert after == value & rw_mask("MODE", small), f"QAM {qam}: MODE {after:#x}"
        assert await env.read(cm.MODE_ACTIVE) == after
    # Without pstrb[0] the QAM field is untouched and nothing is refused
    _, err = await env.manual(1, mode_offset, 0x0000_0100, strb=0x2)
    assert err == 0
    assert (await env.read(mode_offset) >> 8) & 3 == 1
    assert await env.read(cm.CNT_BASE + 4 * cm.COUNTERS.index("APB_ERR")) == errors
    assert errors == (2 if small else 0)


@cocotb.test()
@checked
async def tdi_hung_status(dut):
    """The deinterleaver's hung status reads in STATUS and its event sets the
    TDI_HUNG cause."""
    env = Env(dut)
    await env.start()
    assert (await env.read(cm.STATUS) >> 9) & 1 == 0
    dut.tdi_ctrl_status.value = 1 << 2
    await ClockCycles(dut.clk, 2)
    assert (await env.read(cm.STATUS) >> 9) & 1 == 1
    port, bit = cm.EVENTS["TDI_HUNG"]
    await env.pulse(port, bit)
    await ClockCycles(dut.clk, 2)
    assert await env.read(cm.IRQ_STATUS) == 1 << cm.IRQ.index("TDI_HUNG")


@cocotb.test()
@checked
async def ldpc_table_status(dut):
    """The LDPC decoder's per-rate table flags read in STATUS and its table
    error event sets the LDPC_TBL cause."""
    env = Env(dut)
    await env.start()
    assert (await env.read(cm.STATUS) >> 10) & 7 == 0
    for flags in (1, 2, 4, 5):
        dut.ldpc_ctrl_status.value = flags
        await ClockCycles(dut.clk, 2)
        assert (await env.read(cm.STATUS) >> 10) & 7 == flags
    port, bit = cm.EVENTS["LDPC_TBL"]
    await env.pulse(port, bit)
    await ClockCycles(dut.clk, 2)
    assert await env.read(cm.IRQ_STATUS) == 1 << cm.IRQ.index("LDPC_TBL")


@cocotb.test()
@checked
async def wide_counters_saturate(dut):
    """The 32-bit counters and LDPC_ITER_ACC stop at 0xFFFFFFFF. No register
    can preload them, so each count is deposited three below the top in the
    counter's own register, and five events then leave it at 0xFFFFFFFF. A
    write clears it and it counts again from zero. LDPC_ITER_ACC, deposited
    at 0xFFFFFFF0, stays at 0xFFFFFFFF after two codewords of 63
    iterations."""
    env = Env(dut)
    await env.start()
    wide = [name for name in cm.COUNTERS if name in cm.WIDE]
    for n, name in enumerate(wide):
        port, bit = cm.EVENTS[name]
        dut.u_stats.g_cnt[n].count_q.value = 0xFFFF_FFFD
        await RisingEdge(dut.clk)
        assert await env.read(cm.CNT_BASE + 4 * n) == 0xFFFF_FFFD, name
        for _ in range(5):
            await env.pulse(port, bit)
            await ClockCycles(dut.clk, 1)
        value = await env.read(cm.CNT_BASE + 4 * n)
        assert value == 0xFFFF_FFFF, f"CNT_{name} {value:#x} after five events"
        await env.write(cm.CNT_BASE + 4 * n, 0)
        await env.pulse(port, bit)
        await ClockCycles(dut.clk, 1)
        value = await env.read(cm.CNT_BASE + 4 * n)
        assert value == 1, f"CNT_{name} {value:#x} after a clear and one event"

    dut.u_stats.iter_acc_q.value = 0xFFFF_FFF0
    await RisingEdge(dut.clk)
    for _ in range(2):
        dut.ldpc_ctrl_evt.value = (1 << 8) | 63
        await RisingEdge(dut.clk)
        dut.ldpc_ctrl_evt.value = 0
        await RisingEdge(dut.clk)
        value = await env.read(cm.LDPC_ITER_ACC)
        assert value == 0xFFFF_FFFF, f"LDPC_ITER_ACC {value:#x}"
    await env.write(cm.LDPC_ITER_ACC, 0)
    assert await env.read(cm.LDPC_ITER_ACC) == 0

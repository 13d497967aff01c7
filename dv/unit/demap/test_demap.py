# ============================================================================
# test_demap.py : soft demapper against the LLR and framing reference
# ============================================================================

import os
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

# The reference model package sits under dv/model.
sys.path.insert(0, os.path.join(os.environ.get("DLD_ROOT", "."), "dv", "model"))

from dld_model import demap as model  # noqa: E402

QAM_4, QAM_16, QAM_32, QAM_64 = model.QAM_4, model.QAM_16, model.QAM_32, model.QAM_64
QAM_UNDEFINED = 5
RATE_04, RATE_06, RATE_08 = 0, 1, 2
CW_BEATS = model.CW_BITS // 8
WATCHDOG = 200000


def pack_symbol(sym):
    mode = (sym["qam"] << 12) | (sym["rate"] << 10) | 240
    return (((sym["re"] & 0x3FFF) << 36) | ((sym["im"] & 0x3FFF) << 22) | (sym["csi"] << 18)
            | (int(sym["frame_start"]) << 17) | (mode << 1) | int(sym["disc"]))


def unpack_beat(v):
    llr = []
    for i in range(8):
        x = (v >> (4 + 6 * i)) & 0x3F
        llr.append(x - 64 if x >> 5 else x)
    return {"llr": llr, "cw_start": (v >> 3) & 1, "rate": (v >> 1) & 3, "disc": v & 1}


def make_symbols(rng, count, qam, rate, frame_start_every=None, noise=300):
    syms = []
    for n in range(count):
        if qam in model.BITS:
            bits = [rng.randint(0, 1) for _ in range(model.BITS[qam])]
            re, im = model.modulate(bits, qam)
        else:
            re, im = rng.uniform(-4000, 4000), rng.uniform(-4000, 4000)
        re = max(-8192, min(8191, int(round(re + rng.gauss(0, noise)))))
        im = max(-8192, min(8191, int(round(im + rng.gauss(0, noise)))))
        syms.append({"re": re, "im": im, "csi": rng.randint(0, 15), "qam": qam, "rate": rate,
                     "frame_start": bool(frame_start_every and n % frame_start_every == 0),
                     "disc": False})
    return syms


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns", impl="gpi").start())
    dut.rst_n.value = 0
    # rx_enable is the top bit of cfg_rx
    dut.cfg_rx.value = 1 << (len(dut.cfg_rx) - 1)
    dut.cfg_demap.value = 0
    dut.tbl_req.value = 0
    dut.tdi_demap_valid.value = 0
    dut.tdi_demap_data.value = 0
    dut.ldpc_demap_ready.value = 0
    dut.ldpc_demap_cw_done.value = 0
    dut.ldpc_demap_cw_fail.value = 0
    await ClockCycles(dut.clk, 3)
    await ReadOnly()
    assert int(dut.demap_tdi_ready.value) == 0, "ready in reset"
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1


async def stream(dut, syms, rng, valid_prob=0.7, ready_prob=0.6, first_cycle=False,
                 watchdog=WATCHDOG):
    """Send symbols and collect beats until the demapper is idle."""
    beats = []
    dropped = 0
    idx = 0
    cycles = 0
    idle_run = 0
    valid = False

    # Handles and triggers taken once, and an input written only when it
    # changes, because this loop runs every cycle
    in_data = dut.tdi_demap_data
    in_valid = dut.tdi_demap_valid
    out_ready = dut.ldpc_demap_ready
    in_ready = dut.demap_tdi_ready
    out_valid = dut.demap_ldpc_valid
    out_data = dut.demap_ldpc_data
    evt = dut.demap_ctrl_evt
    idle_port = dut.demap_ctrl_idle
    settled = ReadOnly()
    edge = RisingEdge(dut.clk)
    valid_driven = None
    ready_driven = None
    while True:
        if not valid and idx < len(syms) and (first_cycle or rng.random() < valid_prob):
            valid = True
            in_data.value = pack_symbol(syms[idx])
        first_cycle = False
        if valid != valid_driven:
            in_valid.value = int(valid)
            valid_driven = valid
        ready = int(rng.random() < ready_prob)
        if ready != ready_driven:
            out_ready.value = ready
            ready_driven = ready
        await settled
        if valid and int(in_ready.value):
            valid = False
            idx += 1
        if ready and int(out_valid.value):
            beats.append(unpack_beat(int(out_data.value)))
        dropped += (int(evt.value) >> 1) & 1
        idle = int(idle_port.value)
        await edge
        cycles += 1
        assert cycles < watchdog, "demapper did not drain"
        idle_run = idle_run + 1 if (idle and idx == len(syms) and not valid) else 0
        if idle_run > 3:
            break
    dut.tdi_demap_valid.value = 0
    dut.ldpc_demap_ready.value = 0
    return beats, dropped


def make_nr_symbols(rng, groups, rate, book, frame_start_every=3744, noise=500):
    """Random information bytes, NR-encoded and mapped on 4QAM (bit 0 is +)."""
    syms = []
    info = []
    level = 4096 / 2 ** 0.5
    for g in range(groups):
        byte = rng.getrandbits(8)
        info.append(byte)
        word = book[byte]
        csi = rng.randint(4, 15)
        for s in range(8):
            re = -level if (word >> (2 * s)) & 1 else level
            im = -level if (word >> (2 * s + 1)) & 1 else level
            n = 8 * g + s
            syms.append({"re": int(round(re + rng.gauss(0, noise))),
                         "im": int(round(im + rng.gauss(0, noise))),
                         "csi": csi, "qam": model.QAM_4NR, "rate": rate,
                         "frame_start": n % frame_start_every == 0, "disc": False})
    return syms, info


async def load_nr_book(dut, book):
    for addr, w in enumerate(book):
        dut.tbl_req.value = (1 << 47) | (1 << 46) | (8 << 42) | (addr << 32) | w
        await RisingEdge(dut.clk)
    dut.tbl_req.value = 0
    await RisingEdge(dut.clk)


def split_codewords(beats):
    """Segments of the beat stream, each starting at a cw_start beat."""
    segments = []
    for b in beats:
        assert b["cw_start"] or segments, "beat before the first cw_start"
        if b["cw_start"]:
            segments.append([])
        segments[-1].append(b)
    return segments


def check_stream(beats, framer):
    segments = split_codewords(beats)
    complete = [s for s in segments if len(s) == CW_BEATS]
    partial = [s for s in segments if len(s) != CW_BEATS]
    assert len(complete) == len(framer.complete), \
        f"{len(complete)} complete codewords, expected {len(framer.complete)}"
    for n, (seg, exp) in enumerate(zip(complete, framer.complete)):
        got = [x for b in seg for x in b["llr"]]
        assert got == exp["llr"], f"codeword {n}: LLRs differ at " \
            f"{next(i for i, (a, b) in enumerate(zip(got, exp['llr'])) if a != b)}"
        assert all(b["rate"] == exp["rate"] for b in seg), f"codeword {n}: rate"
        assert seg[0]["disc"] == int(exp["disc"]), f"codeword {n}: disc"
        assert not any(b["disc"] for b in seg[1:])
    # a dropped codeword may leave some of its whole beats, never more
    assert len(partial) <= len(framer.partial)
    for seg in partial:
        assert len(seg) < CW_BEATS
    return len(complete)


def assertion_failures(dut):
    return int(dut.u_demap_checker.failures.value)


@cocotb.test()
async def llr_codewords(dut):
    """16QAM, 64QAM and 4QAM codewords with CSI weighting, random gaps and
    backpressure, bit-exact with the reference."""
    await start(dut)
    rng = random.Random(3)
    syms = (make_symbols(rng, 3744, QAM_16, RATE_06, frame_start_every=3744)
            + make_symbols(rng, 3744, QAM_64, RATE_08, frame_start_every=3744)
            + make_symbols(rng, 3744, QAM_4, RATE_04, frame_start_every=3744))
    framer = model.Framer()
    for s in syms:
        framer.push(s["re"], s["im"], s["csi"], s["qam"], s["rate"], s["frame_start"], s["disc"])
    assert len(framer.complete) == 6
    beats, dropped = await stream(dut, syms, rng, first_cycle=True)
    assert check_stream(beats, framer) == 6
    assert dropped == 0
    assert beats[0]["disc"] == 1, "first codeword after reset carries disc"
    assert assertion_failures(dut) == 0


@cocotb.test()
async def mode_change_mid_codeword(dut):
    """Constellation and rate changes, a tdi discontinuity and an unbuilt
    constellation inside codewords: partials dropped, counted and flagged."""
    await start(dut)
    rng = random.Random(4)
    syms = (make_symbols(rng, 1000, QAM_4, RATE_04, frame_start_every=3744)
            + make_symbols(rng, 1872, QAM_16, RATE_06, frame_start_every=3744)
            + make_symbols(rng, 500, QAM_16, RATE_08)
            + make_symbols(rng, 1248, QAM_64, RATE_08))
    cut = len(syms) - 600
    syms[cut]["disc"] = True
    syms += make_symbols(rng, 1248, QAM_64, RATE_08)
    syms += make_symbols(rng, 40, QAM_UNDEFINED, RATE_08)
    syms += make_symbols(rng, 1248, QAM_64, RATE_08)
    framer = model.Framer()
    for s in syms:
        framer.push(s["re"], s["im"], s["csi"], s["qam"], s["rate"], s["frame_start"], s["disc"])
    beats, dropped = await stream(dut, syms, rng, valid_prob=0.9, ready_prob=0.4)
    assert dropped == framer.dropped, f"{dropped} drops counted, expected {framer.dropped}"
    assert framer.dropped >= 4
    check_stream(beats, framer)
    assert assertion_failures(dut) == 0


@cocotb.test()
async def reset_under_traffic(dut):
    """Reset in mid-codeword, then symbols from the first cycle after reset."""
    await start(dut)
    rng = random.Random(5)
    syms = make_symbols(rng, 600, QAM_64, RATE_06)
    idx = 0
    for _ in range(400):
        dut.tdi_demap_valid.value = 1
        dut.tdi_demap_data.value = pack_symbol(syms[idx])
        dut.ldpc_demap_ready.value = 1
        await ReadOnly()
        if int(dut.demap_tdi_ready.value):
            idx += 1
        await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.tdi_demap_valid.value = 0
    await ReadOnly()
    assert int(dut.demap_tdi_ready.value) == 0
    assert int(dut.demap_ldpc_valid.value) == 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    syms = make_symbols(rng, 1248 * 2, QAM_64, RATE_06)
    framer = model.Framer()
    for s in syms:
        framer.push(s["re"], s["im"], s["csi"], s["qam"], s["rate"], s["frame_start"], s["disc"])
    await RisingEdge(dut.clk)
    beats, dropped = await stream(dut, syms, rng, first_cycle=True)
    assert check_stream(beats, framer) == 2
    assert dropped == 0
    assert assertion_failures(dut) == 0


@cocotb.test()
async def nr_table(dut):
    """NR codebook writes and reads back in the large build and reads zero in
    the small build; other regions read zero."""
    await start(dut)
    small = int(dut.SMALL.value)
    dut._log.info(f"build with SMALL = {small}")
    rng = random.Random(6)
    words = [rng.getrandbits(32) for _ in range(256)]
    for addr, w in enumerate(words):
        dut.tbl_req.value = (1 << 47) | (1 << 46) | (8 << 42) | (addr << 32) | w
        await RisingEdge(dut.clk)
    reqs = [(8, a) for a in range(256)] + [(8, 256), (3, 5)]
    seen = []
    for req in reqs + [None, None]:
        dut.tbl_req.value = ((1 << 47) | (req[0] << 42) | (req[1] << 32)) if req else 0
        await ReadOnly()
        seen.append(int(dut.demap_ctrl_tbl_rdata.value))
        await RisingEdge(dut.clk)
    for n, req in enumerate(reqs):
        if small or req[0] != 8 or req[1] >= 256:
            expect = 0
        else:
            expect = words[req[1]] & 0xFFFF
        assert seen[n + 2] == expect, f"table {req}: got {seen[n + 2]:#x} expected {expect:#x}"
    assert assertion_failures(dut) == 0


@cocotb.test()
async def frame_start_realign(dut):
    """A frame start inside a 64QAM codeword of unchanged mode realigns: the
    partial codeword is dropped and the next one carries disc."""
    await start(dut)
    rng = random.Random(7)
    syms = (make_symbols(rng, 700, QAM_64, RATE_08, frame_start_every=3744)
            + make_symbols(rng, 1248 * 2, QAM_64, RATE_08, frame_start_every=3744))
    framer = model.Framer()
    for s in syms:
        framer.push(s["re"], s["im"], s["csi"], s["qam"], s["rate"], s["frame_start"], s["disc"])
    assert framer.dropped == 1 and len(framer.complete) == 2
    beats, dropped = await stream(dut, syms, rng)
    assert dropped == 1
    assert check_stream(beats, framer) == 2
    complete = [s for s in split_codewords(beats) if len(s) == CW_BEATS]
    assert complete[0][0]["disc"] == 1 and complete[1][0]["disc"] == 0
    assert assertion_failures(dut) == 0


@cocotb.test()
async def nr_codewords(dut):
    """4QAM-NR over the loaded codebook: one codeword across two frames (a
    frame start at its midpoint), a partial one cut by a change to 16QAM, then
    a 16QAM codeword. The small build consumes NR symbols without output."""
    await start(dut)
    small = int(dut.SMALL.value)
    rng = random.Random(8)
    book = [rng.getrandbits(16) for _ in range(256)]
    await load_nr_book(dut, book)
    nr_syms, info = make_nr_symbols(rng, 936 + 100, RATE_04, book)
    syms = nr_syms + make_symbols(rng, 1872, QAM_16, RATE_06, frame_start_every=3744)
    framer = model.Framer(book=None if small else book)
    for s in syms:
        framer.push(s["re"], s["im"], s["csi"], s["qam"], s["rate"], s["frame_start"], s["disc"])
    beats, dropped = await stream(dut, syms, rng, valid_prob=0.8, ready_prob=0.7,
                                  watchdog=400000)
    assert dropped == framer.dropped
    n = check_stream(beats, framer)
    if small:
        assert n == 1 and dropped == 0
    else:
        assert n == 2 and dropped == 1
        first = framer.complete[0]["llr"]
        bits = [(info[g] >> b) & 1 for g in range(936) for b in range(8)]
        wrong = sum((llr <= 0) != (bit == 1) for llr, bit in zip(first, bits))
        dut._log.info(f"NR hard decisions wrong: {wrong} of {len(bits)}")
        assert wrong < len(bits) // 100
    assert assertion_failures(dut) == 0


@cocotb.test()
async def nr_phase_switch(dut):
    """After phase_fail_count failed codewords the next NR codeword starts at
    the next frame that begins at a codeword midpoint: the half codeword is
    dropped, phase_switch and cw_dropped pulse and the new codeword carries
    disc. The small build never switches."""
    await start(dut)
    small = int(dut.SMALL.value)
    dut.cfg_demap.value = 2
    rng = random.Random(9)
    book = [rng.getrandbits(16) for _ in range(256)]
    await load_nr_book(dut, book)
    syms, _ = make_nr_symbols(rng, 3 * 468, RATE_08, book)
    framer = model.Framer(book=None if small else book)
    for s in syms[:3744]:
        framer.push(s["re"], s["im"], s["csi"], s["qam"], s["rate"], s["frame_start"], s["disc"])
    beats, dropped = await stream(dut, syms[:3744], rng, watchdog=400000)

    # one good and two failed codewords reported by the decoder
    await report_codewords(dut, (0, 1, 1))
    if not small:
        framer.switch_pending = True

    for s in syms[3744:]:
        framer.push(s["re"], s["im"], s["csi"], s["qam"], s["rate"], s["frame_start"], s["disc"])
    rest = []
    cocotb.start_soon(count_phase_switch(dut, rest))
    more, more_dropped = await stream(dut, syms[3744:], rng, watchdog=800000)
    beats += more
    dropped += more_dropped
    assert dropped == framer.dropped
    assert sum(rest) == framer.phase_switches
    if small:
        assert check_stream(beats, framer) == 0 and dropped == 0
    else:
        assert framer.phase_switches == 1 and dropped == 1
        assert check_stream(beats, framer) == 1
        complete = [s for s in split_codewords(beats) if len(s) == CW_BEATS]
        assert complete[0][0]["disc"] == 1
    assert assertion_failures(dut) == 0


async def report_codewords(dut, fails):
    """One decoder result per cycle, failed where the entry is 1."""
    for fail in fails:
        dut.ldpc_demap_cw_done.value = 1
        dut.ldpc_demap_cw_fail.value = fail
        await RisingEdge(dut.clk)
    dut.ldpc_demap_cw_done.value = 0
    dut.ldpc_demap_cw_fail.value = 0
    await RisingEdge(dut.clk)


async def count_phase_switch(dut, record):
    await RisingEdge(dut.clk)
    while True:
        await FallingEdge(dut.clk)
        record.append(int(dut.demap_ctrl_evt.value) & 1)


@cocotb.test()
async def qam32_codewords(dut):
    """32QAM over three frames: codewords straddle symbols and frames, the
    odd frame starts at a codeword midpoint without a realignment, and every
    codeword is bit-exact with the reference. The small build consumes the
    symbols with no output."""
    await start(dut)
    small = int(dut.SMALL.value)
    rng = random.Random(21)
    syms = make_symbols(rng, 3 * 3744, QAM_32, RATE_06, frame_start_every=3744)
    framer = model.Framer(small=small)
    for s in syms:
        framer.push(s["re"], s["im"], s["csi"], s["qam"], s["rate"], s["frame_start"], s["disc"])
    assert len(framer.complete) == (0 if small else 7)
    if framer.in_cw:
        # the half codeword left open at the end leaves its whole beats
        framer.partial.append(framer.current)
    beats, dropped = await stream(dut, syms, rng, first_cycle=True, watchdog=400000)
    assert check_stream(beats, framer) == len(framer.complete)
    assert dropped == framer.dropped == 0
    assert assertion_failures(dut) == 0


@cocotb.test()
async def qam32_phase_switch(dut):
    """A 32QAM phase switch: after the failed codewords the next frame that
    starts at a codeword midpoint starts a new codeword, the half codeword is
    dropped and counted, and the new codeword carries disc."""
    await start(dut)
    small = int(dut.SMALL.value)
    dut.cfg_demap.value = 2
    rng = random.Random(22)
    syms = make_symbols(rng, 3 * 3744, QAM_32, RATE_04, frame_start_every=3744)
    framer = model.Framer(small=small)
    for s in syms[:3744]:
        framer.push(s["re"], s["im"], s["csi"], s["qam"], s["rate"], s["frame_start"], s["disc"])
    beats, dropped = await stream(dut, syms[:3744], rng, watchdog=400000)

    await report_codewords(dut, (1, 1))
    if not small:
        framer.switch_pending = True

    for s in syms[3744:]:
        framer.push(s["re"], s["im"], s["csi"], s["qam"], s["rate"], s["frame_start"], s["disc"])
    switches = []
    cocotb.start_soon(count_phase_switch(dut, switches))
    more, more_dropped = await stream(dut, syms[3744:], rng, watchdog=800000)
    beats += more
    dropped += more_dropped
    assert dropped == framer.dropped
    assert sum(switches) == framer.phase_switches
    assert check_stream(beats, framer) == len(framer.complete)
    if not small:
        assert framer.phase_switches == 1 and dropped == 1
        starts = [n for n, s in enumerate(split_codewords(beats)) if s[0]["disc"]]
        assert len(starts) == 2, f"disc on codewords {starts}"
    assert assertion_failures(dut) == 0


@cocotb.test()
async def phase_search_skips_older_codewords(dut):
    """Failed results of codewords that began before a phase switch are not
    counted, nor are results while a switch is pending. With
    phase_fail_count 2 the second switch then waits for two failures of
    codewords of the new phase, and falls three frames after the first."""
    await start(dut)
    small = int(dut.SMALL.value)
    dut.cfg_demap.value = 2
    rng = random.Random(23)
    frame = 3744
    # The last part ends on a whole beat, so that the unit can go idle
    syms = make_symbols(rng, 6 * frame + 96, QAM_32, RATE_04, frame_start_every=frame)
    framer = model.Framer(small=small, fail_count=2)
    switches = []
    cocotb.start_soon(count_phase_switch(dut, switches))
    beats, dropped = [], 0
    marks = []

    # Results after each frame, all failed
    plan = ((0, 1), (1, 1), (2, 3), (3, 3), (4, 1), (5, 0))
    for index, fails in plan:
        part = syms[index * frame:(index + 1) * frame]
        for s in part:
            framer.push(s["re"], s["im"], s["csi"], s["qam"], s["rate"], s["frame_start"],
                        s["disc"])
        more, more_dropped = await stream(dut, part, rng, watchdog=400000)
        beats += more
        dropped += more_dropped
        marks.append((framer.phase_switches, sum(switches)))
        await report_codewords(dut, (1,) * fails)
        for _ in range(fails):
            framer.decoded(True)
    part = syms[6 * frame:]
    for s in part:
        framer.push(s["re"], s["im"], s["csi"], s["qam"], s["rate"], s["frame_start"], s["disc"])
    more, more_dropped = await stream(dut, part, rng, watchdog=400000)
    beats += more
    dropped += more_dropped
    marks.append((framer.phase_switches, sum(switches)))
    if framer.in_cw:
        framer.partial.append(framer.current)

    dut._log.info(f"phase switches after each frame (model, design): {marks}")
    assert all(want == got for want, got in marks), marks
    assert dropped == framer.dropped
    assert check_stream(beats, framer) == len(framer.complete)
    if not small:
        assert [want for want, _ in marks] == [0, 0, 0, 1, 1, 1, 2], marks
    assert assertion_failures(dut) == 0


async def send_back_to_back(dut, syms):
    """Offers the symbols one after another until each is taken, and returns
    the number of beats offered to the decoder meanwhile."""
    beats = 0
    for sym in syms:
        dut.tdi_demap_data.value = pack_symbol(sym)
        dut.tdi_demap_valid.value = 1
        while True:
            await ReadOnly()
            taken = int(dut.demap_tdi_ready.value)
            beats += int(dut.demap_ldpc_valid.value)
            await RisingEdge(dut.clk)
            if taken:
                break
    dut.tdi_demap_valid.value = 0
    return beats


@cocotb.test()
async def stop_empties_gearbox(dut):
    """Enable cleared with four LLRs in the gearbox: symbols offered while
    stopped are taken and dropped, no beat leaves, the unit goes idle, and
    after the restart a new stream decodes bit-exact with its first codeword
    flagged."""
    await start(dut)
    rng = random.Random(17)
    enabled = 1 << (len(dut.cfg_rx) - 1)
    dut.ldpc_demap_ready.value = 1

    # 1,259 16QAM symbols leave 629 beats and four LLRs behind
    head = make_symbols(rng, 1259, QAM_16, RATE_06, frame_start_every=3744)
    beats = await send_back_to_back(dut, head)
    for _ in range(40):
        await ReadOnly()
        beats += int(dut.demap_ldpc_valid.value)
        await RisingEdge(dut.clk)
    assert beats == 629, f"{beats} beats before the stop"
    assert not int(dut.demap_ctrl_idle.value), "gearbox empty before the stop"

    dut.cfg_rx.value = 0
    for sym in make_symbols(rng, 50, QAM_16, RATE_06):
        dut.tdi_demap_data.value = pack_symbol(sym)
        dut.tdi_demap_valid.value = 1
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.demap_tdi_ready.value), "a symbol was held while stopped"
        assert not int(dut.demap_ldpc_valid.value), "a beat left while stopped"
        await RisingEdge(dut.clk)
    dut.tdi_demap_valid.value = 0
    await ClockCycles(dut.clk, 20)
    await ReadOnly()
    assert int(dut.demap_ctrl_idle.value), "not idle after the stop"
    assert not int(dut.demap_ldpc_valid.value)

    await RisingEdge(dut.clk)
    dut.cfg_rx.value = enabled
    syms = make_symbols(rng, 2 * 3744, QAM_16, RATE_06, frame_start_every=3744)
    framer = model.Framer()
    for s in syms:
        framer.push(s["re"], s["im"], s["csi"], s["qam"], s["rate"], s["frame_start"], s["disc"])
    beats, dropped = await stream(dut, syms, rng)
    assert check_stream(beats, framer) == len(framer.complete) == 4
    assert dropped == 0
    assert beats[0]["disc"] == 1, "first codeword after the stop carries disc"
    assert assertion_failures(dut) == 0


@cocotb.test()
async def stop_clears_nr_group(dut):
    """Enable cleared with an NR group in decoding and three symbols of the
    next group collected: the unit goes idle within 20 cycles. A stop of one
    cycle with 16QAM symbols in the input queue and the LLR pipeline drops
    them. After each stop nothing of the earlier symbols leaves, and a new
    stream of an NR codeword and two 16QAM codewords is bit-exact with its
    first codeword flagged. The small build consumes the NR symbols."""
    await start(dut)
    small = int(dut.SMALL.value)
    rng = random.Random(23)
    enabled = 1 << (len(dut.cfg_rx) - 1)
    book = [rng.getrandbits(16) for _ in range(256)]
    await load_nr_book(dut, book)
    dut.ldpc_demap_ready.value = 1

    # Ten NR groups and three symbols of the eleventh, then a stop
    head, _ = make_nr_symbols(rng, 11, RATE_04, book)
    await send_back_to_back(dut, head[:83])
    dut.cfg_rx.value = 0
    for _ in range(20):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.demap_ctrl_idle.value), "not idle 20 cycles after the stop"
    assert not int(dut.demap_ldpc_valid.value)

    # A one-cycle stop right after 16QAM symbols were taken
    await RisingEdge(dut.clk)
    dut.cfg_rx.value = enabled
    await send_back_to_back(dut, make_symbols(rng, 40, QAM_16, RATE_06))
    dut.cfg_rx.value = 0
    await RisingEdge(dut.clk)
    dut.cfg_rx.value = enabled
    for _ in range(40):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.demap_ctrl_idle.value), "not idle after the one-cycle stop"
    await RisingEdge(dut.clk)

    nr_syms, _ = make_nr_symbols(rng, 936, RATE_04, book)
    syms = nr_syms + make_symbols(rng, 3744, QAM_16, RATE_06, frame_start_every=3744)
    framer = model.Framer(book=None if small else book)
    for s in syms:
        framer.push(s["re"], s["im"], s["csi"], s["qam"], s["rate"], s["frame_start"], s["disc"])
    beats, dropped = await stream(dut, syms, rng, valid_prob=0.9, ready_prob=0.8,
                                  watchdog=400000)
    assert dropped == framer.dropped == 0
    assert check_stream(beats, framer) == len(framer.complete) == (2 if small else 3)
    assert beats[0]["disc"] == 1, "first codeword after the stop carries disc"
    assert assertion_failures(dut) == 0

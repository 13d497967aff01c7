# ============================================================================
# test_eq.py : equalizer and frequency deinterleaver against the reference
# ============================================================================

import os
import random
import sys

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

sys.path.insert(0, os.path.join(os.environ.get("DLD_ROOT", "."), "dv", "model"))
from dld_model import constellation  # noqa: E402
from dld_model import eq as model  # noqa: E402

BODY_LEN = model.BODY_LEN
SI_LEN = model.SI_LEN
DATA_LEN = BODY_LEN - SI_LEN

STEP_H_READ = 0
STEP_SLICE = 1
STEP_MUL_H = 2
STEP_MUL_W = 3
STEP_OUTPUT = 4
TBL_SI = 3
TBL_PERM0 = 4
QAM_4NR, QAM_4, QAM_16, QAM_32, QAM_64 = 0, 1, 2, 3, 4
RATE_06, RATE_08 = 1, 2
CHANNEL_GAIN = 400.0
DFT_GAIN = np.sqrt(BODY_LEN)
STEP_WATCHDOG = 40000


# ----------------------------------------------------------------------------
# Block-floating stimulus
# ----------------------------------------------------------------------------
def block_exp(z, bits=15):
    """Smallest exponent that fits z in signed 16 bits."""
    peak = max(np.max(np.abs(z.real)), np.max(np.abs(z.imag)))
    return int(np.ceil(np.log2(peak / (2 ** bits - 1))))


def to_int16(z, exp):
    """16-bit mantissas of z with block exponent exp."""
    scaled = z / (2.0 ** exp)
    re = np.clip(np.round(scaled.real), -32768, 32767).astype(int)
    im = np.clip(np.round(scaled.imag), -32768, 32767).astype(int)
    return [(int(a), int(b)) for a, b in zip(re, im)]


def valid_bits(sc):
    return [entry["valid"] for entry in sc.mapping]


# ----------------------------------------------------------------------------
# Field packing
# ----------------------------------------------------------------------------
def pack_mode(carrier, qam, rate, tdi_m):
    return (carrier << 15) | (qam << 12) | (rate << 10) | tdi_m


def pack_cfg_rx(enable=1, auto=1, mode=0):
    return (enable << 21) | (auto << 20) | mode


def pack_tbl(valid, write, sel, addr, wdata):
    return (valid << 47) | (write << 46) | (sel << 42) | (addr << 32) | (wdata & 0xFFFFFFFF)


def pack_cplx(re, im):
    return ((re & 0xFFFF) << 16) | (im & 0xFFFF)


def signed(v, bits):
    return v - (1 << bits) if v >> (bits - 1) else v


def unpack_tdi(v):
    return {
        "re": signed((v >> 52) & 0x3FFF, 14),
        "im": signed((v >> 38) & 0x3FFF, 14),
        "csi": (v >> 34) & 0xF,
        "frame_start": (v >> 33) & 1,
        "frame_num": (v >> 17) & 0xFFFF,
        "mode": (v >> 1) & 0xFFFF,
        "disc": v & 1,
    }


def map_word(entry):
    return (entry["valid"] << 31) | (entry["tdi_m"] << 16) | (entry["rate"] << 4) | entry["qam"]


# ----------------------------------------------------------------------------
# Scenario
# ----------------------------------------------------------------------------
class Scenario:
    """Tables, channel and transmitted frames made by the testbench."""

    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        rng = self.rng
        self.perm = [int(x) for x in rng.permutation(BODY_LEN)]
        self.patterns = [int.from_bytes(rng.bytes(9), "little") for _ in range(64)]
        self.mapping = []
        for p in range(64):
            self.mapping.append({
                "valid": int(p % 7 != 3),
                "qam": int(rng.integers(1, 5)),
                "rate": int(rng.integers(0, 3)),
                "tdi_m": int(rng.integers(1, 721)),
            })
        taps = {0: 1.0, 17: 0.5 * np.exp(1j), 140: 0.3j}
        k = np.arange(BODY_LEN)
        self.h_true = sum(a * np.exp(-2j * np.pi * k * n / BODY_LEN) for n, a in taps.items())

    def transmit(self, pattern, snr_db, qam=QAM_16):
        """Body of SI and data symbols of qam, its received spectrum and the
        noise variance in ring LSB^2."""
        rng = self.rng
        bits = self.patterns[pattern]
        body = np.zeros(BODY_LEN, complex)
        for s in range(SI_LEN):
            re = -1 if (bits >> (2 * s)) & 1 else 1
            im = -1 if (bits >> (2 * s + 1)) & 1 else 1
            body[s] = (re + 1j * im) / np.sqrt(2)
        if qam == QAM_16:
            levels = np.array([-3, -1, 1, 3]) / np.sqrt(10)
            body[SI_LEN:] = rng.choice(levels, DATA_LEN) + 1j * rng.choice(levels, DATA_LEN)
        else:
            body[SI_LEN:] = rng.choice(constellation.unit_points(qam), DATA_LEN)
        x = np.zeros(BODY_LEN, complex)
        x[self.perm] = body
        sigma2 = 10 ** (-snr_db / 10)
        noise = np.sqrt(sigma2 / 2) * (rng.standard_normal(BODY_LEN)
                                       + 1j * rng.standard_normal(BODY_LEN))
        # taps in sample LSB per unit symbol component, a body of unit
        # sample power, and an unnormalized forward transform
        h_real = CHANNEL_GAIN * self.h_true
        y_real = DFT_GAIN * (h_real * x + CHANNEL_GAIN * noise)
        noise_var = int(round(CHANNEL_GAIN ** 2 * sigma2))
        return body, y_real, noise_var


# ----------------------------------------------------------------------------
# Bus helpers
# ----------------------------------------------------------------------------
async def start(dut, cfg_rx, thresh=0):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns", impl="gpi").start())
    dut.rst_n.value = 0
    dut.cfg_rx.value = cfg_rx
    dut.cfg_eq.value = thresh
    dut.tbl_req.value = 0
    dut.load_en.value = 0
    dut.load_addr.value = 0
    dut.load_data.value = 0
    dut.result_exp.value = 0
    dut.step_valid.value = 0
    dut.step.value = 0
    dut.frame.value = 0
    dut.noise_var.value = 0
    dut.xf_eq_rmw_valid.value = 0
    dut.xf_eq_rmw_data.value = 0
    dut.xf_eq_rmw_ready.value = 0
    dut.tdi_fdi_ready.value = 0
    await ClockCycles(dut.clk, 4)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


async def write_tables(dut, sc):
    writes = []
    for p, bits in enumerate(sc.patterns):
        for w in range(3):
            writes.append((TBL_SI, 4 * p + w, (bits >> (32 * w)) & 0xFFFFFFFF))
        writes.append((TBL_SI, 256 + p, map_word(sc.mapping[p])))
    for j, k in enumerate(sc.perm):
        writes.append((TBL_PERM0 + j // 1024, j % 1024, k))
    for sel, addr, data in writes:
        dut.tbl_req.value = pack_tbl(1, 1, sel, addr, data)
        await RisingEdge(dut.clk)
    dut.tbl_req.value = 0
    await RisingEdge(dut.clk)


async def read_table(dut, requests):
    """Issue reads back to back; returns the words seen two cycles later."""
    results = []
    pending = list(requests) + [None, None]
    history = []
    for req in pending:
        dut.tbl_req.value = pack_tbl(1, 0, req[0], req[1], 0) if req else 0
        await ReadOnly()
        history.append((int(dut.eq_ctrl_tbl_rdata.value), int(dut.fdi_ctrl_tbl_rdata.value)))
        await RisingEdge(dut.clk)
    for i in range(len(requests)):
        results.append(history[i + 2])
    return results


async def load_engine(dut, values_by_carrier, exp):
    """Place carrier k at its forward-output location."""
    by_addr = [None] * BODY_LEN
    for k, v in enumerate(values_by_carrier):
        by_addr[model.phys_addr(k)] = v
    for a, (re, im) in enumerate(by_addr):
        dut.load_en.value = 1
        dut.load_addr.value = a
        dut.load_data.value = pack_cplx(re, im)
        await RisingEdge(dut.clk)
    dut.load_en.value = 0
    dut.result_exp.value = exp & 0x3F
    await RisingEdge(dut.clk)


async def load_received(dut, y_real, noise_var, exp_shift=0):
    """Quantize a received body in block floating point, load it into the
    engine with its noise variance, and return the words and exponent."""
    ey = block_exp(y_real) + exp_shift
    y_int = to_int16(y_real, ey)
    dut.noise_var.value = noise_var
    await load_engine(dut, y_int, ey)
    return y_int, ey


async def run_step(dut, step, frame_num=0, lost=False, ready_prob=1.0, rng=None,
                   reads=None, abort_after=None):
    """Pulse one step and run until done. Returns outputs and event pulses."""
    rng = rng or random.Random(1)
    dut.frame.value = ((frame_num & 0xFFFF) << 1) | int(lost)
    dut.step.value = step
    dut.step_valid.value = 1
    await RisingEdge(dut.clk)
    dut.step_valid.value = 0
    out = []
    events = {"si_ok": 0, "si_fail": 0, "frame_done": 0}
    cycles = 0
    clk = dut.clk
    tdi_ready = dut.tdi_fdi_ready
    tdi_valid = dut.fdi_tdi_valid
    tdi_data = dut.fdi_tdi_data
    xf_rd_en = dut.fdi_xf_rd_en
    xf_rd_addr = dut.fdi_xf_rd_addr
    ctrl_evt = dut.eq_ctrl_evt
    fseq_done = dut.eq_fseq_done

    # The ready line is written only when it changes, to save a call into
    # the simulator on most cycles
    shown = None
    while True:
        ready = int(rng.random() < ready_prob)
        if ready != shown:
            tdi_ready.value = ready
            shown = ready
        await ReadOnly()
        if ready and int(tdi_valid.value):
            out.append(unpack_tdi(int(tdi_data.value)))
        if reads is not None and int(xf_rd_en.value):
            reads.append(int(xf_rd_addr.value))
        evt = int(ctrl_evt.value)
        if evt:
            events["si_fail"] += (evt >> 2) & 1
            events["si_ok"] += (evt >> 1) & 1
            events["frame_done"] += evt & 1
        done = int(fseq_done.value)
        await RisingEdge(clk)
        cycles += 1
        if done or (abort_after is not None and cycles >= abort_after):
            break
        assert cycles < STEP_WATCHDOG, f"step {step} did not finish"
    # drain the two-entry output buffer and collect the trailing event
    for _ in range(6):
        dut.tdi_fdi_ready.value = 1
        await ReadOnly()
        if int(dut.fdi_tdi_valid.value):
            out.append(unpack_tdi(int(dut.fdi_tdi_data.value)))
        events["frame_done"] += int(dut.eq_ctrl_evt.value) & 1
        await RisingEdge(dut.clk)
    dut.tdi_fdi_ready.value = 0
    return out, events, cycles


async def load_channel(dut, sc, exp_offset=0):
    cfr = CHANNEL_GAIN * sc.h_true
    e_cfr = block_exp(cfr) + exp_offset
    cfr_int = to_int16(cfr, e_cfr)
    await load_engine(dut, cfr_int, e_cfr)
    _, _, cycles = await run_step(dut, STEP_H_READ)
    h_store, store_shift = model.h_store(cfr_int)
    return h_store, e_cfr + store_shift, cycles


def check_frame(out, expected, frame_num, mode, disc):
    assert len(out) == DATA_LEN, f"{len(out)} data symbols, expected {DATA_LEN}"
    for j, o in enumerate(out):
        re, im, csi = expected.syms[SI_LEN + j]
        assert (o["re"], o["im"], o["csi"]) == (re, im, csi), \
            f"data symbol {j}: got {o['re']},{o['im']},{o['csi']} expected {re},{im},{csi}"
        assert o["frame_start"] == int(j == 0), f"frame_start on symbol {j}"
        assert o["frame_num"] == frame_num
        assert o["mode"] == mode, f"mode {o['mode']:#x} expected {mode:#x}"
        assert o["disc"] == int(j == 0 and disc), f"disc on symbol {j}"


def assertion_failures(dut):
    return (int(dut.u_eq.u_eq_checker.failures.value)
            + int(dut.u_eq.u_mmse.u_recip.u_recip_checker.failures.value)
            + int(dut.u_fdi.u_fdi_checker.failures.value))


def mer_db(out, body):
    z = np.array([o["re"] + 1j * o["im"] for o in out]) / 4096
    err = z - body[SI_LEN:]
    return 10 * np.log10(np.mean(np.abs(body[SI_LEN:]) ** 2) / np.mean(np.abs(err) ** 2))


MANUAL_MODE = pack_mode(0, QAM_64, RATE_08, 720)


def mode_of(sc, pattern, carrier=0):
    e = sc.mapping[pattern]
    return pack_mode(carrier, e["qam"], e["rate"], e["tdi_m"])


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
def checked(test):
    """Fails the test when a bound checker saw a failed assertion."""
    async def wrapper(dut):
        await test(dut)
        assert assertion_failures(dut) == 0, "bound checker assertions failed"
    wrapper.__name__ = test.__name__
    wrapper.__qualname__ = test.__qualname__
    wrapper.__doc__ = test.__doc__
    return wrapper


@cocotb.test()
@checked
async def table_readback(dut):
    """SI patterns, SI mode map and permutation read back; holes read zero."""
    await start(dut, pack_cfg_rx(enable=0, mode=MANUAL_MODE))
    sc = Scenario(1)
    await write_tables(dut, sc)
    reqs = []
    expect = []
    for p in range(64):
        for w in range(4):
            reqs.append((TBL_SI, 4 * p + w))
            expect.append(((sc.patterns[p] >> (32 * w)) & 0xFFFFFFFF if w < 3 else 0, 0))
        reqs.append((TBL_SI, 256 + p))
        expect.append((map_word(sc.mapping[p]), 0))
    reqs.append((TBL_SI, 320))
    expect.append((0, 0))
    for j in list(range(0, BODY_LEN, 7)) + [BODY_LEN - 1]:
        reqs.append((TBL_PERM0 + j // 1024, j % 1024))
        expect.append((0, sc.perm[j]))
    reqs.append((TBL_PERM0 + 3, 1023))
    expect.append((0, 0))
    got = await read_table(dut, reqs)
    for r, g, e in zip(reqs, got, expect):
        assert g == e, f"table {r}: got {g} expected {e}"

    # table writes in the first cycle after a reset ends
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    dut.rst_n.value = 1
    dut.tbl_req.value = pack_tbl(1, 1, TBL_SI, 4 * 7 + 1, 0x5A5A1234)
    await RisingEdge(dut.clk)
    dut.tbl_req.value = pack_tbl(1, 1, TBL_PERM0 + 2, 5, 0x0ABC)
    await RisingEdge(dut.clk)
    dut.tbl_req.value = 0
    got = await read_table(dut, [(TBL_SI, 4 * 7 + 1), (TBL_PERM0 + 2, 5)])
    assert got == [(0x5A5A1234, 0), (0, 0x0ABC)], got


@cocotb.test()
@checked
async def frames_auto_mode(dut):
    """MMSE output, CSI, deinterleaving and SI mode against the reference, with
    tdi backpressure, and a second frame whose body exponent differs (DR-05)."""
    sc = Scenario(2)
    tx_pattern = 37
    sc.mapping[tx_pattern] = {"valid": 1, "qam": QAM_16, "rate": RATE_06, "tdi_m": 240}
    await start(dut, pack_cfg_rx(mode=MANUAL_MODE), thresh=20000)
    await write_tables(dut, sc)
    h_store, h_exp, _ = await load_channel(dut, sc)
    rng = random.Random(5)
    first_out = None
    for frame, (exp_shift, ready_prob) in enumerate([(0, 0.5), (2, 0.3)]):
        body, y_real, noise_var = sc.transmit(tx_pattern, snr_db=25)
        if frame == 1:
            body, y_real = first_body, first_y
        y_int, ey = await load_received(dut, y_real, noise_var, exp_shift)
        expected = model.Frame(h_store, h_exp, y_int, ey, noise_var, sc.perm)
        reads = []
        out, events, cycles = await run_step(dut, STEP_OUTPUT, frame_num=10 + frame,
                                             ready_prob=ready_prob, rng=rng, reads=reads)
        assert reads == [model.phys_addr(k) for k in sc.perm], "engine read addresses"
        si_syms = [s[:2] for s in expected.syms[:SI_LEN]]
        found, best = model.si_decide(si_syms, sc.patterns, valid_bits(sc), 20000)
        assert found and best == tx_pattern
        assert events == {"si_ok": 1, "si_fail": 0, "frame_done": 1}, events
        check_frame(out, expected, 10 + frame, mode_of(sc, tx_pattern), disc=(frame == 0))
        status = int(dut.eq_ctrl_status.value)
        assert (status >> 16) & 1 == 1, "si_lock"
        assert status & 0xFFFF == mode_of(sc, tx_pattern)
        mer = mer_db(out, body)
        await ClockCycles(dut.clk, 12)
        status = int(dut.eq_ctrl_status.value)
        mer_rtl = (status >> 17) & 0xFFFF
        data = [(o["re"], o["im"]) for o in out]
        assert mer_rtl == model.mer_db_q8(data, QAM_16), \
            f"MER register {mer_rtl} expected {model.mer_db_q8(data, QAM_16)}"
        dut._log.info(f"frame {frame}: body exponent {ey}, {cycles} cycles, MER {mer:.2f} dB "
                      f"against the sent symbols, MER register {mer_rtl / 256:.2f} dB")
        assert mer > 22.0, f"MER {mer:.2f} dB"
        if frame == 0:
            first_body, first_y, first_out = body, y_real, out
        else:
            # same received frame at a body exponent larger by two
            diff = [abs(a["re"] - b["re"]) + abs(a["im"] - b["im"])
                    for a, b in zip(out, first_out)]
            assert max(diff) <= 16, f"exponent change moved symbols by {max(diff)} LSB"
    assert int(dut.eq_ctrl_idle.value) == 1


@cocotb.test()
@checked
async def float_reference(dut):
    """Equalized symbols within the stated quantization of a floating-point MMSE."""
    sc = Scenario(3)
    await start(dut, pack_cfg_rx(mode=MANUAL_MODE))
    await write_tables(dut, sc)
    h_store, h_exp, _ = await load_channel(dut, sc)
    body, y_real, noise_var = sc.transmit(5, snr_db=25)
    y_int, ey = await load_received(dut, y_real, noise_var)
    out, _, _ = await run_step(dut, STEP_OUTPUT, frame_num=1)
    h = np.array([complex(*v) for v in h_store]) * 2.0 ** h_exp
    y = np.array([complex(*v) for v in y_int]) * 2.0 ** ey
    z = y * np.conj(h) / (DFT_GAIN * (np.abs(h) ** 2 + noise_var))
    z_data = z[sc.perm][SI_LEN:]
    got = np.array([o["re"] + 1j * o["im"] for o in out]) / 4096
    inside = np.maximum(np.abs(z_data.real), np.abs(z_data.imag)) < 1.99
    err = np.abs(got - z_data)[inside]
    rel = err / np.maximum(np.abs(z_data[inside]), 0.25)
    dut._log.info(f"max error {err.max():.5f}, max relative {rel.max():.5f}")
    assert rel.max() < 2 ** -7, "equalizer error above the quantization bound"
    sat = ~inside
    assert np.all(np.maximum(np.abs(got[sat].real), np.abs(got[sat].imag)) > 1.9)


@cocotb.test()
@checked
async def small_cfr_words(dut):
    """CFR words near 2^9, as a sparse impulse response leaves them after the
    engine's second pass: the store keeps them unshifted, and the symbols are
    bit-exact and within 0.5 dB of the MER of a full-scale CFR."""
    sc = Scenario(12)
    await start(dut, pack_cfg_rx(auto=0, mode=MANUAL_MODE))
    await write_tables(dut, sc)
    mers = []
    for exp_offset in (0, 6):
        h_store, h_exp, _ = await load_channel(dut, sc, exp_offset=exp_offset)
        body, y_real, noise_var = sc.transmit(9, snr_db=25)
        y_int, ey = await load_received(dut, y_real, noise_var)
        expected = model.Frame(h_store, h_exp, y_int, ey, noise_var, sc.perm)
        out, _, _ = await run_step(dut, STEP_OUTPUT, frame_num=1 + exp_offset)
        check_frame(out, expected, 1 + exp_offset, MANUAL_MODE, disc=True)
        mers.append(mer_db(out, body))
        dut._log.info(f"CFR exponent offset {exp_offset}: store exponent {h_exp}, "
                      f"MER {mers[-1]:.2f} dB")
    assert mers[1] > mers[0] - 0.5, f"MER {mers[1]:.2f} dB with small CFR words"


@cocotb.test()
@checked
async def si_fail_and_manual(dut):
    """Below threshold: si_fail and previous mode kept. Manual mode ignores SI.
    Noise 20 dB above the signal passes the lowest threshold but stays below
    half the magnitude sum, so it fails too."""
    sc = Scenario(4)
    await start(dut, pack_cfg_rx(mode=MANUAL_MODE), thresh=20000)
    await write_tables(dut, sc)
    h_store, h_exp, _ = await load_channel(dut, sc)
    plan = [
        # (threshold, auto, pattern, expect found, expected mode, SNR in dB)
        (0xFFFF, 1, 12, False, MANUAL_MODE, 25),
        (20000, 1, 12, True, mode_of(sc, 12), 25),
        (0xFFFF, 1, 20, False, mode_of(sc, 12), 25),
        (1, 1, 20, False, mode_of(sc, 12), -20),
        (20000, 0, 20, True, MANUAL_MODE, 25),
    ]
    for n, (thresh, auto, pattern, found, mode, snr_db) in enumerate(plan):
        dut.cfg_eq.value = thresh
        dut.cfg_rx.value = pack_cfg_rx(auto=auto, mode=MANUAL_MODE)
        _, y_real, noise_var = sc.transmit(pattern, snr_db=snr_db)
        noise_var = min(noise_var, 0xFFFF)
        y_int, ey = await load_received(dut, y_real, noise_var)
        expected = model.Frame(h_store, h_exp, y_int, ey, noise_var, sc.perm)
        out, events, _ = await run_step(dut, STEP_OUTPUT, frame_num=100 + n)
        si_syms = [s[:2] for s in expected.syms[:SI_LEN]]
        m_found, m_best = model.si_decide(si_syms, sc.patterns, valid_bits(sc), thresh)
        assert m_found == found and (not found or m_best == pattern)
        assert events["si_ok"] == int(found) and events["si_fail"] == int(not found), events
        check_frame(out, expected, 100 + n, mode, disc=(n == 0))
        status = int(dut.eq_ctrl_status.value)
        assert (status >> 16) & 1 == int(found)


@cocotb.test()
@checked
async def lost_frame(dut):
    """A lost frame leaves as erasures (zero symbol, CSI 0) with the previous mode."""
    sc = Scenario(6)
    await start(dut, pack_cfg_rx(mode=MANUAL_MODE), thresh=20000)
    await write_tables(dut, sc)
    h_store, h_exp, _ = await load_channel(dut, sc)
    _, y_real, noise_var = sc.transmit(30, snr_db=25)
    y_int, ey = await load_received(dut, y_real, noise_var)
    await run_step(dut, STEP_OUTPUT, frame_num=7)
    out, events, _ = await run_step(dut, STEP_OUTPUT, frame_num=8, lost=True, ready_prob=0.7)
    assert events == {"si_ok": 0, "si_fail": 0, "frame_done": 1}, events
    assert len(out) == DATA_LEN
    assert all((o["re"], o["im"], o["csi"]) == (0, 0, 0) for o in out)
    assert all(o["mode"] == mode_of(sc, 30) for o in out)
    assert out[0]["frame_start"] == 1 and out[0]["disc"] == 0


@cocotb.test()
@checked
async def reset_mid_frame(dut):
    """Reset during an output step, then H_READ in the first cycle after reset and
    a clean frame."""
    sc = Scenario(7)
    await start(dut, pack_cfg_rx(mode=MANUAL_MODE), thresh=20000)
    await write_tables(dut, sc)
    h_store, h_exp, _ = await load_channel(dut, sc)
    _, y_real, noise_var = sc.transmit(44, snr_db=25)
    y_int, ey = await load_received(dut, y_real, noise_var)
    await run_step(dut, STEP_OUTPUT, frame_num=3, ready_prob=0.5, abort_after=1500)
    dut.rst_n.value = 0
    await ReadOnly()
    assert int(dut.u_fdi.fdi_eq_ready.value) == 0
    await RisingEdge(dut.clk)
    assert int(dut.fdi_tdi_valid.value) == 0
    # the H exponent is reset with the unit, so H_READ runs again; the CFR is
    # placed in the engine model while eq and fdi are held in reset
    cfr = CHANNEL_GAIN * sc.h_true
    e_cfr = block_exp(cfr) - 1
    cfr_int = to_int16(cfr, e_cfr)
    await load_engine(dut, cfr_int, e_cfr)
    assert int(dut.u_fdi.fdi_eq_ready.value) == 0
    dut.rst_n.value = 1
    _, _, cycles = await run_step(dut, STEP_H_READ)
    assert cycles <= 2 * BODY_LEN + 16, f"H_READ took {cycles} cycles"
    h_store, store_shift = model.h_store(cfr_int)
    h_exp = e_cfr + store_shift
    await load_engine(dut, y_int, ey)
    expected = model.Frame(h_store, h_exp, y_int, ey, noise_var, sc.perm)
    out, events, _ = await run_step(dut, STEP_OUTPUT, frame_num=4, ready_prob=0.5)
    assert events["si_ok"] == 1
    check_frame(out, expected, 4, mode_of(sc, 44), disc=True)


@cocotb.test()
@checked
async def long_tdi_stall(dut):
    """tdi stalls for 20,000 cycles mid-frame: reads stop within the credit
    limit and every symbol arrives, in order and bit-exact."""
    sc = Scenario(8)
    tx_pattern = 9
    sc.mapping[tx_pattern]["valid"] = 1
    await start(dut, pack_cfg_rx(mode=MANUAL_MODE), thresh=20000)
    await write_tables(dut, sc)
    h_store, h_exp, _ = await load_channel(dut, sc)
    _, y_real, noise_var = sc.transmit(tx_pattern, snr_db=25)
    y_int, ey = await load_received(dut, y_real, noise_var)
    expected = model.Frame(h_store, h_exp, y_int, ey, noise_var, sc.perm)

    dut.frame.value = 50 << 1
    dut.step.value = STEP_OUTPUT
    dut.step_valid.value = 1
    await RisingEdge(dut.clk)
    dut.step_valid.value = 0
    out = []
    reads_in_stall = 0
    cycles = 0
    stall = range(1000, 21000)
    while True:
        ready = int(cycles not in stall)
        dut.tdi_fdi_ready.value = ready
        await ReadOnly()
        if int(dut.fdi_tdi_valid.value) and ready:
            out.append(unpack_tdi(int(dut.fdi_tdi_data.value)))
        if cycles in stall and cycles > stall.start + 100 and int(dut.fdi_xf_rd_en.value):
            reads_in_stall += 1
        done = int(dut.eq_fseq_done.value)
        await RisingEdge(dut.clk)
        cycles += 1
        if done:
            break
        assert cycles < 60000, "output step did not finish"
    for _ in range(4):
        dut.tdi_fdi_ready.value = 1
        await ReadOnly()
        if int(dut.fdi_tdi_valid.value):
            out.append(unpack_tdi(int(dut.fdi_tdi_data.value)))
        await RisingEdge(dut.clk)
    assert reads_in_stall == 0, f"{reads_in_stall} engine reads while tdi was stalled"
    check_frame(out, expected, 50, mode_of(sc, tx_pattern), disc=True)


@cocotb.test()
@checked
async def si_invalid_entry_and_gap(dut):
    """A pattern whose map entry is invalid is never chosen, and a gap in the
    frame number sets disc on the next frame."""
    sc = Scenario(9)
    sc.mapping[40]["valid"] = 0
    sc.mapping[41]["valid"] = 1
    await start(dut, pack_cfg_rx(mode=MANUAL_MODE), thresh=20000)
    await write_tables(dut, sc)
    h_store, h_exp, _ = await load_channel(dut, sc)
    for n, (pattern, frame_num) in enumerate([(41, 200), (40, 201), (41, 205)]):
        _, y_real, noise_var = sc.transmit(pattern, snr_db=25)
        y_int, ey = await load_received(dut, y_real, noise_var)
        expected = model.Frame(h_store, h_exp, y_int, ey, noise_var, sc.perm)
        out, events, _ = await run_step(dut, STEP_OUTPUT, frame_num=frame_num, ready_prob=0.8)
        si_syms = [s[:2] for s in expected.syms[:SI_LEN]]
        found, best = model.si_decide(si_syms, sc.patterns, valid_bits(sc), 20000)
        if pattern == 40:
            assert not found and best != 40
            assert events["si_fail"] == 1
            mode = mode_of(sc, 41)
        else:
            assert found and best == pattern
            assert events["si_ok"] == 1
            mode = mode_of(sc, pattern)
        check_frame(out, expected, frame_num, mode, disc=(n != 1))


@cocotb.test()
@checked
async def edge_carriers(dut):
    """Zero and near-zero channel values with zero noise: zero divisor, CSI
    limits and output saturation, bit-exact."""
    sc = Scenario(10)
    await start(dut, pack_cfg_rx(auto=0, mode=MANUAL_MODE))
    await write_tables(dut, sc)
    cfr = CHANNEL_GAIN * sc.h_true
    e_cfr = block_exp(cfr)
    cfr_int = to_int16(cfr, e_cfr)
    data_carriers = sc.perm[SI_LEN:]
    for k in data_carriers[:40]:
        cfr_int[k] = (0, 0)
    for n, k in enumerate(data_carriers[40:80]):
        cfr_int[k] = (8 + n, -(n % 5) * 4)
    await load_engine(dut, cfr_int, e_cfr)
    await run_step(dut, STEP_H_READ)
    h_store, store_shift = model.h_store(cfr_int)
    h_exp = e_cfr + store_shift
    _, y_real, _ = sc.transmit(3, snr_db=25)
    ey = block_exp(y_real)
    y_int = to_int16(y_real, ey)
    dut.noise_var.value = 0
    await load_engine(dut, y_int, ey)
    expected = model.Frame(h_store, h_exp, y_int, ey, 0, sc.perm)
    out, _, _ = await run_step(dut, STEP_OUTPUT, frame_num=1, ready_prob=0.9)
    check_frame(out, expected, 1, MANUAL_MODE, disc=True)
    syms = expected.syms[SI_LEN:]
    assert all(s == (0, 0, 0) for s in syms[:40]), "zero channel gives a zero symbol"
    assert any(abs(s[0]) == 8191 or s[0] == -8192 for s in syms[40:80]), "no saturation seen"
    assert all(s[2] == 15 for s in syms[80:]), "zero noise gives CSI 15"


@cocotb.test()
@checked
async def si_tie_lowest_index(dut):
    """Two valid patterns with the same bits tie, and the lower index wins."""
    sc = Scenario(11)
    sc.patterns[52] = sc.patterns[19]
    sc.mapping[19] = {"valid": 1, "qam": QAM_16, "rate": RATE_06, "tdi_m": 240}
    sc.mapping[52] = {"valid": 1, "qam": QAM_64, "rate": RATE_08, "tdi_m": 720}
    await start(dut, pack_cfg_rx(mode=MANUAL_MODE), thresh=20000)
    await write_tables(dut, sc)
    h_store, h_exp, _ = await load_channel(dut, sc)
    _, y_real, noise_var = sc.transmit(52, snr_db=25)
    y_int, ey = await load_received(dut, y_real, noise_var)
    expected = model.Frame(h_store, h_exp, y_int, ey, noise_var, sc.perm)
    out, events, _ = await run_step(dut, STEP_OUTPUT, frame_num=2)
    si_syms = [s[:2] for s in expected.syms[:SI_LEN]]
    assert model.si_decide(si_syms, sc.patterns, valid_bits(sc), 20000) == (True, 19)
    assert events["si_ok"] == 1
    check_frame(out, expected, 2, mode_of(sc, 19), disc=True)


@cocotb.test()
@checked
async def enable_cleared_mid_frame(dut):
    """rx_enable cleared during an output step: the step completes, the unit
    reports idle, and the next frame after re-enabling carries disc."""
    sc = Scenario(12)
    sc.mapping[33]["valid"] = 1
    cfg_on = pack_cfg_rx(enable=1, mode=MANUAL_MODE)
    cfg_off = pack_cfg_rx(enable=0, mode=MANUAL_MODE)
    await start(dut, cfg_on, thresh=20000)
    await write_tables(dut, sc)
    h_store, h_exp, _ = await load_channel(dut, sc)
    _, y_real, noise_var = sc.transmit(33, snr_db=25)
    y_int, ey = await load_received(dut, y_real, noise_var)
    expected = model.Frame(h_store, h_exp, y_int, ey, noise_var, sc.perm)

    async def clear_enable():
        await ClockCycles(dut.clk, 1000)
        dut.cfg_rx.value = cfg_off

    cocotb.start_soon(clear_enable())
    out, events, _ = await run_step(dut, STEP_OUTPUT, frame_num=60, ready_prob=0.6)
    check_frame(out, expected, 60, mode_of(sc, 33), disc=True)
    assert events["frame_done"] == 1
    await ClockCycles(dut.clk, 20)
    assert int(dut.eq_ctrl_idle.value) == 1
    dut.cfg_rx.value = cfg_on
    await RisingEdge(dut.clk)
    out, events, _ = await run_step(dut, STEP_OUTPUT, frame_num=61, ready_prob=0.6)
    check_frame(out, expected, 61, mode_of(sc, 33), disc=True)


# ----------------------------------------------------------------------------
# Read-modify-write passes
# ----------------------------------------------------------------------------
def pack_rmw(addr, re, im, exp, last):
    return (addr << 39) | (pack_cplx(re, im) << 7) | ((exp & 0x3F) << 1) | last


def unpack_rmw(v):
    return (v >> 39, signed((v >> 23) & 0xFFFF, 16), signed((v >> 7) & 0xFFFF, 16),
            signed((v >> 1) & 0x3F, 6), v & 1)


def by_address(values_by_carrier):
    words = [None] * BODY_LEN
    for k, v in enumerate(values_by_carrier):
        words[model.phys_addr(k)] = v
    return words


async def run_rmw(dut, step, words, in_exp, valid_prob=1.0, ready_prob=1.0, rng=None,
                  frame_num=None, abort_after=None):
    """Acts as the engine for one pass: offers every location in address order
    with the buffer's exponent and collects the returned words. Returns
    (returned words, cycles from the step pulse to done)."""
    rng = rng or random.Random(3)
    if frame_num is not None:
        dut.frame.value = (frame_num & 0xFFFF) << 1
    dut.result_exp.value = in_exp & 0x3F
    dut.step.value = step
    dut.step_valid.value = 1
    await RisingEdge(dut.clk)
    dut.step_valid.value = 0
    sent = 0
    offering = False
    returned = []
    cycles = 0
    while True:
        if sent < BODY_LEN and (offering or rng.random() < valid_prob):
            offering = True
            re, im = words[sent]
            dut.xf_eq_rmw_data.value = pack_rmw(sent, re, im, in_exp, int(sent == BODY_LEN - 1))
        dut.xf_eq_rmw_valid.value = int(offering)
        ready = int(rng.random() < ready_prob)
        dut.xf_eq_rmw_ready.value = ready
        await ReadOnly()
        if offering and int(dut.eq_xf_rmw_ready.value):
            sent += 1
            offering = False
        if ready and int(dut.eq_xf_rmw_valid.value):
            returned.append(unpack_rmw(int(dut.eq_xf_rmw_data.value)))
        done = int(dut.eq_fseq_done.value)
        await RisingEdge(dut.clk)
        cycles += 1
        if done or (abort_after is not None and cycles >= abort_after):
            break
        assert cycles < STEP_WATCHDOG, f"pass {step} did not finish"
    dut.xf_eq_rmw_valid.value = 0
    dut.xf_eq_rmw_ready.value = 0
    assert abort_after is not None or sent == BODY_LEN, f"{sent} words taken"
    return returned, cycles


def check_rmw(returned, expect, expect_exp, name):
    assert len(returned) == BODY_LEN, f"{name}: {len(returned)} words returned"
    for a, (addr, re, im, exp, last) in enumerate(returned):
        assert addr == a, f"{name}: address {addr}, expected {a}"
        assert last == int(a == BODY_LEN - 1), f"{name}: last on {a}"
        assert exp == expect_exp, f"{name}: exponent {exp}, expected {expect_exp}"
        assert (re, im) == tuple(expect[a]), \
            f"{name}: location {a} got {re},{im} expected {expect[a]}"


async def rmw_setup(dut, seed, cfg_rx):
    sc = Scenario(seed)
    await start(dut, cfg_rx, thresh=20000)
    await write_tables(dut, sc)
    h_store, h_exp, _ = await load_channel(dut, sc)
    return sc, h_store, h_exp


@cocotb.test()
@checked
async def slice_pass_modes(dut):
    """EQ_STEP_SLICE bit-exact with the model in 4, 16, 32, 64QAM and
    4QAM-NR of the manual mode, SI carriers in 4QAM through the inverse
    permutation, with the engine stalling on both streams, and once without
    stalls."""
    sc, h_store, h_exp = await rmw_setup(dut, 21, pack_cfg_rx(auto=0, mode=MANUAL_MODE))
    rng = random.Random(21)
    cases = [(QAM_16, 0.7, 0.6), (QAM_64, 0.5, 0.8), (QAM_4, 1.0, 0.4), (QAM_32, 0.8, 0.8),
             (QAM_4NR, 0.9, 0.7), (QAM_16, 1.0, 1.0)]
    for qam, valid_prob, ready_prob in cases:
        dut.cfg_rx.value = pack_cfg_rx(auto=0, mode=pack_mode(0, qam, RATE_06, 240))
        _, y_real, noise_var = sc.transmit(rng.randrange(64), snr_db=20)
        ey = block_exp(y_real)
        y_int = to_int16(y_real, ey)
        dut.noise_var.value = noise_var
        words = by_address(y_int)
        expect, expect_exp = model.rmw_slice(words, ey, h_store, h_exp, noise_var, sc.perm, qam)
        returned, cycles = await run_rmw(dut, STEP_SLICE, words, ey, valid_prob, ready_prob, rng)
        check_rmw(returned, expect, expect_exp, f"slice qam {qam}")
        dut._log.info("slice pass, qam code %d, valid %.1f, ready %.1f: %d cycles",
                      qam, valid_prob, ready_prob, cycles)
    assert int(dut.eq_ctrl_idle.value) == 1


@cocotb.test()
@checked
async def slice_pass_auto_mode(dut):
    """In automatic mode the slice takes the constellation of the last decided
    frame, not that of the manual mode register."""
    sc = Scenario(22)
    tx_pattern = 12
    sc.mapping[tx_pattern] = {"valid": 1, "qam": QAM_64, "rate": RATE_08, "tdi_m": 240}
    await start(dut, pack_cfg_rx(auto=1, mode=pack_mode(0, QAM_16, RATE_06, 240)), thresh=20000)
    await write_tables(dut, sc)
    h_store, h_exp, _ = await load_channel(dut, sc)
    _, y_real, noise_var = sc.transmit(tx_pattern, snr_db=25)
    y_int, ey = await load_received(dut, y_real, noise_var)
    _, events, _ = await run_step(dut, STEP_OUTPUT, frame_num=5)
    assert events["si_ok"] == 1
    words = by_address(y_int)
    expect, expect_exp = model.rmw_slice(words, ey, h_store, h_exp, noise_var, sc.perm, QAM_64)
    returned, _ = await run_rmw(dut, STEP_SLICE, words, ey, 0.7, 0.7, random.Random(22))
    check_rmw(returned, expect, expect_exp, "slice in auto mode")


@cocotb.test()
@checked
async def mul_h_pass(dut):
    """EQ_STEP_MUL_H bit-exact on full-scale random words, which saturate, and
    on small words, with the result exponent eY + eH + 12 returned."""
    sc, h_store, h_exp = await rmw_setup(dut, 23, pack_cfg_rx(auto=0, mode=MANUAL_MODE))
    rng = random.Random(23)
    for in_exp, amplitude, valid_prob, ready_prob in [(3, 32767, 0.7, 0.6), (-6, 300, 1.0, 1.0),
                                                      (0, 4000, 0.5, 0.9)]:
        words = [(rng.randint(-amplitude - 1, amplitude), rng.randint(-amplitude - 1, amplitude))
                 for _ in range(BODY_LEN)]
        expect, expect_exp = model.rmw_mul_h(words, in_exp, h_store, h_exp)
        assert -32 <= expect_exp < 32
        returned, cycles = await run_rmw(dut, STEP_MUL_H, words, in_exp, valid_prob, ready_prob,
                                         rng)
        check_rmw(returned, expect, expect_exp, f"multiply by H, exponent {in_exp}")
        saturated = sum(1 for w in expect for c in w if c in (32767, -32768))
        dut._log.info("multiply by H, input exponent %d: %d cycles, %d saturated components",
                      in_exp, cycles, saturated)

    # H of -2,048 - 2,048j on every carrier, the one store value whose product
    # with a 16-bit word reaches the saturation limit
    cfr_int = [(-32768, -32768)] * BODY_LEN
    await load_engine(dut, cfr_int, 0)
    await run_step(dut, STEP_H_READ)
    h_corner, store_shift = model.h_store(cfr_int)
    assert h_corner[0] == (-2048, -2048)
    corners = [(-32768, 32767), (32767, -32768), (-32768, -32768), (32767, 32767)]
    words = [rng.choice(corners) for _ in range(BODY_LEN)]
    expect, expect_exp = model.rmw_mul_h(words, 2, h_corner, store_shift)
    returned, _ = await run_rmw(dut, STEP_MUL_H, words, 2, 0.8, 0.8, rng)
    check_rmw(returned, expect, expect_exp, "multiply by H at the saturation corner")
    saturated = sum(1 for w in expect for c in w if c == 32767)
    dut._log.info("multiply by H at the corner: %d saturated components", saturated)
    assert saturated > 0, "no saturated component"


@cocotb.test()
@checked
async def mul_w_pass(dut):
    """EQ_STEP_MUL_W bit-exact with the model, saturating to 16 bits, on a
    body at 25 dB and on the same body declared eight times larger."""
    sc, h_store, h_exp = await rmw_setup(dut, 24, pack_cfg_rx(auto=0, mode=MANUAL_MODE))
    rng = random.Random(24)
    _, y_real, noise_var = sc.transmit(3, snr_db=25)
    ey = block_exp(y_real)
    y_int = to_int16(y_real, ey)
    dut.noise_var.value = noise_var
    words = by_address(y_int)
    for exp_shift, valid_prob, ready_prob in [(0, 0.6, 0.7), (3, 1.0, 0.5)]:
        expect, expect_exp = model.rmw_mul_w(words, ey + exp_shift, h_store, h_exp, noise_var)
        returned, cycles = await run_rmw(dut, STEP_MUL_W, words, ey + exp_shift, valid_prob,
                                         ready_prob, rng)
        check_rmw(returned, expect, expect_exp, f"multiply by W, exponent shift {exp_shift}")
        wide = sum(1 for w in expect for c in w if abs(c) >= 8192)
        dut._log.info("multiply by W, exponent shift %d: %d cycles, %d components beyond 14 bits",
                      exp_shift, cycles, wide)
        if exp_shift:
            assert wide > 0, "no component beyond the 14-bit range"


@cocotb.test()
@checked
async def slice_pass_mode_change(dut):
    """DR-09: after constellation changes, every data carrier of the slice pass
    is sliced in the constellation of the frame it was mapped in, from the
    received frame number, its position and its branch (M = 3 and 2)."""
    sc = Scenario(25)
    plan = [(10, 5, QAM_16), (11, 6, QAM_64), (12, 7, QAM_4)]
    for _, pattern, qam in plan:
        sc.mapping[pattern] = {"valid": 1, "qam": qam, "rate": RATE_06, "tdi_m": 3}
    await start(dut, pack_cfg_rx(auto=1, mode=pack_mode(0, QAM_16, RATE_06, 240)), thresh=20000)
    await write_tables(dut, sc)
    h_store, h_exp, _ = await load_channel(dut, sc)
    history = model.ModeHistory()
    rng = random.Random(25)
    for number, (frame_num, pattern, qam) in enumerate(plan):
        _, y_real, noise_var = sc.transmit(pattern, snr_db=25)
        y_int, ey = await load_received(dut, y_real, noise_var)
        _, events, _ = await run_step(dut, STEP_OUTPUT, frame_num=frame_num)
        assert events["si_ok"] == 1
        history.decide(frame_num, qam)

        # slice the next received frame with the history so far
        words = by_address(y_int)
        received = frame_num + 1
        modes = model.slice_constellations(history, received, 3, QAM_16)
        expect, expect_exp = model.rmw_slice(words, ey, h_store, h_exp, noise_var, sc.perm, modes)
        returned, _ = await run_rmw(dut, STEP_SLICE, words, ey, 0.7, 0.7, rng,
                                    frame_num=received)
        check_rmw(returned, expect, expect_exp, f"slice of frame {received}")
        counts = {q: modes.count(q) for q in set(modes)}
        dut._log.info("slice of frame %d: data carriers per constellation %s", received, counts)
        assert len(counts) == number + 1, counts

    # a different M in the decided mode moves the mapped frames
    sc.mapping[8] = {"valid": 1, "qam": QAM_64, "rate": RATE_06, "tdi_m": 2}
    await write_tables(dut, sc)
    _, y_real, noise_var = sc.transmit(8, snr_db=25)
    y_int, ey = await load_received(dut, y_real, noise_var)
    _, events, _ = await run_step(dut, STEP_OUTPUT, frame_num=13)
    history.decide(13, QAM_64)
    words = by_address(y_int)
    modes = model.slice_constellations(history, 14, 2, QAM_16)
    expect, expect_exp = model.rmw_slice(words, ey, h_store, h_exp, noise_var, sc.perm, modes)
    returned, _ = await run_rmw(dut, STEP_SLICE, words, ey, 0.8, 0.6, rng, frame_num=14)
    check_rmw(returned, expect, expect_exp, "slice of frame 14 at M = 2")


@cocotb.test()
@checked
async def reset_mid_pass(dut):
    """Reset during a slice pass: both engine streams idle in reset, H_READ in
    the first cycle after it, then a bit-exact multiply by H and a slice in
    the register's constellation because the history was cleared."""
    sc = Scenario(26)
    sc.mapping[4] = {"valid": 1, "qam": QAM_64, "rate": RATE_06, "tdi_m": 3}
    await start(dut, pack_cfg_rx(auto=1, mode=pack_mode(0, QAM_16, RATE_06, 240)), thresh=20000)
    await write_tables(dut, sc)
    h_store, h_exp, _ = await load_channel(dut, sc)
    _, y_real, noise_var = sc.transmit(4, snr_db=25)
    y_int, ey = await load_received(dut, y_real, noise_var)
    _, events, _ = await run_step(dut, STEP_OUTPUT, frame_num=30)
    assert events["si_ok"] == 1
    words = by_address(y_int)
    rng = random.Random(26)
    await run_rmw(dut, STEP_SLICE, words, ey, 0.8, 0.8, rng, frame_num=31, abort_after=900)
    dut.xf_eq_rmw_valid.value = 1
    dut.xf_eq_rmw_ready.value = 1
    dut.rst_n.value = 0
    await ReadOnly()
    assert int(dut.eq_xf_rmw_ready.value) == 0, "rmw ready in reset"
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.eq_xf_rmw_valid.value) == 0, "rmw valid in reset"
    await RisingEdge(dut.clk)
    dut.xf_eq_rmw_valid.value = 0
    dut.xf_eq_rmw_ready.value = 0
    cfr = CHANNEL_GAIN * sc.h_true
    e_cfr = block_exp(cfr)
    cfr_int = to_int16(cfr, e_cfr)
    await load_engine(dut, cfr_int, e_cfr)
    dut.rst_n.value = 1
    _, _, cycles = await run_step(dut, STEP_H_READ)
    h_store, store_shift = model.h_store(cfr_int)
    h_exp = e_cfr + store_shift
    window = [(rng.randint(-20000, 20000), rng.randint(-20000, 20000)) for _ in range(BODY_LEN)]
    expect, expect_exp = model.rmw_mul_h(window, -1, h_store, h_exp)
    returned, _ = await run_rmw(dut, STEP_MUL_H, window, -1, 0.7, 0.7, rng)
    check_rmw(returned, expect, expect_exp, "multiply by H after reset")
    expect, expect_exp = model.rmw_slice(words, ey, h_store, h_exp, noise_var, sc.perm, QAM_16)
    returned, _ = await run_rmw(dut, STEP_SLICE, words, ey, 0.7, 0.7, rng, frame_num=32)
    check_rmw(returned, expect, expect_exp, "slice after reset")
    assert int(dut.eq_ctrl_idle.value) == 1


# ============================================================================
# test_eq_sc.py : single-carrier equalizer and deinterleaver bypass
# ============================================================================

import random

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

import test_eq as base
from test_eq import (BODY_LEN, CHANNEL_GAIN, DATA_LEN, DFT_GAIN, QAM_4, QAM_4NR, QAM_16, QAM_32,
                     QAM_64,
                     RATE_06, SI_LEN, STEP_MUL_W, STEP_OUTPUT, STEP_SLICE, block_exp, by_address,
                     check_frame, checked, model, pack_cfg_rx, pack_cplx, pack_mode, run_rmw,
                     run_step, to_int16)
from dld_model import constellation, xform  # noqa: E402

SI_THRESH = 20000
LEVELS = {QAM_16: np.array([-3, -1, 1, 3]) / np.sqrt(10),
          QAM_64: np.array([-7, -5, -3, -1, 1, 3, 5, 7]) / np.sqrt(42)}


# ----------------------------------------------------------------------------
# Single-carrier stimulus
# ----------------------------------------------------------------------------
def transmit(sc, pattern, snr_db, qam=QAM_16):
    """Time-domain body of SI then data, and its received spectrum at the
    level of the body transform, with the noise variance in ring LSB^2."""
    rng = sc.rng
    bits = sc.patterns[pattern]
    body = np.zeros(BODY_LEN, complex)
    for s in range(SI_LEN):
        re = -1 if (bits >> (2 * s)) & 1 else 1
        im = -1 if (bits >> (2 * s + 1)) & 1 else 1
        body[s] = (re + 1j * im) / np.sqrt(2)
    if qam in LEVELS:
        levels = LEVELS[qam]
        body[SI_LEN:] = rng.choice(levels, DATA_LEN) + 1j * rng.choice(levels, DATA_LEN)
    else:
        body[SI_LEN:] = rng.choice(constellation.unit_points(qam), DATA_LEN)
    carriers = np.fft.fft(body) / np.sqrt(BODY_LEN)
    sigma2 = 10 ** (-snr_db / 10)
    noise = np.sqrt(sigma2 / 2) * (rng.standard_normal(BODY_LEN)
                                   + 1j * rng.standard_normal(BODY_LEN))
    y_real = DFT_GAIN * (CHANNEL_GAIN * sc.h_true * carriers + CHANNEL_GAIN * noise)
    noise_var = int(round(CHANNEL_GAIN ** 2 * sigma2))
    return body, y_real, noise_var


async def load_locations(dut, words, exp):
    """Word a at location a, as the inverse job leaves the body."""
    for a, (re, im) in enumerate(words):
        dut.load_en.value = 1
        dut.load_addr.value = a
        dut.load_data.value = pack_cplx(int(re), int(im))
        await RisingEdge(dut.clk)
    dut.load_en.value = 0
    dut.result_exp.value = exp & 0x3F
    await RisingEdge(dut.clk)


async def weight_and_invert(dut, h_store, h_exp, y_real, noise_var, rng):
    """Multiply by W in the unit, checked against the model, then the inverse
    of the model engine placed in the buffer. Returns the time words, their
    exponent and the model's frame CSI."""
    ey = block_exp(y_real)
    words = by_address(to_int16(y_real, ey))
    dut.noise_var.value = noise_var
    expect, expect_exp = model.rmw_mul_w(words, ey, h_store, h_exp, noise_var)
    returned, _ = await run_rmw(dut, STEP_MUL_W, words, ey, 0.7, 0.7, rng)
    base.check_rmw(returned, expect, expect_exp, "multiply by W")
    time, time_exp = xform.engine_job(expect, expect_exp, inverse=True)
    time = [tuple(map(int, w)) for w in time]
    await load_locations(dut, time, time_exp)
    return time, time_exp, model.sc_csi(h_store, h_exp, noise_var)


def post_mmse_snr(sc, noise_var):
    """Unbiased SNR of frequency-domain MMSE, 1 / mean(N0 / (|H|^2 + N0)) - 1."""
    power = np.abs(CHANNEL_GAIN * sc.h_true) ** 2
    return 1 / np.mean(noise_var / (power + noise_var)) - 1


def mer_db(out, body):
    z = np.array([o["re"] + 1j * o["im"] for o in out]) / 4096
    sent = body[SI_LEN:]
    return 10 * np.log10(np.mean(np.abs(sent) ** 2) / np.mean(np.abs(z - sent) ** 2))


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
@checked
async def sc_frames_auto_mode(dut):
    """Single-carrier frames at 25 dB in 16QAM and 64QAM: engine reads in
    time order with no permutation, symbols and frame CSI bit-exact with the
    model, SI taken from the first 36 symbols, mode, MER register and MER
    against the sent symbols."""
    sc = base.Scenario(31)
    mode = pack_mode(1, QAM_16, RATE_06, 1)
    await base.start(dut, pack_cfg_rx(mode=mode), thresh=SI_THRESH)
    await base.write_tables(dut, sc)
    h_store, h_exp, _ = await base.load_channel(dut, sc)
    rng = random.Random(31)
    for frame, (pattern, qam, ready_prob) in enumerate([(12, QAM_16, 0.5), (40, QAM_64, 0.8)]):
        sc.mapping[pattern] = {"valid": 1, "qam": qam, "rate": RATE_06, "tdi_m": 1}
        await base.write_tables(dut, sc)
        body, y_real, noise_var = transmit(sc, pattern, 25.0, qam)
        time, time_exp, csi = await weight_and_invert(dut, h_store, h_exp, y_real, noise_var, rng)
        expected = model.ScFrame(time, time_exp, csi)
        reads = []
        out, events, cycles = await run_step(dut, STEP_OUTPUT, frame_num=3 + frame,
                                             ready_prob=ready_prob, rng=rng, reads=reads)
        assert reads == list(range(BODY_LEN)), "engine reads not in time order"
        found, best = model.si_decide([s[:2] for s in expected.syms[:SI_LEN]], sc.patterns,
                                      base.valid_bits(sc), SI_THRESH)
        assert found and best == pattern, f"SI model {found} {best}"
        assert events == {"si_ok": 1, "si_fail": 0, "frame_done": 1}, events
        want_mode = base.mode_of(sc, pattern, carrier=1)
        check_frame(out, expected, 3 + frame, want_mode, disc=(frame == 0))
        assert int(dut.eq_ctrl_status.value) & 0xFFFF == want_mode
        await ClockCycles(dut.clk, 16)
        mer_rtl = (int(dut.eq_ctrl_status.value) >> 17) & 0xFFFF
        want_mer = model.mer_db_q8([(o["re"], o["im"]) for o in out], qam)
        assert mer_rtl == want_mer, f"MER register {mer_rtl}, model {want_mer}"
        mer = mer_db(out, body)
        sinr = post_mmse_snr(sc, noise_var)
        dut._log.info(f"frame {frame}: CSI {csi}, {cycles} cycles, MER {mer:.2f} dB, "
                      f"post-MMSE SNR {10 * np.log10(sinr):.2f} dB")
        assert abs(csi - np.log2(sinr)) < 1.5, f"frame CSI {csi}, SNR {sinr:.1f}"
        assert mer > 10 * np.log10(sinr) - 1.0, f"MER {mer:.2f} dB"
    assert int(dut.eq_ctrl_idle.value) == 1


@cocotb.test()
@checked
async def sc_csi_from_last_pass(dut):
    """The CSI of an output comes from the last multiply-by-W pass: a pass at
    12 dB and then one with no noise give CSI 15, and a pass at 12 dB alone
    gives the model's value. A lost single-carrier frame leaves erasures."""
    sc = base.Scenario(32)
    mode = pack_mode(1, QAM_16, RATE_06, 1)
    await base.start(dut, pack_cfg_rx(auto=0, mode=mode), thresh=SI_THRESH)
    await base.write_tables(dut, sc)
    h_store, h_exp, _ = await base.load_channel(dut, sc)
    rng = random.Random(32)
    _, y_real, noise_var = transmit(sc, 5, 12.0)
    await weight_and_invert(dut, h_store, h_exp, y_real, noise_var, rng)
    time, time_exp, csi = await weight_and_invert(dut, h_store, h_exp, y_real, 0, rng)
    assert csi == 15
    out, _, _ = await run_step(dut, STEP_OUTPUT, frame_num=1, rng=rng)
    check_frame(out, model.ScFrame(time, time_exp, 15), 1, mode, disc=True)

    time, time_exp, csi = await weight_and_invert(dut, h_store, h_exp, y_real, noise_var, rng)
    sinr = post_mmse_snr(sc, noise_var)
    dut._log.info(f"CSI {csi} at 12 dB, post-MMSE SNR {10 * np.log10(sinr):.2f} dB")
    assert abs(csi - np.log2(sinr)) < 1.5, f"frame CSI {csi}, SNR {sinr:.1f}"
    out, _, _ = await run_step(dut, STEP_OUTPUT, frame_num=2, rng=rng)
    check_frame(out, model.ScFrame(time, time_exp, csi), 2, mode, disc=False)

    out, events, _ = await run_step(dut, STEP_OUTPUT, frame_num=3, lost=True, rng=rng)
    assert events["si_ok"] == 0 and events["si_fail"] == 0
    check_frame(out, model.ScFrame(time, time_exp, csi, lost=True), 3, mode, disc=False)


@cocotb.test()
@checked
async def mc_frame_after_sc(dut):
    """A multi-carrier frame after a single-carrier one reads through the
    permutation and equalizes with H again, bit-exact with the model."""
    sc = base.Scenario(33)
    tx_pattern = 21
    sc.mapping[tx_pattern] = {"valid": 1, "qam": QAM_16, "rate": RATE_06, "tdi_m": 1}
    mode_sc = pack_mode(1, QAM_16, RATE_06, 1)
    await base.start(dut, pack_cfg_rx(mode=mode_sc), thresh=SI_THRESH)
    await base.write_tables(dut, sc)
    h_store, h_exp, _ = await base.load_channel(dut, sc)
    rng = random.Random(33)
    _, y_real, noise_var = transmit(sc, tx_pattern, 25.0)
    await weight_and_invert(dut, h_store, h_exp, y_real, noise_var, rng)
    await run_step(dut, STEP_OUTPUT, frame_num=7, rng=rng)

    dut.cfg_rx.value = pack_cfg_rx(mode=pack_mode(0, QAM_16, RATE_06, 1))
    _, y_real, noise_var = sc.transmit(tx_pattern, snr_db=25)
    ey = block_exp(y_real)
    y_int = to_int16(y_real, ey)
    dut.noise_var.value = noise_var
    await base.load_engine(dut, y_int, ey)
    expected = model.Frame(h_store, h_exp, y_int, ey, noise_var, sc.perm)
    reads = []
    out, events, _ = await run_step(dut, STEP_OUTPUT, frame_num=8, rng=rng, reads=reads)
    assert reads == [model.phys_addr(k) for k in sc.perm], "engine read addresses"
    assert events["si_ok"] == 1
    check_frame(out, expected, 8, base.mode_of(sc, tx_pattern), disc=False)


async def count_position_reads(dut, counter):
    while True:
        await RisingEdge(dut.clk)
        counter[0] += int(dut.eq_fdi_pos_rd_en.value)


def symbol_errors(decided, body, qam):
    """Data symbols whose decision is not the sent point, from the time-domain
    levels of the slice."""
    scale = model.time_level(4096)
    errors = 0
    for n in range(SI_LEN, BODY_LEN):
        re, im = decided[n]
        point = complex(re, im) / scale
        errors += int(abs(point - body[n]) > 0.01)
    return errors


def decision_gain(time, time_exp, decided, decided_exp):
    """Least-squares gain from the decisions to the words they replace."""
    words = np.array([complex(*w) for w in time]) * 2.0 ** time_exp
    points = np.array([complex(*w) for w in decided]) * 2.0 ** decided_exp
    return float(np.real(np.vdot(points, words)) / np.vdot(points, points).real)


@cocotb.test()
@checked
async def sc_slice_pass(dut):
    """EQ_STEP_SLICE of single-carrier frames runs on the inverse in time
    order: symbol n at location n, no carrier arithmetic with H, SI symbols in
    4QAM, exponent -8 and the time-domain levels, bit-exact with the model in
    4, 16, 32, 64QAM and 4QAM-NR of the manual mode with both streams
    stalling. No position is read from the deinterleaver, while a
    multi-carrier slice of the same words reads all 3,780 and matches its own
    model. At 25 dB every 4QAM, 4QAM-NR and 16QAM data symbol and all but 1%
    of the 32QAM and 64QAM ones are sliced to the point that was sent, and
    the decisions keep the scale of the words within 5%."""
    sc = base.Scenario(34)
    await base.start(dut, pack_cfg_rx(auto=0, mode=pack_mode(1, QAM_16, RATE_06, 1)),
                     thresh=SI_THRESH)
    await base.write_tables(dut, sc)
    h_store, h_exp, _ = await base.load_channel(dut, sc)
    rng = random.Random(34)
    reads = [0]
    monitor = cocotb.start_soon(count_position_reads(dut, reads))
    cases = [(QAM_16, 0.7, 0.6), (QAM_64, 0.5, 0.8), (QAM_4, 1.0, 0.4), (QAM_32, 0.8, 0.8),
             (QAM_4NR, 0.9, 0.7)]
    for qam, valid_prob, ready_prob in cases:
        dut.cfg_rx.value = pack_cfg_rx(auto=0, mode=pack_mode(1, qam, RATE_06, 1))
        body, y_real, noise_var = transmit(sc, 9, 25.0, qam)
        time, time_exp, _ = await weight_and_invert(dut, h_store, h_exp, y_real, noise_var, rng)
        expect, expect_exp = model.rmw_slice_time(time, time_exp, qam)
        assert expect_exp == -8
        before = reads[0]
        returned, cycles = await run_rmw(dut, STEP_SLICE, time, time_exp, valid_prob,
                                         ready_prob, rng)
        base.check_rmw(returned, expect, expect_exp, f"time slice qam {qam}")
        assert reads[0] == before, "deinterleaver positions read in a single-carrier slice"
        decided = [(re, im) for _, re, im, _, _ in returned]
        for n in range(SI_LEN):
            assert abs(complex(*decided[n]) / model.time_level(4096) - body[n]) < 0.01, \
                f"SI symbol {n} sliced to {decided[n]}"
        errors = symbol_errors(decided, body, qam)
        dut._log.info("time slice qam %d: %d cycles, %d symbol errors", qam, cycles, errors)
        # 32QAM and 64QAM at the post-MMSE SNR of this channel leave a few errors
        limit = DATA_LEN // 100 if qam in (QAM_32, QAM_64) else 0
        assert errors <= limit, f"{errors} symbol errors at 25 dB"
        gain = decision_gain(time, time_exp, decided, expect_exp)
        assert abs(gain - 1) < 0.05, f"decisions at {gain:.3f} of the word scale"

    # the same words as a multi-carrier slice read every position
    dut.cfg_rx.value = pack_cfg_rx(auto=0, mode=pack_mode(0, QAM_16, RATE_06, 1))
    expect, expect_exp = model.rmw_slice(time, time_exp, h_store, h_exp, noise_var, sc.perm,
                                         QAM_16)
    before = reads[0]
    returned, _ = await run_rmw(dut, STEP_SLICE, time, time_exp, 0.8, 0.8, rng)
    base.check_rmw(returned, expect, expect_exp, "multi-carrier slice after a time slice")
    assert reads[0] - before == BODY_LEN, f"{reads[0] - before} positions read"
    monitor.kill()
    assert int(dut.eq_ctrl_idle.value) == 1


@cocotb.test()
@checked
async def sc_slice_mode_change(dut):
    """DR-09 in single-carrier mode: after constellation changes every data
    symbol of the time slice takes the constellation of the frame it was
    mapped in, from its time index and branch (M = 3). A multiply by W
    between slices still uses H."""
    sc = base.Scenario(35)
    plan = [(10, 5, QAM_16), (11, 6, QAM_64), (12, 7, QAM_4)]
    for _, pattern, qam in plan:
        sc.mapping[pattern] = {"valid": 1, "qam": qam, "rate": RATE_06, "tdi_m": 3}
    await base.start(dut, pack_cfg_rx(auto=1, mode=pack_mode(1, QAM_16, RATE_06, 240)),
                     thresh=SI_THRESH)
    await base.write_tables(dut, sc)
    h_store, h_exp, _ = await base.load_channel(dut, sc)
    history = model.ModeHistory()
    rng = random.Random(35)
    for number, (frame_num, pattern, qam) in enumerate(plan):
        body, y_real, noise_var = transmit(sc, pattern, 25.0, qam if qam != QAM_4 else QAM_16)
        time, time_exp, _ = await weight_and_invert(dut, h_store, h_exp, y_real, noise_var, rng)
        _, events, _ = await run_step(dut, STEP_OUTPUT, frame_num=frame_num, rng=rng)
        assert events["si_ok"] == 1
        history.decide(frame_num, qam)

        received = frame_num + 1
        modes = model.slice_constellations(history, received, 3, QAM_16)
        expect, expect_exp = model.rmw_slice_time(time, time_exp, modes)
        returned, _ = await run_rmw(dut, STEP_SLICE, time, time_exp, 0.7, 0.7, rng,
                                    frame_num=received)
        base.check_rmw(returned, expect, expect_exp, f"time slice of frame {received}")
        counts = {q: modes.count(q) for q in set(modes)}
        dut._log.info("time slice of frame %d: symbols per constellation %s", received, counts)
        assert len(counts) == number + 1, counts

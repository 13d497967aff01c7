# ============================================================================
# test_eq_rules.py : 32QAM and NR slicing, exponent limits, M confirmation
# ============================================================================

import random

import cocotb

from test_eq import (BODY_LEN, DATA_LEN, MANUAL_MODE, QAM_4, QAM_4NR, QAM_16, QAM_32, QAM_64,
                     RATE_06, RATE_08, SI_LEN, STEP_MUL_H, STEP_OUTPUT, STEP_SLICE, Scenario,
                     block_exp, by_address, check_frame, check_rmw, checked, load_channel,
                     load_received, model, pack_cfg_rx, pack_mode, rmw_setup,
                     run_rmw, run_step, start, to_int16, valid_bits, write_tables)


def sent_points(returned, body, perm, scale):
    """(decision, sent point) of every data carrier of a slice pass, both in
    units of the constellation, in carrier location order."""
    position = model.inverse_permutation(perm)
    pairs = []
    for a, (_, re, im, _, _) in enumerate(returned):
        j = position[int(model.xform.location_carrier(a))]
        if j >= SI_LEN:
            pairs.append((complex(re, im) / scale, body[j]))
    return pairs


@cocotb.test()
@checked
async def slice_pass_cross_and_nr(dut):
    """Slice passes of frames that carry 32QAM and 4QAM-NR data at 25 dB:
    bit-exact with the model, and each data carrier decided as the cross
    point or 4QAM point that was sent, with under 1% symbol errors in 32QAM
    and none in 4QAM-NR. A 32QAM symbol in a corner region of the 6 x 6
    grid is decided as the nearer of (5, 3) and (3, 5)."""
    sc, h_store, h_exp = await rmw_setup(dut, 27, pack_cfg_rx(auto=0, mode=MANUAL_MODE))
    rng = random.Random(27)
    for qam, limit in [(QAM_32, DATA_LEN // 100), (QAM_4NR, 0)]:
        dut.cfg_rx.value = pack_cfg_rx(auto=0, mode=pack_mode(0, qam, RATE_06, 240))
        body, y_real, noise_var = sc.transmit(rng.randrange(64), snr_db=25, qam=qam)
        ey = block_exp(y_real)
        y_int = to_int16(y_real, ey)
        dut.noise_var.value = noise_var
        words = by_address(y_int)
        expect, expect_exp = model.rmw_slice(words, ey, h_store, h_exp, noise_var, sc.perm, qam)
        returned, _ = await run_rmw(dut, STEP_SLICE, words, ey, 0.8, 0.7, rng)
        check_rmw(returned, expect, expect_exp, f"slice qam {qam}")
        errors = sum(1 for got, sent in sent_points(returned, body, sc.perm, 4096)
                     if abs(got - sent) > 0.01)
        dut._log.info("slice qam code %d at 25 dB: %d of %d data carriers wrong",
                      qam, errors, DATA_LEN)
        assert errors <= limit, f"{errors} symbol errors in qam code {qam}"

    # corner regions of the cross: both axes past the outer decision
    unit = 916
    for re, im, want in [(5000, 4000, (4580, 2748)), (-3700, 3800, (-2748, 4580)),
                         (-4200, -4200, (-4580, -2748)), (3664, -8192, (2748, -4580))]:
        assert model.slice_symbol(re, im, QAM_32) == want, (re, im)
    assert model.slice_symbol(1831, -1832, QAM_32) == (unit, -3 * unit)


@cocotb.test()
@checked
async def mul_h_exponent_limits(dut):
    """Multiply by H where e + eH + 12 lies above 31 and below -32: the result
    exponent saturates to 31 and -32, never wraps, and the words are scaled
    by the difference, bit-exact with the model. Above the range the words
    saturate where their value no longer fits, and below it they keep the
    product's value to within its rounding."""
    sc = Scenario(28)
    await start(dut, pack_cfg_rx(auto=0, mode=MANUAL_MODE), thresh=20000)
    await write_tables(dut, sc)
    rng = random.Random(28)
    for cfr_offset, in_exp, want_exp in [(0, 31, 31), (-20, -32, -32), (-20, -20, None)]:
        h_store, h_exp, _ = await load_channel(dut, sc, exp_offset=cfr_offset)
        exact = in_exp + h_exp + model.MUL_H_SHIFT
        words = [(rng.randint(-3000, 3000), rng.randint(-3000, 3000)) for _ in range(BODY_LEN)]
        expect, expect_exp = model.rmw_mul_h(words, in_exp, h_store, h_exp)
        if want_exp is not None:
            assert exact != want_exp and expect_exp == want_exp, (exact, expect_exp)
        else:
            assert expect_exp == exact
        returned, _ = await run_rmw(dut, STEP_MUL_H, words, in_exp, 0.8, 0.8, rng)
        check_rmw(returned, expect, expect_exp, f"multiply by H at exact exponent {exact}")

        # value check against the unrounded product
        product = [complex(*words[a]) * complex(*h_store[int(model.xform.location_carrier(a))])
                   for a in range(BODY_LEN)]
        got = [complex(re, im) for _, re, im, _, _ in returned]
        scale = 2.0 ** (expect_exp - in_exp - h_exp)
        inside = [abs(p.real / scale) < 32000 and abs(p.imag / scale) < 32000 for p in product]
        error = max(abs(g * scale - p) / scale for g, p, i in zip(got, product, inside) if i)
        dut._log.info("exact exponent %d, result exponent %d: %d of %d words inside 16 bits, "
                      "largest error %.2f LSB", exact, expect_exp, sum(inside), BODY_LEN, error)
        assert error <= 0.75, f"largest error {error:.2f} LSB"
        if exact > 31:
            assert not all(inside), "no saturated word above the range"


@cocotb.test()
@checked
async def si_m_confirm(dut):
    """SI_M_CONFIRM: one frame whose SI gives another M changes the
    constellation and rate at once but keeps M, a failed or lost frame or the
    old M breaks the run, and a new M that two decided frames in a row give
    is taken in the second. The first M since reset is taken at once, and
    with the field at 0 every new M is taken at once. Every frame mode is
    the model's and every symbol is bit-exact."""
    sc = Scenario(29)
    modes = {3: (QAM_16, RATE_06, 3), 4: (QAM_64, 0, 5), 5: (QAM_4, RATE_08, 5),
             6: (QAM_16, RATE_08, 7)}
    for pattern, (qam, rate, tdi_m) in modes.items():
        sc.mapping[pattern] = {"valid": 1, "qam": qam, "rate": rate, "tdi_m": tdi_m}
    tag = (QAM_64, RATE_08, 720)
    await start(dut, pack_cfg_rx(mode=MANUAL_MODE), thresh=(2 << 16) | 20000)
    await write_tables(dut, sc)
    h_store, h_exp, _ = await load_channel(dut, sc)
    rule = model.FrameMode(confirm=2)
    # (pattern, SI found, lost, field)
    plan = [(3, True, False, 2), (4, True, False, 2), (3, True, False, 2), (4, True, False, 2),
            (5, True, False, 2), (6, True, False, 2), (6, False, False, 2), (6, True, False, 2),
            (6, False, True, 2), (6, True, False, 2), (6, True, False, 2), (3, True, False, 0),
            (4, True, False, 0)]
    seen = []
    for n, (pattern, found, lost, field) in enumerate(plan):
        thresh = 20000 if found else 0xFFFF
        dut.cfg_eq.value = (field << 16) | thresh
        rule.confirm = field
        frame_num = 70 + n
        _, y_real, noise_var = sc.transmit(pattern, snr_db=25)
        y_int, ey = await load_received(dut, y_real, noise_var)
        expected = model.Frame(h_store, h_exp, y_int, ey, noise_var, sc.perm, lost=lost)
        out, events, _ = await run_step(dut, STEP_OUTPUT, frame_num=frame_num, lost=lost,
                                        ready_prob=0.8)
        if lost:
            rule.lost()
            want = rule.active
        else:
            si_syms = [s[:2] for s in expected.syms[:SI_LEN]]
            m_found, m_best = model.si_decide(si_syms, sc.patterns, valid_bits(sc), thresh)
            assert m_found == found and (not found or m_best == pattern)
            assert events["si_ok"] == int(found) and events["si_fail"] == int(not found)
            want = rule.decide(modes[pattern] if found else None, 1, tag)
        mode = pack_mode(0, *want)
        check_frame(out, expected, frame_num, mode, disc=(n == 0))
        seen.append(want[2])
        dut._log.info("frame %d: SI pattern %d%s, M %d", frame_num, pattern,
                      " lost" if lost else "" if found else " failed", want[2])
    assert seen == [3, 3, 3, 3, 5, 5, 5, 5, 5, 5, 7, 3, 5], seen


@cocotb.test()
@checked
async def lost_frame_modes(dut):
    """A lost frame leaves as erasures in the mode of its own tag while no
    frame has been decided since reset, in the last decided mode once one
    has, and in its tag with auto_mode low."""
    sc = Scenario(31)
    sc.mapping[9] = {"valid": 1, "qam": QAM_4, "rate": RATE_08, "tdi_m": 5}
    tag = (QAM_16, RATE_06, 2)
    await start(dut, pack_cfg_rx(mode=pack_mode(0, *tag)), thresh=20000)
    await write_tables(dut, sc)
    h_store, h_exp, _ = await load_channel(dut, sc)
    rule = model.FrameMode(confirm=2)
    # (auto, lost)
    plan = [(1, True), (1, True), (1, False), (1, True), (0, True)]
    for n, (auto, lost) in enumerate(plan):
        dut.cfg_rx.value = pack_cfg_rx(auto=auto, mode=pack_mode(0, *tag))
        frame_num = 90 + n
        _, y_real, noise_var = sc.transmit(9, snr_db=25)
        y_int, ey = await load_received(dut, y_real, noise_var)
        expected = model.Frame(h_store, h_exp, y_int, ey, noise_var, sc.perm, lost=lost)
        out, events, _ = await run_step(dut, STEP_OUTPUT, frame_num=frame_num, lost=lost,
                                        ready_prob=0.8)
        if lost:
            assert events["si_ok"] == 0 and events["si_fail"] == 0, events
            want = rule.lost(auto, tag)
        else:
            assert events["si_ok"] == 1, events
            want = rule.decide((QAM_4, RATE_08, 5), auto, tag)
        check_frame(out, expected, frame_num, pack_mode(0, *want), disc=(n == 0))
        dut._log.info("frame %d%s: mode %s", frame_num, " lost" if lost else "", want)
    assert rule.active == (QAM_4, RATE_08, 5)

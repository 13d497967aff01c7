# ============================================================================
# test_chest.py : channel estimator against NumPy-made frames
# ============================================================================

import os
import sys

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

import dtmb_frame as fr
from chest_harness import ChestHarness

sys.path.insert(0, os.path.join(os.environ.get("DLD_ROOT", "."), "dv", "model"))
from dld_model.chest import ChannelEstimator  # noqa: E402

CH_STEP_CORR = 0
CH_STEP_CFR_LOAD = 1
CH_STEP_WIN_CORR = 2
NOISE_STD = 400 / 10 ** (25 / 20)      # 25 dB SNR per component


def check_taps(taps, frame, tolerance=0.05):
    """Every true path found within tolerance of the largest; no other tap above it."""
    expected = frame.tap_words()
    peak = max(abs(v) for v in expected.values())
    found = {t["pos"]: complex(t["re"], t["im"]) for t in taps}
    for delay, value in expected.items():
        assert delay in found, f"no tap at {delay}: {sorted(found)}"
        error = abs(found[delay] - value)
        assert error <= tolerance * peak, f"tap {delay}: {found[delay]} against {value}"
    for pos, value in found.items():
        if pos not in expected:
            assert abs(value) <= 0.1 * peak, f"false tap at {pos}: {value}"
    return found


def model_step(model, frame, frame_num, thresh_factor, iir_shift, track_enable):
    """Taps and threshold doublings of the reference model for one step on
    the frame's ring contents."""
    def ring(m):
        address = (frame.hdr_base + m) % fr.RING_SIZE
        return int(frame.ring_re[address]), int(frame.ring_im[address])

    step = model.correlate(ring, frame.mode, frame_num, thresh_factor, iir_shift, track_enable,
                           header_bits=fr.header_bits(frame.mode))
    return step.taps, step.overflows


async def corr_frame(h, frame, frame_num=1, model=None):
    """One correlation step; with a model, taps, noise and overflows must match it exactly."""
    overflows = h.overflow_count
    await h.step(CH_STEP_CORR, frame, frame_num)
    assert h.tap_lists, "no tap list"
    taps = h.tap_lists[-1]
    if model is not None:
        expected, expected_overflows = model_step(model, frame, frame_num, *h.cfg)
        got = [(t["pos"], t["re"], t["im"]) for t in taps]
        assert got == expected, f"taps {got} against model {expected}"
        assert h.status()["noise_var"] == model.noise_var, \
            f"noise_var {h.status()['noise_var']} against model {model.noise_var}"
        assert h.overflow_count - overflows == expected_overflows
        assert h.status()["snr"] == model.snr, f"snr {h.status()['snr']} against model {model.snr}"
    return taps


def start_noise(taps):
    """Noise variance start value from the taps as sent."""
    power = sum(t["re"] ** 2 + t["im"] ** 2 for t in taps)
    return min(65535, max(1, power >> 12))


def check_noise(h, tolerance=0.3):
    noise = h.status()["noise_var"]
    expected = 2 * NOISE_STD ** 2
    assert abs(noise - expected) <= tolerance * expected, \
        f"noise_var {noise} against {expected:.0f}"


@cocotb.test()
async def random_state_before_reset(dut):
    """Registers hold random values before the first reset. The test reads
    them at time zero without waiting, so the next test also starts there."""
    names = ("state", "frame", "mag_value", "mag_sum", "tap_count", "snr_db_q8")
    handles = {name: getattr(dut, name) for name in names}
    values = {name: int(handle.value) for name, handle in handles.items()}
    dut._log.info(f"before reset: {values}")

    # A zero or all-ones fill is a fixed start, not a random one
    fixed = [values[name] in (0, (1 << len(handle)) - 1) for name, handle in handles.items()]
    assert not all(fixed), f"every register is zero or all ones before reset: {values}"


@cocotb.test()
async def one_path_pn420(dut):
    """One path at PN420: one tap, no ghost at lag 255, noise within 30 %."""
    h = ChestHarness(dut, seed=11)
    await h.start()
    await h.load_header(0)
    frame = fr.Frame(0, [(0, 1.0)], NOISE_STD, seed=1)
    h.load_ring(frame)
    taps = await corr_frame(h, frame, model=ChannelEstimator())
    found = check_taps(taps, frame)
    assert 255 not in found, "ghost at lag 255"
    assert len(taps) == 1, f"expected one tap, got {sorted(found)}"
    noise = h.status()["noise_var"]
    expected = 2 * NOISE_STD ** 2
    assert abs(noise - expected) <= 0.3 * expected, f"noise_var {noise} against {expected:.0f}"
    assert h.status()["taps"] == 1
    snr_db = h.status()["snr"] / 256
    assert abs(snr_db - 25.0) <= 1.5, f"SNR {snr_db:.2f} dB at 25 dB"
    h.check_checker()



@cocotb.test()
async def two_path_pn420(dut):
    """Two paths at PN420: both taps, no ghost at 255 or 255 plus the echo delay."""
    h = ChestHarness(dut, seed=12)
    await h.start()
    await h.load_header(0)
    frame = fr.Frame(0, [(0, 0.8), (37, 0.45 * np.exp(1j * 2.1))], NOISE_STD, seed=2)
    h.load_ring(frame)
    taps = await corr_frame(h, frame, model=ChannelEstimator())
    found = check_taps(taps, frame)
    for ghost in (255, 255 + 37, 255 - 37):
        assert ghost not in found, f"ghost at lag {ghost}"
    h.check_checker()



@cocotb.test()
async def one_path_pn945(dut):
    """One path at PN945 after a non-zero delay: no ghost at 511 from it."""
    h = ChestHarness(dut, seed=13)
    await h.start()
    await h.load_header(2)
    frame = fr.Frame(2, [(5, 1.0)], NOISE_STD, seed=3)
    h.load_ring(frame)
    taps = await corr_frame(h, frame, model=ChannelEstimator())
    found = check_taps(taps, frame)
    assert 516 not in found and len(taps) == 1, f"taps {sorted(found)}"
    noise = h.status()["noise_var"]
    expected = 2 * NOISE_STD ** 2
    assert abs(noise - expected) <= 0.3 * expected, f"noise_var {noise} against {expected:.0f}"
    h.check_checker()



@cocotb.test()
async def tap_overflow(dut):
    """A threshold far too low overflows the list: event, at most 128 taps, path kept."""
    h = ChestHarness(dut, seed=14)
    await h.start()
    await h.load_header(0)
    h.set_cfg(thresh_factor=1)
    frame = fr.Frame(0, [(3, 1.0)], NOISE_STD, seed=4)
    h.load_ring(frame)
    taps = await corr_frame(h, frame, model=ChannelEstimator())
    assert h.overflow_count >= 1, "no tap_overflow event"
    assert len(taps) <= 128
    found = {t["pos"] for t in taps}
    assert 3 in found
    assert h.status()["taps"] == len(taps)
    h.check_checker()



@cocotb.test()
async def cfr_load_backpressure(dut):
    """CIR load under backpressure: taps at their lags, zeros elsewhere, last at 3779."""
    h = ChestHarness(dut, seed=15, load_ready=0.4)
    await h.start()
    await h.load_header(0)
    frame = fr.Frame(0, [(0, 0.7), (20, 0.5j), (21, -0.3)], NOISE_STD, seed=5)
    h.load_ring(frame)
    taps = await corr_frame(h, frame)
    check_taps(taps, frame)
    await h.step(CH_STEP_CFR_LOAD, frame)
    assert len(h.loads) == fr.BODY_LEN
    by_pos = {t["pos"]: (t["re"], t["im"]) for t in taps}
    for n, (re, im, last) in enumerate(h.loads):
        assert (re, im) == by_pos.get(n, (0, 0)), f"word {n}: {(re, im)}"
        assert last == (n == fr.BODY_LEN - 1)
    assert int(dut.chest_xf_load_exp.value.to_signed()) == -3
    h.check_checker()



@cocotb.test()
async def tracking_iir(dut):
    """Second frame: each continued tap moves by (new - old) >> iir_shift."""
    h = ChestHarness(dut, seed=16)
    await h.start()
    await h.load_header(0)
    h.set_cfg(iir_shift=2, track_enable=1)
    model = ChannelEstimator()
    first = fr.Frame(0, [(0, 1.0)], NOISE_STD, seed=6)
    h.load_ring(first)
    taps1 = await corr_frame(h, first, frame_num=7, model=model)
    second = fr.Frame(0, [(0, 0.6j)], NOISE_STD, seed=7)
    h.load_ring(second)
    taps2 = await corr_frame(h, second, frame_num=8, model=model)
    old = complex(taps1[0]["re"], taps1[0]["im"])
    new = second.tap_words()[0]
    expected = old + (new - old) / 4
    got = complex(taps2[0]["re"], taps2[0]["im"])
    assert taps2[0]["pos"] == 0
    assert abs(got - expected) <= 0.05 * abs(new - old), f"{got} against {expected}"
    # A gap in frame numbers restarts the tap from the new estimate
    taps3 = await corr_frame(h, second, frame_num=20, model=model)
    got3 = complex(taps3[0]["re"], taps3[0]["im"])
    assert abs(got3 - new) <= 0.05 * abs(new), f"{got3} against {new}"
    h.check_checker()



@cocotb.test()
async def reset_mid_step(dut):
    """Reset in the middle of a correlation, then a full step gives the right taps."""
    h = ChestHarness(dut, seed=17)
    await h.start()
    await h.load_header(0)
    frame = fr.Frame(0, [(0, 1.0)], NOISE_STD, seed=8)
    h.load_ring(frame)
    word = fr.ring_frame(frame.hdr_base, frame.next_base, 0, 1)
    h.step_request = (CH_STEP_CORR, word)
    await ClockCycles(dut.clk, 3000)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    h.pending.clear()
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    assert int(dut.chest_ctrl_idle.value) == 1
    done_before = h.done_count
    await ClockCycles(dut.clk, 50)
    assert h.done_count == done_before
    # The header copy is data, so it survives reset; the table is rebuilt
    taps = await corr_frame(h, frame, model=ChannelEstimator())
    check_taps(taps, frame)
    h.check_checker()



@cocotb.test()
async def enable_cleared_mid_step(dut):
    """Enable cleared mid-step: reads drain, idle rises, no done; the next step works."""
    h = ChestHarness(dut, seed=18)
    await h.start()
    await h.load_header(0)
    frame = fr.Frame(0, [(0, 1.0)], NOISE_STD, seed=9)
    h.load_ring(frame)
    word = fr.ring_frame(frame.hdr_base, frame.next_base, 0, 1)
    h.step_request = (CH_STEP_CORR, word)
    # Inside the correlation, which ends after about 7,500 cycles at PN420
    await ClockCycles(dut.clk, 4000)
    h.enable = 0
    for _ in range(200):
        await RisingEdge(dut.clk)
        if int(dut.chest_ctrl_idle.value):
            break
    assert int(dut.chest_ctrl_idle.value) == 1
    assert not h.pending, "ring data still outstanding at idle"
    assert h.done_count == 0
    h.enable = 1
    await ClockCycles(dut.clk, 2)
    taps = await corr_frame(h, frame, model=ChannelEstimator())
    check_taps(taps, frame)
    h.check_checker()



@cocotb.test()
async def pn595_two_path(dut):
    """PN595 has no extensions: taps match the model and, with no estimate
    since reset, noise_var takes the start value of the taps."""
    h = ChestHarness(dut, seed=19)
    await h.start()
    await h.load_header(1)
    frame = fr.Frame(1, [(0, 0.9), (120, -0.4j)], NOISE_STD, seed=10)
    h.load_ring(frame)
    taps = await corr_frame(h, frame, model=ChannelEstimator())
    check_taps(taps, frame)
    assert h.status()["noise_var"] == start_noise(taps)
    h.check_checker()



@cocotb.test()
async def late_lags_local_threshold(dut):
    """One path at lag 0 in each header mode at the reset threshold factor,
    on frames whose body data in the late lags of the correlation window
    rises above the mean-magnitude threshold: the local threshold of those
    lags' groups keeps them out, so each step gives the one tap, exact with
    the model."""
    h = ChestHarness(dut, seed=31)
    await h.start()
    h.set_cfg(thresh_factor=56, track_enable=0)
    model = ChannelEstimator()
    for frame_num, (mode, seed) in enumerate(((0, 23), (1, 37), (2, 3)), start=1):
        await h.load_header(mode)
        frame = fr.Frame(mode, [(0, 1.0)], NOISE_STD, seed=seed)
        h.load_ring(frame)
        taps = await corr_frame(h, frame, frame_num, model=model)
        check_taps(taps, frame)
        assert [t["pos"] for t in taps] == [0], f"mode {mode}: taps {[t['pos'] for t in taps]}"
    h.check_checker()


@cocotb.test()
async def no_signal_null_tap(dut):
    """An empty ring gives the null tap list and an all-zero CIR load."""
    h = ChestHarness(dut, seed=20)
    await h.start()
    await h.load_header(0)
    frame = fr.Frame(0, [(0, 0.0)], 0.0, seed=11)
    h.load_ring(frame)
    taps = await corr_frame(h, frame, model=ChannelEstimator())
    assert [(t["pos"], t["re"], t["im"], t["last"]) for t in taps] == [(0, 0, 0, 1)]
    assert h.status()["taps"] == 0
    await h.step(CH_STEP_CFR_LOAD, frame)
    assert len(h.loads) == fr.BODY_LEN
    assert all(word[:2] == (0, 0) for word in h.loads)
    h.check_checker()


@cocotb.test()
async def zero_db_echo_40us_pn945(dut):
    """A 0 dB echo 302 symbols (40 us) late at PN945: both taps and the noise
    within 30 %, exact with the model."""
    h = ChestHarness(dut, seed=21)
    await h.start()
    await h.load_header(2)
    frame = fr.Frame(2, [(0, 0.7), (302, 0.7j)], NOISE_STD, seed=12)
    h.load_ring(frame)
    taps = await corr_frame(h, frame, model=ChannelEstimator())
    check_taps(taps, frame)
    check_noise(h)
    h.check_checker()



@cocotb.test()
async def zero_db_echo_40us_pn420(dut):
    """A 0 dB echo at 302 at PN420, past the periodic part: both taps, the
    noise from the header residual within 30 % and exact with the model."""
    h = ChestHarness(dut, seed=25)
    await h.start()
    await h.load_header(0)
    frame = fr.Frame(0, [(0, 0.7), (302, 0.7j)], NOISE_STD, seed=17)
    h.load_ring(frame)
    taps = await corr_frame(h, frame, model=ChannelEstimator())
    # The previous body fills 302 of the 420 terms at every lag, so the ring
    # taps are allowed 10 % here
    check_taps(taps, frame, tolerance=0.1)
    dut._log.info(f"noise_var {h.status()['noise_var']}, expected {2 * NOISE_STD ** 2:.0f}")
    check_noise(h)
    h.check_checker()


@cocotb.test()
async def late_echo_keeps_noise_pn420(dut):
    """A path at 400 leaves fewer than 32 residual samples at PN420, so the
    noise variance of the step before is kept."""
    h = ChestHarness(dut, seed=26)
    await h.start()
    await h.load_header(0)
    model = ChannelEstimator()
    frame = fr.Frame(0, [(0, 1.0)], NOISE_STD, seed=18)
    h.load_ring(frame)
    await corr_frame(h, frame, frame_num=1, model=model)
    before = h.status()["noise_var"]
    frame = fr.Frame(0, [(0, 0.7), (400, -0.7)], NOISE_STD, seed=19)
    h.load_ring(frame)
    taps = await corr_frame(h, frame, frame_num=2, model=model)
    assert 400 in [t["pos"] for t in taps]
    assert h.status()["noise_var"] == before
    h.check_checker()


@cocotb.test()
async def noise_start_after_reset_pn420(dut):
    """With no estimate since reset, a step whose taps leave no noise window
    takes the start value. A window then gives an estimate, which a later
    step without a window keeps, and a reset alone brings the start back."""
    h = ChestHarness(dut, seed=34)
    await h.start()
    await h.load_header(0)
    model = ChannelEstimator()
    late = fr.Frame(0, [(0, 0.7), (400, -0.7)], NOISE_STD, seed=19)
    h.load_ring(late)
    taps = await corr_frame(h, late, frame_num=1, model=model)
    assert 400 in [t["pos"] for t in taps]
    start = start_noise(taps)
    assert h.status()["noise_var"] == start
    snr_db = h.status()["snr"] / 256
    assert abs(snr_db - 10 * np.log10(4096 / 32)) <= 0.6, f"SNR {snr_db:.2f} dB at the start value"

    frame = fr.Frame(0, [(0, 1.0)], NOISE_STD, seed=18)
    h.load_ring(frame)
    await corr_frame(h, frame, frame_num=2, model=model)
    check_noise(h)
    estimate = h.status()["noise_var"]
    assert estimate != start

    h.load_ring(late)
    await corr_frame(h, late, frame_num=3, model=model)
    assert h.status()["noise_var"] == estimate

    # Reset alone, between steps
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    assert h.status()["noise_var"] == 0
    taps = await corr_frame(h, late, frame_num=4, model=ChannelEstimator())
    assert h.status()["noise_var"] == start_noise(taps) == start
    h.check_checker()


@cocotb.test()
async def noise_start_after_enable_cleared(dut):
    """A cleared enable keeps noise_var but drops its estimate, so the first
    step after it with no noise window takes the start value."""
    h = ChestHarness(dut, seed=35)
    await h.start()
    await h.load_header(0)
    model = ChannelEstimator()
    frame = fr.Frame(0, [(0, 1.0)], NOISE_STD, seed=18)
    h.load_ring(frame)
    await corr_frame(h, frame, frame_num=1, model=model)
    check_noise(h)
    estimate = h.status()["noise_var"]

    h.enable = 0
    await ClockCycles(dut.clk, 20)
    assert int(dut.chest_ctrl_idle.value) == 1
    assert h.status()["noise_var"] == estimate
    model.stop()
    h.enable = 1
    await ClockCycles(dut.clk, 2)

    late = fr.Frame(0, [(0, 0.7), (400, -0.7)], NOISE_STD, seed=19)
    h.load_ring(late)
    taps = await corr_frame(h, late, frame_num=2, model=model)
    assert h.status()["noise_var"] == start_noise(taps)
    assert h.status()["noise_var"] != estimate
    h.check_checker()


@cocotb.test()
async def tracked_lag_cleared_by_enable(dut):
    """A cleared enable drops every tracked tap. Lag 42 is stored, the enable
    is cleared, and the next frame first stores lag 40 of the same group of
    four lags, so lag 42 must then restart from its new value although its
    stored frame number is the previous one."""
    h = ChestHarness(dut, seed=36)
    await h.start()
    await h.load_header(0)
    h.set_cfg(iir_shift=2, track_enable=1)
    model = ChannelEstimator()
    first = fr.Frame(0, [(42, 1.0)], NOISE_STD, seed=20)
    h.load_ring(first)
    await corr_frame(h, first, frame_num=7, model=model)

    h.enable = 0
    await ClockCycles(dut.clk, 20)
    model.stop()
    h.enable = 1
    await ClockCycles(dut.clk, 2)

    second = fr.Frame(0, [(40, 0.7), (42, 0.6j)], NOISE_STD, seed=21)
    h.load_ring(second)
    taps = await corr_frame(h, second, frame_num=8, model=model)
    found = check_taps(taps, second)
    new = second.tap_words()[42]
    assert abs(found[42] - new) <= 0.05 * abs(new), f"{found[42]} against {new}"
    h.check_checker()


class CleanWindow:
    """Header k echo alone (no body data) at offsets 0 .. 2 L - 2, with noise."""

    def __init__(self, mode, paths, noise_std, seed, hdr_base=5000):
        rng = np.random.default_rng(seed)
        self.mode = mode
        self.length = fr.HDR_LEN[mode]
        self.hdr_base = hdr_base
        self.next_base = (hdr_base + self.length + fr.BODY_LEN) % fr.RING_SIZE
        self.paths = paths
        count = 2 * self.length - 1
        channel = np.zeros(max(d for d, _ in paths) + 1, dtype=complex)
        for delay, gain in paths:
            channel[delay] += gain
        echo = np.convolve(fr.header_symbols(mode), channel)[:count] * fr.AMPLITUDE
        echo = np.concatenate([echo, np.zeros(count - len(echo))])
        echo += noise_std * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
        self.re = np.round(echo.real).astype(np.int64)
        self.im = np.round(echo.imag).astype(np.int64)
        self.ring_re = np.zeros(fr.RING_SIZE, dtype=np.int64)
        self.ring_im = np.zeros(fr.RING_SIZE, dtype=np.int64)
        for m in range(count):
            self.ring_re[(hdr_base + m) % fr.RING_SIZE] = max(-2048, min(2047, self.re[m]))
            self.ring_im[(hdr_base + m) % fr.RING_SIZE] = max(-2048, min(2047, self.im[m]))

    def words(self):
        return [(fr.s(re, 16) << 16) | fr.s(im, 16) for re, im in zip(self.re, self.im)]

    def tap_words(self):
        return {d: g * fr.AMPLITUDE * 8 for d, g in self.paths}


@cocotb.test()
async def window_corr_pn945(dut):
    """Iteration-2 window with an echo beyond the pre-extension: taps and model match."""
    h = ChestHarness(dut, seed=22)
    await h.start()
    await h.load_header(2)
    window = CleanWindow(2, [(0, 0.8), (400, 0.5j)], NOISE_STD, seed=13)
    model = ChannelEstimator()
    h.win_queue.extend(window.words())
    overflows = h.overflow_count
    await h.step(CH_STEP_WIN_CORR, window, 3)
    taps = h.tap_lists[-1]
    expected, expected_overflows = model_step(model, window, 3, *h.cfg)
    assert [(t["pos"], t["re"], t["im"]) for t in taps] == expected
    assert h.status()["noise_var"] == model.noise_var
    assert h.status()["snr"] == model.snr
    assert h.overflow_count - overflows == expected_overflows
    assert not h.win_queue
    check_taps(taps, window, tolerance=0.02)
    h.check_checker()


@cocotb.test()
async def window_echo_40us_pn945(dut):
    """Iteration-2 window with the 0 dB echo at 302: taps, noise within 30 %
    and the model."""
    h = ChestHarness(dut, seed=24)
    await h.start()
    await h.load_header(2)
    window = CleanWindow(2, [(0, 0.7), (302, 0.7j)], NOISE_STD, seed=16)
    model = ChannelEstimator()
    h.win_queue.extend(window.words())
    await h.step(CH_STEP_WIN_CORR, window, 4)
    taps = h.tap_lists[-1]
    expected, _ = model_step(model, window, 4, *h.cfg)
    assert [(t["pos"], t["re"], t["im"]) for t in taps] == expected
    assert h.status()["noise_var"] == model.noise_var
    assert h.status()["snr"] == model.snr
    check_taps(taps, window, tolerance=0.02)
    check_noise(h)
    h.check_checker()


@cocotb.test()
async def window_echo_40us_pn420(dut):
    """Iteration-2 window at PN420 with the 0 dB echo at 302: the noise comes
    from the header residual past the echo, within 30 % and exact with the
    model."""
    h = ChestHarness(dut, seed=27)
    await h.start()
    await h.load_header(0)
    window = CleanWindow(0, [(0, 0.7), (302, 0.7j)], NOISE_STD, seed=20)
    model = ChannelEstimator()
    h.win_queue.extend(window.words())
    await h.step(CH_STEP_WIN_CORR, window, 4)
    taps = h.tap_lists[-1]
    expected, _ = model_step(model, window, 4, *h.cfg)
    assert [(t["pos"], t["re"], t["im"]) for t in taps] == expected
    assert h.status()["noise_var"] == model.noise_var
    assert h.status()["snr"] == model.snr
    check_taps(taps, window, tolerance=0.02)
    check_noise(h)
    h.check_checker()


@cocotb.test()
async def window_corr_pn420_after_corr(dut):
    """A window step after a ring step of the same frame: exact with the model."""
    h = ChestHarness(dut, seed=23)
    await h.start()
    await h.load_header(0)
    model = ChannelEstimator()
    frame = fr.Frame(0, [(0, 1.0), (30, -0.4)], NOISE_STD, seed=14)
    h.load_ring(frame)
    await corr_frame(h, frame, frame_num=5, model=model)
    window = CleanWindow(0, [(0, 1.0), (30, -0.4)], NOISE_STD, seed=15)
    h.win_queue.extend(window.words())
    await h.step(CH_STEP_WIN_CORR, window, 5)
    taps = h.tap_lists[-1]
    expected, _ = model_step(model, window, 5, *h.cfg)
    assert [(t["pos"], t["re"], t["im"]) for t in taps] == expected
    check_taps(taps, window, tolerance=0.02)
    h.check_checker()


# ============================================================================
# Two iterations: the window step refines the tracked taps
# ============================================================================
def window_pairs(window):
    return list(zip((int(v) for v in window.re), (int(v) for v in window.im)))


async def window_step(h, window, frame_num, model, early):
    """A window step; with early set the words are all taken before the
    step request, while the unit is idle."""
    h.win_queue.extend(window.words())
    if early:
        for _ in range(20_000):
            await RisingEdge(h.dut.clk)
            if not h.win_queue and h.win_offered is None:
                break
        assert not h.win_queue and h.win_offered is None, "window not taken while idle"
    await h.step(CH_STEP_WIN_CORR, window, frame_num)
    assert not h.win_queue
    taps = [(t["pos"], t["re"], t["im"]) for t in h.tap_lists[-1]]
    step = model.correlate_window(window_pairs(window), window.mode, frame_num, *h.cfg,
                                  header_bits=fr.header_bits(window.mode))
    assert taps == step.taps, f"taps {taps} against model {step.taps}"
    assert h.status()["noise_var"] == model.noise_var
    return taps


async def provisional_step(h, frame, frame_num, model):
    await h.step(CH_STEP_CORR, frame, frame_num)
    taps = [(t["pos"], t["re"], t["im"]) for t in h.tap_lists[-1]]

    def ring(m):
        address = (frame.hdr_base + m) % fr.RING_SIZE
        return int(frame.ring_re[address]), int(frame.ring_im[address])

    step = model.correlate(ring, frame.mode, frame_num, *h.cfg,
                           header_bits=fr.header_bits(frame.mode), provisional=True)
    assert taps == step.taps, f"taps {taps} against model {step.taps}"
    phase = int(h.dut.chest_hdrrm_phase.value)
    got = (fr.signed(phase >> 12, 12), fr.signed(phase, 12))
    assert got == model.phase, f"common phase {got} against model {model.phase}"
    return taps


@cocotb.test()
async def two_iterations_tracking(dut):
    """Two iterations per frame at PN420 with tracking on: the ring step
    sends provisional taps and leaves the tracked CIR alone, the window step
    continues the taps of the previous frame's window step. A tap appears at
    lag 77 in frame 5 and the one at lag 30 fades, then returns in frame 6
    and restarts. Windows arrive while the unit is idle. Exact with the
    model at every step."""
    h = ChestHarness(dut, seed=31)
    h.two_iter = 1
    await h.start()
    await h.load_header(0)
    h.set_cfg(thresh_factor=64, iir_shift=2, track_enable=1)
    model = ChannelEstimator()
    fresh = ChannelEstimator()
    channels = {
        4: [(0, 1.0), (30, -0.4)],
        5: [(0, 0.9 + 0.1j), (77, 0.5j)],
        6: [(0, 1.0), (30, -0.45), (77, 0.45j)],
    }
    for frame_num, paths in channels.items():
        frame = fr.Frame(0, paths, NOISE_STD, seed=40 + frame_num)
        h.load_ring(frame)
        first = await provisional_step(h, frame, frame_num, model)
        window = CleanWindow(0, paths, NOISE_STD, seed=50 + frame_num)
        taps = await window_step(h, window, frame_num, model, early=(frame_num != 5))
        restart = fresh.correlate_window(window_pairs(window), 0, frame_num, 64, 2, 0,
                                         header_bits=fr.header_bits(0)).taps
        lags = [lag for lag, _, _ in taps]
        assert lags == sorted(d for d, _ in paths), f"frame {frame_num}: lags {lags}"
        if frame_num > 4:
            # Lag 0 continues from the previous window step, not from this frame's ring step
            assert taps[0] != restart[0] and taps[0] != first[0], (taps[0], restart[0], first[0])
        if frame_num == 6:
            assert taps[1] == restart[1], "the returning tap at 30 must restart"
            assert taps[2] != restart[2], "the tap at 77 must continue"
    h.check_checker()


@cocotb.test()
async def common_phase_step(dut):
    """Two iterations at PN420 with tracking off and a carrier phase step of
    62 degrees between frames 8 and 9: the ring step of frame 9 measures the
    step against the taps that the window step of frame 8 stored, a frame
    whose taps were not stored the frame before gives no turn, and the
    window step leaves the phase alone. Exact with the model."""
    h = ChestHarness(dut, seed=33)
    h.two_iter = 1
    await h.start()
    await h.load_header(0)
    h.set_cfg(thresh_factor=64, iir_shift=3, track_enable=0)
    model = ChannelEstimator()
    paths = [(0, 0.7), (30, -0.5j), (302, 0.5)]
    turns = {8: 0.0, 9: 62.0, 11: 62.0}
    for frame_num, degrees in turns.items():
        turned = [(d, v * np.exp(1j * np.deg2rad(degrees))) for d, v in paths]
        frame = fr.Frame(0, turned, NOISE_STD, seed=70 + frame_num)
        h.load_ring(frame)
        await provisional_step(h, frame, frame_num, model)
        measured = np.degrees(np.angle(complex(*model.phase)))
        if frame_num == 9:
            assert abs(measured - 62.0) < 3.0, f"frame 9: measured {measured:.1f} degrees"
        else:
            assert model.phase == (1024, 0), f"frame {frame_num}: phase {model.phase}"
        window = CleanWindow(0, turned, NOISE_STD, seed=80 + frame_num)
        await window_step(h, window, frame_num, model, early=True)
        phase = int(dut.chest_hdrrm_phase.value)
        assert (fr.signed(phase >> 12, 12), fr.signed(phase, 12)) == model.phase
    h.check_checker()


@cocotb.test()
async def enable_cleared_tap_on_offer(dut):
    """Enable cleared while a tap is on offer and hdrrm stalls: the tap stays
    until it is taken, idle waits for it, window words offered while disabled
    are taken and dropped, and the next window step is exact."""
    h = ChestHarness(dut, seed=32, tap_ready=0.5)
    await h.start()
    await h.load_header(0)
    frame = fr.Frame(0, [(0, 1.0), (12, 0.5), (40, -0.3j)], NOISE_STD, seed=60)
    h.load_ring(frame)
    word = fr.ring_frame(frame.hdr_base, frame.next_base, 0, 1)
    h.step_request = (CH_STEP_CORR, word)
    # hdrrm stalls from the start, so the first tap stays on offer however
    # the step is timed
    h.tap_ready_p = 0.0
    for _ in range(100_000):
        await RisingEdge(dut.clk)
        if int(dut.chest_hdrrm_tap_valid.value):
            break
    await ClockCycles(dut.clk, 2)
    assert int(dut.chest_hdrrm_tap_valid.value), "no tap on offer"
    offered = int(dut.chest_hdrrm_tap.value)
    h.enable = 0
    stale = CleanWindow(0, [(0, 0.3)], NOISE_STD, seed=61)
    h.win_queue.extend(stale.words()[:200])
    for _ in range(30):
        await RisingEdge(dut.clk)
        assert int(dut.chest_hdrrm_tap_valid.value) and int(dut.chest_hdrrm_tap.value) == offered
        assert not int(dut.chest_ctrl_idle.value), "idle with a tap on offer"
    h.tap_ready_p = 1.0
    for _ in range(300):
        await RisingEdge(dut.clk)
        if int(dut.chest_ctrl_idle.value) and not h.win_queue:
            break
    assert int(dut.chest_ctrl_idle.value) == 1 and not h.win_queue
    assert not int(dut.chest_hdrrm_tap_valid.value)
    assert h.done_count == 0
    assert h.taps and h.taps[-1] == fr.tap_fields(offered), "the held tap was not taken"
    h.taps = []
    h.enable = 1
    h.tap_ready_p = 0.6
    await ClockCycles(dut.clk, 2)
    window = CleanWindow(0, [(0, 1.0), (12, 0.5)], NOISE_STD, seed=62)
    await window_step(h, window, 2, ChannelEstimator(), early=False)
    h.check_checker()


@cocotb.test()
async def enable_cleared_cfr_word_on_offer(dut):
    """Enable cleared during a CIR load with the engine stalled: the word on
    offer stays until it is taken, no done follows, and the next CIR load
    is complete and exact."""
    h = ChestHarness(dut, seed=33, load_ready=0.4)
    await h.start()
    await h.load_header(0)
    frame = fr.Frame(0, [(0, 0.8), (7, -0.4j)], NOISE_STD, seed=63)
    h.load_ring(frame)
    taps = await corr_frame(h, frame)
    done = h.done_count
    h.step_request = (CH_STEP_CFR_LOAD, fr.ring_frame(frame.hdr_base, frame.next_base, 0, 1))
    await ClockCycles(dut.clk, 600)
    h.load_ready_p = 0.0
    await ClockCycles(dut.clk, 3)
    assert int(dut.chest_xf_load_valid.value), "no load word on offer"
    offered = int(dut.chest_xf_load_data.value)
    h.enable = 0
    for _ in range(30):
        await RisingEdge(dut.clk)
        assert int(dut.chest_xf_load_valid.value) and int(dut.chest_xf_load_data.value) == offered
        assert not int(dut.chest_ctrl_idle.value), "idle with a load word on offer"
    h.load_ready_p = 1.0
    for _ in range(100):
        await RisingEdge(dut.clk)
        if int(dut.chest_ctrl_idle.value):
            break
    assert int(dut.chest_ctrl_idle.value) == 1
    assert h.loads[-1] == fr.load_fields(offered)
    await ClockCycles(dut.clk, 5)
    assert h.done_count == done, "done after an abandoned load"
    h.enable = 1
    h.load_ready_p = 0.4
    await ClockCycles(dut.clk, 2)
    h.loads = []
    await h.step(CH_STEP_CFR_LOAD, frame)
    assert len(h.loads) == fr.BODY_LEN
    by_pos = {t["pos"]: (t["re"], t["im"]) for t in taps}
    for n, (re, im, last) in enumerate(h.loads):
        assert (re, im) == by_pos.get(n, (0, 0)), f"word {n}: {(re, im)}"
        assert last == (n == fr.BODY_LEN - 1)
    h.check_checker()


def pn595_noise_start(taps):
    """Start value of the noise variance from the taps as sent."""
    power = sum(t["re"] ** 2 + t["im"] ** 2 for t in taps)
    return min(65535, max(1, power >> 12))


async def noise_start_sequence(h, model, frame_num):
    """A PN595 step that takes the start value, a PN420 step that estimates
    the noise and a PN595 step that keeps it. Returns the next frame number."""
    pn595 = fr.Frame(1, [(0, 0.9), (120, -0.4j)], NOISE_STD, seed=41)
    pn420 = fr.Frame(0, [(0, 1.0)], NOISE_STD, seed=42)
    h.load_ring(pn595)
    taps = await corr_frame(h, pn595, frame_num, model=model)
    start = pn595_noise_start(taps)
    assert h.status()["noise_var"] == start > 1, f"noise_var {h.status()['noise_var']}"
    snr_db = h.status()["snr"] / 256
    assert abs(snr_db - 21) <= 1, f"SNR {snr_db:.2f} dB at the start value"

    h.load_ring(pn420)
    await corr_frame(h, pn420, frame_num + 1, model=model)
    check_noise(h)
    estimated = h.status()["noise_var"]

    h.load_ring(pn595)
    await corr_frame(h, pn595, frame_num + 2, model=model)
    assert h.status()["noise_var"] == estimated, \
        f"noise_var {h.status()['noise_var']} after an estimate of {estimated}"
    return frame_num + 3


@cocotb.test()
async def noise_start_pn595_after_reset(dut):
    """The first frame after reset finds no noise window and takes the start
    value, an estimate replaces it, a later frame without a window keeps the
    estimate, and after a reset the first frame takes the start value again.
    Every step is exact with the model."""
    h = ChestHarness(dut, seed=31)
    await h.start()
    await h.load_header(0)
    await h.load_header(1)
    await noise_start_sequence(h, ChannelEstimator(), 1)

    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    h.pending.clear()
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await noise_start_sequence(h, ChannelEstimator(), 1)
    h.check_checker()


@cocotb.test()
async def noise_start_pn595_after_enable_cleared(dut):
    """The same sequence around a cleared enable, which clears the flag of
    an estimated noise variance as reset does."""
    h = ChestHarness(dut, seed=32)
    await h.start()
    await h.load_header(0)
    await h.load_header(1)
    model = ChannelEstimator()
    frame_num = await noise_start_sequence(h, model, 1)

    h.enable = 0
    await ClockCycles(dut.clk, 20)
    assert int(dut.chest_ctrl_idle.value) == 1
    h.enable = 1
    await ClockCycles(dut.clk, 2)
    model.stop()
    await noise_start_sequence(h, model, frame_num)
    h.check_checker()

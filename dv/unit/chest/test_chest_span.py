# ============================================================================
# test_chest_span.py : paths at the end of the span and step lengths
# ============================================================================

import os
import sys

import cocotb
import numpy as np

import dtmb_frame as fr
from chest_harness import ChestHarness
from test_chest import (CH_STEP_WIN_CORR, NOISE_STD, CleanWindow, check_noise, check_taps,
                        corr_frame)

sys.path.insert(0, os.path.join(os.environ.get("DLD_ROOT", "."), "dv", "model"))
from dld_model.chest import ChannelEstimator  # noqa: E402

# Correlation and cancellation budget of one step, in core cycles
STEP_BUDGET = 72_000

# A -6 dB echo at the last lag of the PN945 span (125 us)
ECHO_LAG = 944
ECHO_125US = [(0, 0.8), (ECHO_LAG, 0.4 * np.exp(1j * 2.3))]


def paired_channel(mode, count, seed):
    """count paths, each with a partner one core period later, so that every
    candidate meets its ghost."""
    rng = np.random.default_rng(seed)
    core = fr.HDR_CORE[mode]
    span = fr.HDR_LEN[mode] - core
    lags = sorted(rng.choice(np.arange(span), count, replace=False))
    paths = []
    for lag in lags:
        for delay in (int(lag), int(lag) + core):
            paths.append((delay, 0.08 * np.exp(2j * np.pi * rng.random())))
    return paths


@cocotb.test()
async def echo_125us_ring_pn945(dut):
    """Ring step with the echo at lag 944: both taps, no ghost left at 433,
    exact with the model. No noise window clears the echo, so noise_var
    keeps the value of the frame before."""
    h = ChestHarness(dut, seed=41)
    await h.start()
    await h.load_header(2)
    h.set_cfg(track_enable=0)
    model = ChannelEstimator()
    first = fr.Frame(2, [(0, 1.0)], NOISE_STD, seed=71)
    h.load_ring(first)
    await corr_frame(h, first, frame_num=1, model=model)
    check_noise(h)
    kept = h.status()["noise_var"]
    frame = fr.Frame(2, ECHO_125US, NOISE_STD, seed=72)
    h.load_ring(frame)
    cycles = h.cycle
    taps = await corr_frame(h, frame, frame_num=2, model=model)
    cycles = h.cycle - cycles
    found = check_taps(taps, frame)
    assert ECHO_LAG - fr.HDR_CORE[2] not in found, f"ghost at 433: {sorted(found)}"
    assert h.status()["noise_var"] == kept, f"noise_var {h.status()['noise_var']}, kept {kept}"
    assert cycles <= STEP_BUDGET, f"{cycles} cycles"
    h.check_checker()


@cocotb.test()
async def echo_125us_window_pn945(dut):
    """Cleaned windows with the echo at lag 944 in frames 1, 2, 3 and 5. The
    noise pairs end one before the pair that meets the echo's first header
    symbol. They are used only after window steps in both previous frames,
    so frames 1 and 2, with no estimate since reset, take the start value of
    their own taps, frame 3 estimates it within 30 %, and frame 5, which
    follows a missing frame, keeps the value of frame 3. Every step is exact
    with the model."""
    h = ChestHarness(dut, seed=42)
    await h.start()
    await h.load_header(2)
    model = ChannelEstimator()
    kept = None
    for frame_num in (1, 2, 3, 5):
        window = CleanWindow(2, ECHO_125US, NOISE_STD, seed=70 + frame_num)
        h.win_queue.extend(window.words())
        await h.step(CH_STEP_WIN_CORR, window, frame_num)
        taps = h.tap_lists[-1]
        pairs = list(zip((int(v) for v in window.re), (int(v) for v in window.im)))
        expected = model.correlate_window(pairs, 2, frame_num, *h.cfg,
                                          header_bits=fr.header_bits(2)).taps
        assert [(t["pos"], t["re"], t["im"]) for t in taps] == expected
        assert h.status()["noise_var"] == model.noise_var
        assert h.status()["snr"] == model.snr
        check_taps(taps, window, tolerance=0.02)
        if frame_num < 3:
            power = sum(t["re"] ** 2 + t["im"] ** 2 for t in taps)
            assert h.status()["noise_var"] == min(65535, max(1, power >> 12)), \
                f"frame {frame_num}: noise_var {h.status()['noise_var']}, tap power {power}"
        elif frame_num == 3:
            check_noise(h)
            kept = h.status()["noise_var"]
        else:
            assert h.status()["noise_var"] == kept, \
                f"frame {frame_num}: noise_var {h.status()['noise_var']}, kept {kept}"
    h.check_checker()


@cocotb.test()
async def step_cycles_per_mode(dut):
    """Two ring steps per header mode on a two-path channel. The first one
    after the header is loaded also builds the autocorrelation table. The
    second keeps it and must finish within the budget. Every step is exact
    with the model."""
    h = ChestHarness(dut, seed=43)
    await h.start()
    model = ChannelEstimator()
    lengths = {}
    for mode in (0, 1, 2):
        await h.load_header(mode)
        frame = fr.Frame(mode, [(0, 0.9), (57, 0.35j)], NOISE_STD, seed=80 + mode)
        h.load_ring(frame)
        for number in (10 * mode, 10 * mode + 5):
            cycles = h.cycle
            await corr_frame(h, frame, frame_num=number, model=model)
            lengths.setdefault(fr.HDR_LEN[mode], []).append(h.cycle - cycles)
    for length, (built, kept) in lengths.items():
        dut._log.info(f"PN{length} ring step: {built} cycles with the table built, "
                      f"{kept} with the table kept")
    for length, (_, kept) in lengths.items():
        assert kept <= STEP_BUDGET, f"PN{length}: {kept} cycles"
    h.check_checker()


@cocotb.test()
async def paired_candidates_pn945(dut):
    """60 paths and their 60 partners one core period later, header echo
    alone in the ring, so that the list is nearly full and every candidate
    meets a ghost. The second step, with the table kept, is exact with the
    model, finds every path without overflow and must finish within the
    budget."""
    h = ChestHarness(dut, seed=44)
    await h.start()
    await h.load_header(2)
    h.set_cfg(thresh_factor=32, track_enable=0)
    model = ChannelEstimator()
    frame = CleanWindow(2, paired_channel(2, 60, seed=90), NOISE_STD / 4, seed=91)
    h.load_ring(frame)
    await corr_frame(h, frame, frame_num=1, model=model)
    overflows = h.overflow_count
    cycles = h.cycle
    taps = await corr_frame(h, frame, frame_num=2, model=model)
    cycles = h.cycle - cycles
    dut._log.info(f"{len(taps)} taps in {cycles} cycles with the table kept")
    assert h.overflow_count == overflows, "tap_overflow"
    assert sorted(t["pos"] for t in taps) == sorted(d for d, _ in frame.paths)
    h.check_checker()
    assert cycles <= STEP_BUDGET, f"{cycles} cycles"

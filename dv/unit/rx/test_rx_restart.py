# ============================================================================
# test_rx_restart.py : timing loop pull-in from each input sample phase
# ============================================================================

import pathlib
import sys

import numpy as np

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

sys.path.insert(0, str(pathlib.Path(__file__).parent.parent / "acq"))

import rx_stim  # noqa: E402
from dtmb_stim import FRAME_LEN, header_bits  # noqa: E402
from test_rx import CLK_PS, TIMING_KI, Bench, checker_clean, signed  # noqa: E402

START = 700                  # stimulus starts this many symbols into a frame
FRAMES = 10
SNR_DB = 25
AMPLITUDE = 500
TARGET = 512                 # AGC of the top-level streams
AGC_SHIFT = 14
HDR_LEN = 420

# Pull-in limits
SYNC_FRAMES = 4.0            # stimulus frames up to sync_found
MIN_HEADERS = 5              # whole headers written to the ring
MAX_PHASE = 0.1              # symbols between on-time samples and symbol instants
MAX_PHASE_TAKE_UP = 0.25     # the same at the first ring header with a clock offset
MIN_FIT = 0.9                # correlation of a ring header with the header sent
STEP_PPM_ZERO = 10           # integrator step at 0 ppm, in ppm
STEP_FRACTION = 0.25         # integrator step off a clock offset, relative

# Header symbols used for the phase fit, clear of the unknown body around them
FIT_FIRST = 24
FIT_LAST = HDR_LEN - 24
PULSE_SPAN = 16
ROLL_OFF = 0.05


# ============================================================================
# Phase of the on-time samples against the header
# ============================================================================
def raised_cosine(t):
    t = np.asarray(t, dtype=float)
    edge = np.abs(np.abs(2 * ROLL_OFF * t) - 1) < 1e-9
    safe = np.where(edge, 0.0, t)
    out = np.sinc(safe) * np.cos(np.pi * ROLL_OFF * safe) / (1 - (2 * ROLL_OFF * safe) ** 2)
    return np.where(edge, np.pi / 4 * np.sinc(1 / (2 * ROLL_OFF)), out)


HEADER = (1 - 2 * np.array(header_bits(0))) * (1 + 1j)
OFFSETS = np.round(np.arange(-3.5, 3.5001, 0.01), 2)


def header_templates():
    """Ring samples expected over the fit span of a header for every sampling
    offset (positive when the on-time sample is late), one row each."""
    lags = np.arange(-PULSE_SPAN - 4, PULSE_SPAN + 5)
    rows = []
    for offset in OFFSETS:
        t = lags + offset
        pulse = np.where(np.abs(t) <= PULSE_SPAN, raised_cosine(t), 0.0)
        full = np.convolve(HEADER, pulse)
        rows.append(full[FIT_FIRST - lags[0]:FIT_LAST - lags[0]])
    return np.array(rows)


TEMPLATES = header_templates()


def header_phase(samples):
    """Sampling offset in symbols that best explains one ring header, and the
    normalized correlation at that offset."""
    y = np.asarray(samples[FIT_FIRST:FIT_LAST])
    fit = np.abs(TEMPLATES.conj() @ y) ** 2 / (
        np.sum(np.abs(TEMPLATES) ** 2, axis=1) * np.sum(np.abs(y) ** 2))
    best = int(np.argmax(fit))
    return float(OFFSETS[best]), float(np.sqrt(fit[best]))


# ============================================================================
# Ring recorder
# ============================================================================
async def record_ring(dut, ring):
    """(sample, hdr_start, lost) of every ring write. Writes are at least a
    symbol apart, so each raises acq_ring_valid anew."""
    while True:
        await RisingEdge(dut.acq_ring_valid)
        await FallingEdge(dut.clk)
        value = int(dut.acq_ring_data.value)
        sample = complex(signed(value >> 49, 12), signed((value >> 37) & 0xFFF, 12))
        ring.append((sample, (value >> 19) & 1, value & 1))


def ring_headers(ring):
    """(ring index, lost, samples) of every header written whole."""
    out = []
    for index, (_, start, lost) in enumerate(ring):
        if start and index + HDR_LEN <= len(ring):
            out.append((index, lost, [entry[0] for entry in ring[index:index + HDR_LEN]]))
    return out


# ============================================================================
# One restart
# ============================================================================
async def restart_at_phase(dut, drop, ppm, seed):
    """Plays the same multi-carrier stream with its first drop tuner samples
    left out, so that the first sample taken after reset and enable falls at
    input sample phase drop of a symbol, and checks the pull-in."""
    rng = np.random.default_rng(seed)
    sym = rx_stim.multicarrier_symbols(FRAMES, START, rng)
    i, q = rx_stim.tuner_samples(sym, ppm, 0.0, SNR_DB, AMPLITUDE, rng)
    adc_ps = 2 * int(round(10 * CLK_PS * (1 - ppm * 1e-6)))
    bench = Bench(dut)
    await bench.start(adc_ps, target=TARGET, agc_shift=AGC_SHIFT)
    ring = []
    cocotb.start_soon(record_ring(dut, ring))
    await bench.play(i[drop:], q[drop:])

    st = bench.status()
    found = bench.events["sync_found"]
    sync_frames = ((found[0] + drop) / 4 + START) / FRAME_LEN[0] if found else None
    step = dut.u_acq.u_timing.integ.value.to_signed() / 2 ** (TIMING_KI + 2)
    expected = ppm * 1e-6 * (1 << 25)
    headers = ring_headers(ring)
    phases = [header_phase(samples) for _, _, samples in headers]
    spacing = [b[0] - a[0] for a, b in zip(headers, headers[1:])]
    label = f"phase {drop}, {ppm} ppm"
    cocotb.log.info(f"{label}: sync after {sync_frames} frames, status {st}, events {bench.events}, "
                    f"integrator step {step:.0f} against {expected:.0f}, ring headers at "
                    f"{[index for index, _, _ in headers]}, lost {[lost for _, lost, _ in headers]}, "
                    f"sampling offset and fit {[(p, round(c, 3)) for p, c in phases]}")

    assert len(ring) == int(dut.ring_count.value), f"{len(ring)} ring writes seen of {int(dut.ring_count.value)}"
    failures = []
    if bench.events["overflow"]:
        failures.append("FIFO overflow")
    if not found or sync_frames > SYNC_FRAMES:
        failures.append(f"frame sync after {sync_frames} frames")
    if bench.events["sync_lost"]:
        failures.append(f"sync lost at tuner samples {bench.events['sync_lost']}")
    if len(headers) < MIN_HEADERS:
        failures.append(f"{len(headers)} whole ring headers")
    if any(lost for _, lost, _ in headers):
        failures.append("a ring header marked lost")
    if any(gap != FRAME_LEN[0] for gap in spacing):
        failures.append(f"ring headers {spacing} symbols apart")
    # At a clock offset the loop is still taking it up at the first ring
    # header, about a frame after sync, and lags by about a tenth of a symbol
    # even from a good start phase.
    for n, ((index, _, _), (offset, fit)) in enumerate(zip(headers, phases)):
        if fit < MIN_FIT:
            failures.append(f"ring header at {index} matches the header at only {fit:.3f}")
        elif abs(offset) > (MAX_PHASE_TAKE_UP if ppm and n == 0 else MAX_PHASE):
            failures.append(f"ring header at {index} sampled {offset} symbol off its instants")
    if not (st["frame_sync"] and st["timing"]):
        failures.append(f"status at the end {st}")
    bound = STEP_FRACTION * abs(expected) if ppm else STEP_PPM_ZERO * 1e-6 * (1 << 25)
    if abs(step - expected) > bound:
        failures.append(f"integrator step {step:.0f}, expected {expected:.0f}")
    assert not failures, f"{label}: " + ", ".join(failures)
    checker_clean(dut)


# ============================================================================
# Tests
# ============================================================================
# With drop tuner samples left out, the first sample taken lies 2 - drop
# samples before a symbol instant of the stimulus. At a zero timing step the
# front end then puts its on-time outputs a quarter symbol early (drop 0), on
# the symbol instants (1), a quarter symbol late (2) and half a symbol off
# (3), where the detector has its unstable zero.
SEED = 7


@cocotb.test()
async def restart_phase_0(dut):
    """On-time outputs a quarter symbol early at the start, 0 ppm."""
    await restart_at_phase(dut, 0, 0, SEED)


@cocotb.test()
async def restart_phase_1(dut):
    """On-time outputs on the symbol instants at the start, 0 ppm."""
    await restart_at_phase(dut, 1, 0, SEED)


@cocotb.test()
async def restart_phase_2(dut):
    """On-time outputs a quarter symbol late at the start, 0 ppm."""
    await restart_at_phase(dut, 2, 0, SEED)


@cocotb.test()
async def restart_phase_3(dut):
    """On-time outputs half a symbol off at the start, the detector's
    unstable zero, 0 ppm."""
    await restart_at_phase(dut, 3, 0, SEED)


@cocotb.test()
async def restart_phase_0_fast(dut):
    """Phase 0 with the tuner 100 ppm fast."""
    await restart_at_phase(dut, 0, 100, SEED)


@cocotb.test()
async def restart_phase_1_fast(dut):
    """Phase 1 with the tuner 100 ppm fast."""
    await restart_at_phase(dut, 1, 100, SEED)


@cocotb.test()
async def restart_phase_2_fast(dut):
    """Phase 2 with the tuner 100 ppm fast."""
    await restart_at_phase(dut, 2, 100, SEED)


@cocotb.test()
async def restart_phase_3_fast(dut):
    """Phase 3 with the tuner 100 ppm fast."""
    await restart_at_phase(dut, 3, 100, SEED)


@cocotb.test()
async def restart_phase_0_slow(dut):
    """Phase 0 with the tuner 100 ppm slow."""
    await restart_at_phase(dut, 0, -100, SEED)


@cocotb.test()
async def restart_phase_1_slow(dut):
    """Phase 1 with the tuner 100 ppm slow."""
    await restart_at_phase(dut, 1, -100, SEED)


@cocotb.test()
async def restart_phase_2_slow(dut):
    """Phase 2 with the tuner 100 ppm slow."""
    await restart_at_phase(dut, 2, -100, SEED)


@cocotb.test()
async def restart_phase_3_slow(dut):
    """Phase 3 with the tuner 100 ppm slow."""
    await restart_at_phase(dut, 3, -100, SEED)

# ============================================================================
# test_top_threshold.py : lock and decoding near the threshold
# ============================================================================

import cocotb
import numpy as np
from cocotb.triggers import First, RisingEdge

import harness
import replay
from harness import Bench, Cycles, Registers, TsMonitor, tables, tx
from stream import FRAME_CYCLES, configure

from dld_model import acq, constellation, ldpc_code  # noqa: E402, found through the model path that harness adds
from threshold import CASES, SEED, mode_of  # noqa: E402

LOCK_LIMIT = 30
OFFSET_HZ = 150e3
COUNTED_FRAMES = 8

# Frames from lock to the end of the counted codewords: up to one to the
# next header, one more for the first frame whose deinterleaved symbols all
# follow lock, and up to two for the processing of the last counted frame
AFTER_LOCK = COUNTED_FRAMES + 4

# Margins in dB above the floating-point threshold. 1.0 is the checked case
# and the others bracket the threshold of the design.
MARGINS = {"plus_1_00": 1.0, "plus_0_50": 0.5, "plus_0_00": 0.0, "plus_1_50": 1.5,
           "plus_2_00": 2.0, "plus_3_00": 3.0}
CHECKED = "plus_1_00"


def float_threshold(name):
    """The floating-point chain's threshold from the float step of make
    threshold, which runs before any stream."""
    path = harness.build_dir().parents[1] / "threshold" / "float.txt"
    if not path.exists():
        raise FileNotFoundError(f"no floating-point threshold in {path.name}, run make threshold")
    for line in path.read_text().splitlines():
        words = line.split()
        if words and words[0] == name:
            return float(words[2])
    raise KeyError(f"no floating-point threshold for {name}")


# ============================================================================
# Acquisition correlator on the recorded front end output
# ============================================================================
def search_results(first_cycle, last_cycle, hdr_mode):
    """Magnitude and the larger of the two component sums of every
    correlation result, from the on-time front end samples of the run
    through the correlator of the acquisition specification (section 4.2) in
    the stream's own header mode."""
    on_time = [(replay._signed(g["re"], 12), replay._signed(g["im"], 12)) for g in
               (replay.fields(v, replay.FE_ACQ)
                for _, v in replay.read_record("fe_acq", first_cycle, last_cycle))
               if g["on_time"]]
    samples = np.array(on_time, dtype=np.int64).reshape(-1, 2)
    re, im = samples[:, 0], samples[:, 1]
    p_re = np.concatenate([[0], re[:-1]])
    p_im = np.concatenate([[0], im[:-1]])
    d_re = np.clip((re * p_re + im * p_im + 2048) >> 12, -1024, 1023)
    d_im = np.clip((im * p_re - re * p_im + 2048) >> 12, -1024, 1023)

    # C[n] = sum over k = 1 .. L-1 of s[k] d[n - L + 1 + k]
    _, length, _ = acq.CORES[hdr_mode]
    signs = np.array(acq.reference_signs(tables.header_bits(hdr_mode), hdr_mode))
    weights = np.where(signs[1:] == 1, -1, 1).astype(np.int64)
    kernel = np.concatenate([weights[::-1], [0]])
    c_re = np.convolve(d_re, kernel)[:d_re.size]
    c_im = np.convolve(d_im, kernel)[:d_im.size]
    big = np.maximum(np.abs(c_re), np.abs(c_im))
    small = np.minimum(np.abs(c_re), np.abs(c_im))
    magnitude = big + (small >> 1)
    magnitude[:acq.WARM] = 0
    return magnitude, big


def search_figures(first_cycle, last_cycle, hdr_mode):
    """Smallest and largest frame peak, largest result more than two symbols
    from every frame's peak, and largest component sum. The results are cut
    into frames centred on the first peak, and each frame's peak is its
    largest result."""
    magnitude, component = search_results(first_cycle, last_cycle, hdr_mode)
    frame = tables.HDR_LEN[hdr_mode] + tables.BODY_LEN
    first = int(np.argmax(magnitude[:acq.WARM + frame]))
    near = np.zeros(magnitude.size, dtype=bool)
    peaks = []
    for begin in range(first - frame // 2, magnitude.size - frame + 1, frame):
        block = magnitude[max(begin, 0):begin + frame]
        peak = max(begin, 0) + int(np.argmax(block))
        peaks.append(int(magnitude[peak]))
        near[max(peak - 2, 0):peak + 3] = True
    return {"peak_min": min(peaks), "peak_max": max(peaks),
            "off_peak": int(magnitude[~near].max()), "component": int(component.max())}


# ============================================================================
# Codewords received after lock
# ============================================================================
def codewords_after_lock(lock_cycle, last_cycle):
    """LDPC output codewords whose every symbol was received after lock, as
    dicts of ldpc_outputs. With k the first frame whose header is written to
    the ring after lock, the deinterleaver's output frame k + 1 holds symbols
    of frames k and k + 1 only at M = 1, so the codewords that start in it
    or later are counted. Deinterleaver output frames pair with its input
    frames in order, and LDPC outputs with its inputs."""
    headers = [(cycle, item["frame_num"]) for cycle, item in
               ((c, replay.fields(v, replay.ACQ_RING)) for c, v in replay.read_record("acq_ring"))
               if item["hdr_start"]]
    first = next((number for cycle, number in headers if cycle > lock_cycle), None)
    if first is None:
        return []
    entered = [(cycle, item["frame_num"]) for cycle, item in
               ((c, replay.fields(v, replay.EQ_TDI)) for c, v in replay.read_record("fdi_tdi"))
               if item["frame_start"]]
    left = [cycle for cycle, value in replay.read_record("tdi_demap")
            if replay.fields(value, replay.TDI_DEMAP)["frame_start"]]
    index = next((n for n, (cycle, number) in enumerate(entered)
                  if cycle > lock_cycle and number == first + 1), None)
    if index is None or index >= len(left):
        return []
    starts = [cycle for cycle, value in replay.read_record("demap_ldpc")
              if replay.fields(value, replay.DEMAP_LDPC)["cw_start"]]
    outputs = replay.ldpc_outputs(0, last_cycle)
    return [word for cycle, word in zip(starts, outputs) if cycle > left[index]]


# ============================================================================
# One run
# ============================================================================
async def threshold_case(dut, name, margin_name):
    """Plays the case's mode at the float threshold plus the margin from a
    carrier offset of +150 kHz. Lock must rise within 30 frames with SI
    decided. Every codeword received after lock, over 8 frames, must
    converge, and no unflagged packet may be wrong, which is the float
    step's rule of a threshold."""
    case = CASES[name]
    mode = mode_of(case)
    snr_db = float_threshold(name) + MARGINS[margin_name]
    label = f"{name}_{margin_name}"
    frame = FRAME_CYCLES[case.hdr_mode]
    played = LOCK_LIMIT + AFTER_LOCK + 1
    regs = Registers()
    bench = Bench(dut, seed=SEED)
    sender, i_samples, q_samples = harness.make_stream(mode, played, SEED, snr_db,
                                                       offset_hz=OFFSET_HZ)
    harness.write_samples(SEED, i_samples, q_samples)
    monitor = TsMonitor(dut, sender.packets, allow_gaps=True)
    bench.regs = regs
    bench.mode = mode

    await bench.reset()
    await bench.load_tables(bch_t=mode.bch_t, test_m=mode.test_m)
    await configure(bench, regs, mode)
    cocotb.start_soon(monitor.run())
    bench.arm_watchdog(played * frame)
    await bench.play(SEED)
    start = int(dut.core_cycles.value)
    await First(RisingEdge(dut.lock), RisingEdge(dut.watchdog_expired))
    lock_cycle = int(dut.core_cycles.value)
    frames_to_lock = (lock_cycle - start) / frame
    locked = bool(int(dut.lock.value)) and frames_to_lock <= LOCK_LIMIT
    lines = [f"{label} SNR {snr_db:.2f} dB"]
    failures = []

    if not locked:
        lines.append(f"no lock within {frames_to_lock:.1f} frames")
        failures.append(lines[-1])
        end = lock_cycle
    else:
        status = await bench.apb.read(regs["DLD_REG_STATUS"])
        lines.append(f"lock after {frames_to_lock:.1f} frames")
        if not status & regs["DLD_STATUS_SI_LOCK_MASK"]:
            failures.append(f"lock without SI_LOCK, STATUS {status:#010x}")
        await Cycles(dut, AFTER_LOCK * frame)
        end = int(dut.core_cycles.value)
        words = codewords_after_lock(lock_cycle, end)
        failed = sum(1 for word in words if not word["converged"])
        lines.append(f"{len(words) - failed} of {len(words)} codewords converged")
        lines.append(f"{monitor.good} packets correct, {monitor.flagged} flagged")
        if len(words) < COUNTED_FRAMES * tables.DATA_LEN * constellation.BITS[case.qam] \
                // ldpc_code.CODE_LEN:
            failures.append(f"{len(words)} codewords received after lock")
        if failed:
            failures.append(f"{failed} of {len(words)} codewords did not converge")
        if not monitor.good:
            failures.append("no correct packet")
    failures += [f"TS: {error}" for error in monitor.errors[:10]]

    figures = search_figures(bench.start_cycles, max(lock_cycle, start + 3 * frame),
                             case.hdr_mode)
    lines.append(f"search peak {figures['peak_min']} to {figures['peak_max']}, "
                 f"off-peak {figures['off_peak']}, largest sum {figures['component']}")
    figure = ", ".join(lines)
    dut._log.info(figure)
    (harness.build_dir() / "threshold.txt").write_text(
        figure + (", fails" if failures else ", passes") + "\n")
    assert not failures, failures


def add_cases():
    """One test per mode and margin, named threshold_MODE_MARGIN."""
    for name in CASES:
        for margin_name in MARGINS:
            async def run(dut, name=name, margin_name=margin_name):
                await threshold_case(dut, name, margin_name)
            run.__name__ = run.__qualname__ = f"threshold_{name}_{margin_name}"
            globals()[run.__name__] = cocotb.test()(run)


add_cases()

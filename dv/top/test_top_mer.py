# ============================================================================
# test_top_mer.py : equalized MER at the top level against the float chain
# ============================================================================

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

import harness
import replay
from harness import Bench, Cycles, Registers, channel, tables, tx
from stream import FRAME_CYCLES, configure
from test_top_acq_enable import enable_at_sample, header_sample

from dld_model import rx_float  # noqa: E402, found through the model path that harness adds

SNR_DB = 25.0
MARGIN_DB = 0.5
SYMBOL_UNIT = 4096
MULTI, SINGLE = 0, 1

# Channel cases: profile, header mode, seed, Doppler in Hz, two iterations
# and frames played. The 0 dB echo runs with two iterations, as its stream
# tests do. Lock takes about 6 frames at PN420 and 8 at PN945, and the last
# played frame never reaches the deinterleaver. The figure counts the frames
# that end at the equalizer in lock, as the MER register does.
CASES = {
    "awgn":          ("awgn", 0, 71, 0.0, 0, 10),
    "two_path":      ("two_path", 0, 72, 0.0, 0, 10),
    "dense":         ("dense", 0, 76, 0.0, 0, 10),
    "echo_0db_40us": ("echo_40us", 2, 73, 0.0, 1, 14),
    "echo_pn420":    ("echo_40us", 0, 77, 0.0, 1, 11),
    "long_pn945":    ("long", 2, 74, 0.0, 0, 13),
    "doppler_20hz":  ("two_path", 0, 75, 20.0, 0, 10),
}


def frame_mer(symbols, sent):
    error = np.mean(np.abs(symbols - sent) ** 2)
    return 10 * np.log10(np.mean(np.abs(sent) ** 2) / error)


def delivered_frames(first_cycle, last_cycle):
    """Whole frames of equalized data symbols at the deinterleaver input, in
    units of the constellation, each with the cycle of its last symbol."""
    record = replay.read_record("fdi_tdi", first_cycle, last_cycle)
    words = [replay.fields(v, replay.EQ_TDI) for _, v in record]
    frames = []
    for index in range(len(words) // tables.DATA_LEN):
        chunk = words[index * tables.DATA_LEN:(index + 1) * tables.DATA_LEN]
        if not chunk[0]["frame_start"]:
            break
        values = [replay.fields(item["sym"], replay.SYM) for item in chunk]
        end_cycle = record[(index + 1) * tables.DATA_LEN - 1][0]
        frames.append((end_cycle,
                       np.array([replay._signed(v["re"], 14) + 1j * replay._signed(v["im"], 14)
                                 for v in values]) / SYMBOL_UNIT))
    return frames


def float_mers(mode, profile, seed, doppler_hz, frames, iterations, snr_db=SNR_DB):
    """MER of every frame of the floating-point chain, run on the very
    channel output that the stream is quantized from (the same noise and
    fades), after an ideal matched filter at four samples per symbol. A
    stream with a clock offset is compared with the same channel without
    it, which the chain cannot follow."""
    sender = tx.Transmitter(mode, seed=seed)
    samples = sender.samples(frames)
    rng = np.random.default_rng(seed + 1000)
    received = channel.apply(samples, rng, snr_db=snr_db, profile=profile, doppler_hz=doppler_hz)
    symbols = rx_float.matched_filter(received)
    sent = [sender.interleaved[f * tables.DATA_LEN:(f + 1) * tables.DATA_LEN]
            for f in range(frames)]
    _, mers = rx_float.FloatReceiver(mode).run(symbols, frames, 10 ** (-snr_db / 10),
                                                iterations=iterations, sent=sent)
    return list(mers)


async def mer_case(dut, name, carrier):
    """Plays a 16QAM rate 0.6 stream at 25 dB through the channel and takes
    the MER of every whole frame that reached the deinterleaver against the
    sent symbols. A frame is paired with the sent frame that gives it the
    highest MER, since the receiver numbers frames from its own first header.
    Every frame from frame sync on is logged and written to mer.txt, and the
    frames whose last symbol left the equalizer with lock high are counted.
    Their mean must come within 0.5 dB of the floating-point chain's mean
    over the same sent frames, with as many iterations and the same
    threshold factor."""
    profile, hdr_mode, seed, doppler_hz, two_iter, played = CASES[name]
    name = f"mer_{name}" + ("_sc" if carrier == SINGLE else "")
    regs = Registers()
    mode = tx.TxMode(hdr_mode=hdr_mode, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1,
                     carrier=carrier)
    bench = Bench(dut, seed=seed)
    sender, i_samples, q_samples = harness.make_stream(mode, played, seed, SNR_DB, profile,
                                                       doppler_hz=doppler_hz)
    harness.write_samples(seed, i_samples, q_samples)
    locked = await start_stream(bench, regs, mode, seed, played, two_iter=two_iter)
    await bench.wait_played()
    await Cycles(dut, FRAME_CYCLES[hdr_mode])

    reference = float_mers(mode, profile, seed, doppler_hz, played, 1 + two_iter)
    log_carrier(dut, bench, hdr_mode, locked)
    compare(dut, bench, name, sender, played, locked, reference, two_iter)


async def start_stream(bench, regs, mode, seed, played, ts_stall=0, **config):
    """Resets the harness, loads the tables, configures the registers (config
    goes to configure) and starts playing the sample file of seed. Returns
    the list that receives the core cycle of the first lock."""
    dut = bench.dut
    bench.regs = regs
    bench.mode = mode
    await bench.reset()
    await bench.load_tables(bch_t=mode.bch_t, test_m=mode.test_m)
    await configure(bench, regs, mode, **config)
    dut.ts_stall_level.value = ts_stall
    bench.arm_watchdog(int(1.5 * played * FRAME_CYCLES[mode.hdr_mode]) + 200_000)
    await bench.play(seed)
    locked = []

    async def watch_lock():
        await RisingEdge(dut.lock)
        locked.append(int(dut.core_cycles.value))

    cocotb.start_soon(watch_lock())
    return locked


def log_carrier(dut, bench, hdr_mode, locked):
    history = replay.carrier_history(bench.start_cycles, int(dut.core_cycles.value))
    sync = replay.last_sync_cycle(bench.start_cycles, int(dut.core_cycles.value))
    stages = None if sync is None else replay.carrier_stages(history, hdr_mode, sync)
    if stages is not None:
        dut._log.info(f"carrier: medium step at cycle {stages['medium_cycle']}, alias "
                      f"{'stepped' if stages['alias'] else 'kept'}, NCO "
                      f"{stages['held'] * replay.NCO_HZ:+.0f} Hz, first fine update at cycle "
                      f"{stages['fine_cycle']}, step {stages['fine_step'] * replay.NCO_HZ:+.0f} Hz"
                      f", lock at cycle {locked[0] if locked else None}")


def compare(dut, bench, name, sender, played, locked, reference, two_iter, min_frames=1):
    """Pairs every whole frame at the deinterleaver input with its sent
    frame, writes mer.txt and checks the mean over the frames in lock
    against the floating-point chain's mean over the same sent frames."""
    sent = [sender.interleaved[f * tables.DATA_LEN:(f + 1) * tables.DATA_LEN]
            for f in range(played)]
    frames = delivered_frames(bench.start_cycles, int(dut.core_cycles.value))
    assert frames, "no whole frame reached the deinterleaver"
    pairs = []
    for end_cycle, frame in frames:
        figures = [frame_mer(frame, reference) for reference in sent]
        index = int(np.argmax(figures))
        pairs.append((index, figures[index], bool(locked) and end_cycle >= locked[0]))
    assert locked, "lock never rose"

    # With two iterations the first frame delivered has no CIR of a previous
    # frame, so its window is not cleaned, and it is left out of both means
    counted = [(index, value) for index, value, in_lock in pairs[1 if two_iter else 0:]
               if in_lock]
    assert counted, "no whole frame reached the deinterleaver in lock"
    mer = float(np.mean([figure for _, figure in counted]))
    bound = float(np.mean([reference[index] for index, _ in counted]))
    figure = (f"{name} {mer:.2f} dB over {len(counted)} frames, float chain {bound:.2f} dB, "
              f"difference {bound - mer:.2f} dB")
    table = ", ".join(f"{index}: {value:.2f} / {reference[index]:.2f}"
                      + ("" if in_lock else " (before lock)")
                      for index, value, in_lock in pairs)
    dut._log.info(figure + ", per frame from frame sync (sent frame: top / float) " + table)
    (harness.build_dir() / "mer.txt").write_text(
        f"{figure}\n  per frame from frame sync (sent frame: top / float): {table}\n")
    assert len(counted) >= min_frames, f"{len(counted)} frames in lock, {min_frames} expected"
    assert mer >= bound - MARGIN_DB, figure


# ============================================================================
# AWGN with the transmitter's symbol clock 100 ppm slow
# ============================================================================
# The channel model's clock offset is that of the tuner against the
# transmitter, so a transmitter 100 ppm slow is a tuner 100 ppm fast. The
# tuner runs at its nominal rate against the core.
CLOCK_MODE = tx.TxMode(hdr_mode=2, qam=tables.QAM_64, rate=tables.RATE_06, tdi_m=3,
                       test_m=(1, 3))
CLOCK_SNR_DB = 27.0
CLOCK_PPM = 100.0
CLOCK_SEED = 78
CLOCK_LEAD_SYMBOLS = 1146

# TS consumer ready nine cycles in ten, stall probability in 1/256
TS_STALL_LEVEL = 26


async def mer_clock_case(dut, name, played, min_frames):
    """PN945 forced, 64QAM rate 0.6, two iterations and M = 3 on AWGN at 27
    dB with the transmitter 100 ppm slow. RX_ENABLE is set 1,146 symbols
    before the first header of frame 1 reaches the ADC, the DRAM stalls at
    random and the TS consumer is ready nine cycles in ten. At least
    min_frames frames must end in lock, and their mean MER must come within
    0.5 dB of the floating-point chain's."""
    mode = CLOCK_MODE
    regs = Registers()
    bench = Bench(dut, seed=CLOCK_SEED)
    sender, i_samples, q_samples = harness.make_stream(mode, played, CLOCK_SEED, CLOCK_SNR_DB,
                                                       ppm=CLOCK_PPM)
    harness.write_samples(CLOCK_SEED, i_samples, q_samples)
    locked = await start_stream(bench, regs, mode, CLOCK_SEED, played, ts_stall=TS_STALL_LEVEL,
                                two_iter=1, forced_mode=mode.hdr_mode, enable=False)
    header = header_sample(mode, 1, CLOCK_PPM)
    enabled, _ = await enable_at_sample(bench, regs, header - tx.SPS * CLOCK_LEAD_SYMBOLS)
    bench.enabled_at = [enabled]
    await bench.wait_played()
    await Cycles(dut, FRAME_CYCLES[mode.hdr_mode])

    dut._log.info(f"{name}: RX_ENABLE at core cycle {enabled}, lock at "
                  f"{locked[0] - enabled if locked else None} cycles after it")
    reference = float_mers(mode, "awgn", CLOCK_SEED, 0.0, played, 2, snr_db=CLOCK_SNR_DB)
    log_carrier(dut, bench, mode.hdr_mode, locked)
    compare(dut, bench, name, sender, played, locked, reference, 1, min_frames=min_frames)


# Lock comes about 5 frames after the enable, and the last frame played
# never reaches the deinterleaver
@cocotb.test()
async def mer_awgn_pn945_100ppm(dut):
    await mer_clock_case(dut, "mer_awgn_pn945_100ppm", played=15, min_frames=6)


@cocotb.test()
async def mer_awgn_100ppm_short(dut):
    await mer_clock_case(dut, "mer_awgn_100ppm_short", played=12, min_frames=5)


def add_cases():
    """One test per channel and carrier mode, named mer_CASE and
    mer_CASE_sc."""
    for case in CASES:
        for carrier, suffix in ((MULTI, ""), (SINGLE, "_sc")):
            async def run(dut, case=case, carrier=carrier):
                await mer_case(dut, case, carrier)
            run.__name__ = run.__qualname__ = f"mer_{case}{suffix}"
            globals()[run.__name__] = cocotb.test()(run)


add_cases()

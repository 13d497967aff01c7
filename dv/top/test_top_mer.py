# ============================================================================
# test_top_mer.py : equalized MER at the top level against the float chain
# ============================================================================

import cocotb
import numpy as np

import harness
import replay
from harness import Bench, Cycles, Registers, channel, tables, tx
from stream import FRAME_CYCLES, configure

from dld_model import rx_float  # noqa: E402, found through the model path that harness adds

SNR_DB = 25.0
FRAMES = 10
FLOAT_FRAMES = 4
MARGIN_DB = 0.5
SYMBOL_UNIT = 4096


def frame_mer(symbols, sent):
    error = np.mean(np.abs(symbols - sent) ** 2)
    return 10 * np.log10(np.mean(np.abs(sent) ** 2) / error)


def delivered_frames(first_cycle, last_cycle):
    """Whole frames of equalized data symbols at the deinterleaver input, in
    units of the constellation."""
    words = [replay.fields(v, replay.EQ_TDI)
             for _, v in replay.read_record("fdi_tdi", first_cycle, last_cycle)]
    frames = []
    for index in range(len(words) // tables.DATA_LEN):
        chunk = words[index * tables.DATA_LEN:(index + 1) * tables.DATA_LEN]
        if not chunk[0]["frame_start"]:
            break
        values = [replay.fields(item["sym"], replay.SYM) for item in chunk]
        frames.append(np.array([replay._signed(v["re"], 14) + 1j * replay._signed(v["im"], 14)
                                for v in values]) / SYMBOL_UNIT)
    return frames


def float_mer(mode, profile, seed, doppler_hz, frames):
    """Mean MER of the floating-point chain over the first frames of the very
    channel output that the stream is quantized from, after an ideal matched
    filter at four samples per symbol."""
    sender = tx.Transmitter(mode, seed=seed)
    samples = sender.samples(frames)
    rng = np.random.default_rng(seed + 1000)
    received = channel.apply(samples, rng, snr_db=SNR_DB, profile=profile, doppler_hz=doppler_hz)
    symbols = rx_float.matched_filter(received)
    sent = [sender.interleaved[f * tables.DATA_LEN:(f + 1) * tables.DATA_LEN]
            for f in range(FLOAT_FRAMES)]
    _, mer = rx_float.FloatReceiver(mode).run(symbols, FLOAT_FRAMES, 10 ** (-SNR_DB / 10),
                                               iterations=2, sent=sent)
    return float(np.mean(mer))


async def mer_case(dut, name, profile, hdr_mode, seed, doppler_hz=0.0, two_iter=0,
                   played=FRAMES):
    """Plays a 16QAM rate 0.6 stream at 25 dB through the profile and takes
    the MER of every whole frame that reached the deinterleaver against the
    sent symbols. A frame is paired with the sent frame that gives it the
    highest MER, since the receiver numbers frames from its own first header.
    The mean must come within 0.5 dB of the floating-point chain's mean over
    the first four frames of the same channel output, with two iterations
    whatever the receiver is set to."""
    regs = Registers()
    mode = tx.TxMode(hdr_mode=hdr_mode, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    bench = Bench(dut, seed=seed)
    sender, i_samples, q_samples = harness.make_stream(mode, played, seed, SNR_DB, profile,
                                                       doppler_hz=doppler_hz)
    harness.write_samples(seed, i_samples, q_samples)
    bench.regs = regs
    bench.mode = mode

    await bench.reset()
    await bench.load_tables(bch_t=mode.bch_t, test_m=mode.test_m)
    await configure(bench, regs, mode, two_iter=two_iter)
    bench.arm_watchdog(int(1.5 * played * FRAME_CYCLES[hdr_mode]) + 200_000)
    await bench.play(seed)
    await bench.wait_played()
    await Cycles(dut, FRAME_CYCLES[hdr_mode])

    sent = [sender.interleaved[f * tables.DATA_LEN:(f + 1) * tables.DATA_LEN]
            for f in range(played)]
    frames = delivered_frames(bench.start_cycles, int(dut.core_cycles.value))
    assert frames, "no whole frame reached the deinterleaver"
    measured = [max(frame_mer(frame, reference) for reference in sent) for frame in frames]
    mer = float(np.mean(measured))
    bound = float_mer(mode, profile, seed, doppler_hz, played)
    figure = (f"{name} {mer:.2f} dB over {len(frames)} frames, float chain {bound:.2f} dB, "
              f"difference {bound - mer:.2f} dB")
    dut._log.info(figure + f", per frame {', '.join(f'{m:.2f}' for m in measured)}")
    (harness.build_dir() / "mer.txt").write_text(figure + "\n")
    assert mer >= bound - MARGIN_DB, figure


@cocotb.test()
async def mer_awgn(dut):
    await mer_case(dut, "mer_awgn", "awgn", 0, 71)


@cocotb.test()
async def mer_two_path(dut):
    await mer_case(dut, "mer_two_path", "two_path", 0, 72)


@cocotb.test()
async def mer_echo_0db_40us(dut):
    # The echo lies past the PN420 core, so the case runs at PN945 as the
    # stream tests do, with the second reconstruction iteration. Lock takes
    # longer there, and the second iteration needs two frames of decisions,
    # so more frames are played.
    await mer_case(dut, "mer_echo_0db_40us", "echo_40us", 2, 73, two_iter=1, played=14)


@cocotb.test()
async def mer_long_pn945(dut):
    await mer_case(dut, "mer_long_pn945", "long", 2, 74)


@cocotb.test()
async def mer_doppler_20hz(dut):
    await mer_case(dut, "mer_doppler_20hz", "two_path", 0, 75, doppler_hz=20.0)

# ============================================================================
# segments.py : streams of several data modes and their checks
# ============================================================================

import dataclasses

import numpy as np
from cocotb.triggers import RisingEdge

import cocotb
import harness
import replay
from harness import Bench, Registers, TsMonitor, tables, tx
from stream import (AGC_SHIFT, AGC_TARGET, CHAIN_CONFIG, FRAME_CYCLES, LDPC_MAX_ITERS,
                    LDPC_OFFSET, TS_FLYWHEEL, configure)
from dld_model import constellation, demap, ldpc_code, tdi

TS_BITS = 8 * harness.TS_LEN
RATE_NAMES = {tables.RATE_04: "0.4", tables.RATE_06: "0.6", tables.RATE_08: "0.8"}
QAM_NAMES = {tables.QAM_4NR: "4QAM-NR", tables.QAM_4: "4QAM", tables.QAM_16: "16QAM",
             tables.QAM_32: "32QAM", tables.QAM_64: "64QAM"}


@dataclasses.dataclass
class Segment:
    """Frames of one data mode. lead_bits random coded bits go ahead of the
    first codeword, so that its codewords start away from the frame that the
    receiver realigns on. Codewords that start before frame first_counted of
    the segment are not counted on. A segment with counted False only carries
    the stream through acquisition or past the deinterleaver delay. M, the
    header mode and the carrier mode are those of the segment before unless
    given."""
    qam: int
    rate: int
    frames: int
    counted: bool = True
    lead_bits: int = 0
    first_counted: int = 0
    tdi_m: int = None
    hdr_mode: int = None
    carrier: int = None

    @property
    def name(self):
        return f"{QAM_NAMES[self.qam]} rate {RATE_NAMES[self.rate]}"


def packets_per_codeword(rate, bch_t=1):
    return tx.ts_bits_per_codeword(rate, bch_t) // TS_BITS


class SegmentTransmitter(tx.Transmitter):
    """Transmitter whose data modes follow a list of segments. Each segment
    sends whole codewords only and fills what is left of its frames with
    random coded bits, so the packets that it carries are exactly those of
    its codewords."""

    def __init__(self, mode, segments, seed, si_override=None):
        super().__init__(mode, seed)
        self.plan = segments
        self.segments = []
        self.si_override = si_override or {}

    def body(self, data, si_pattern, carrier=None):
        """A frame listed in si_override is sent with the SI pattern given
        there in place of its own mode's."""
        frame = len(self.bodies)
        return super().body(data, self.si_override.get(frame, si_pattern), carrier)

    def changes(self, base):
        out = {}
        frame = 0
        mode = base
        for segment in self.plan:
            mode = dataclasses.replace(mode, qam=segment.qam, rate=segment.rate)
            for name in ("tdi_m", "hdr_mode", "carrier"):
                if getattr(segment, name) is not None:
                    mode = dataclasses.replace(mode, **{name: getattr(segment, name)})
            out[frame] = mode
            frame += segment.frames
        return out

    @property
    def frames(self):
        return sum(segment.frames for segment in self.plan)

    def data_symbols(self, frames, mode=None):
        mode = mode or self.mode
        segment = self.plan[len(self.segments)]
        assert frames == segment.frames and (mode.qam, mode.rate) == (segment.qam, segment.rate)
        nr = mode.qam == tables.QAM_4NR
        bits_per_sym = 1 if nr else constellation.BITS[mode.qam]
        total = frames * tables.DATA_LEN * bits_per_sym
        codewords = (total - segment.lead_bits) // ldpc_code.CODE_LEN
        per_cw = tx.ts_bits_per_codeword(mode.rate, mode.bch_t)
        packets = tx.ts_packets(codewords * per_cw // TS_BITS, self.rng)
        stream = tx.bytes_to_bits(packets.reshape(-1))
        code = self.code(mode.rate)
        parts = [self.rng.integers(0, 2, segment.lead_bits, dtype=np.uint8)]
        parts += [tx.encode_codeword(stream[i * per_cw:(i + 1) * per_cw], mode, code)
                  for i in range(codewords)]
        used = segment.lead_bits + codewords * ldpc_code.CODE_LEN
        parts.append(self.rng.integers(0, 2, total - used, dtype=np.uint8))
        coded = np.concatenate(parts)
        if nr:
            coded = tx.nr_encode(coded)
        starts = segment.lead_bits + ldpc_code.CODE_LEN * np.arange(codewords)
        counted = int(np.sum(starts >= segment.first_counted * total // frames))
        self.segments.append({"segment": segment, "packets": len(packets),
                              "codewords": codewords,
                              "min_good": counted * per_cw // TS_BITS if segment.counted else 0})
        self.packets = packets
        return constellation.map_bits(coded, mode.qam)


def good_per_segment(sender, monitor):
    """Correct unflagged packets seen, per segment of the sent stream."""
    bounds = np.cumsum([0] + [item["packets"] for item in sender.segments])
    counts = [0] * len(sender.segments)
    for data, error in monitor.seen:
        index = monitor.lookup.get(data)
        if error or index is None or bytes(monitor.packets[index]) != data:
            continue
        counts[int(np.searchsorted(bounds, index, side="right")) - 1] += 1
    return counts


# ============================================================================
# Demapper replay with the codeword phase search
# ============================================================================
def check_demap_search(first_cycle, last_cycle, fail_count, book=None):
    """Demapper output against the model with the NR codebook loaded. The
    model's phase search takes the decoder results as recorded at the
    decoder output, at the cycle of each codeword's last beat. The design
    takes the result when the decoder reports it, which can be earlier than
    its last output beat, so a switch that falls within that difference of
    an NR or 32QAM frame start may be placed one frame pair apart."""
    book = tables.nr_codebook() if book is None else book
    model = demap.Demapper(book, fail_count=fail_count)
    events = []
    for cycle, value in replay.read_record("ldpc_outer", first_cycle, last_cycle):
        beat = replay.fields(value, replay.LDPC_OUTER)
        if beat["cw_last"]:
            events.append((cycle, 0, beat["converged"]))
    for cycle, value in replay.read_record("tdi_demap", first_cycle, last_cycle):
        events.append((cycle, 1, value))
    for _, kind, value in sorted(events, key=lambda event: (event[0], event[1])):
        if kind == 0:
            model.framer.decoded(not value)
            continue
        item = replay.fields(value, replay.TDI_DEMAP)
        sym = replay.fields(item["sym"], replay.SYM)
        mode = replay.fields(item["mode"], replay.MODE)
        model.push(replay._signed(sym["re"], 14), replay._signed(sym["im"], 14), sym["csi"],
                   item["frame_start"], mode["qam"], mode["rate"], item["disc"])
    got = replay.ldpc_inputs(first_cycle, last_cycle)
    errors = []
    for n, (g, w) in enumerate(zip(got, model.codewords)):
        if (g[0], g[1], list(g[2])) != (w[0], w[1], list(w[2])):
            errors.append(f"codeword {n}: rate, disc or LLRs differ from the model")
        if len(errors) > 10:
            break
    if len(got) != len(model.codewords):
        errors.append(f"{len(got)} complete codewords, the model gives {len(model.codewords)}")
    return min(len(got), len(model.codewords)), errors, model.framer.phase_switches


def check_tdi_filling(first_cycle, last_cycle):
    """Deinterleaver of the small build, whose depth is 240 whatever the mode
    word says, against the fill model. Every output is compared, and there
    must be exactly as many as the model gives, which is none before 2,652 M
    visits. Returns the inputs taken by the model and the errors."""
    inputs = [replay.fields(v, replay.EQ_TDI)
              for _, v in replay.read_record("fdi_tdi", first_cycle, last_cycle)]
    outputs = [replay.fields(v, replay.TDI_DEMAP)
               for _, v in replay.read_record("tdi_demap", first_cycle, last_cycle)]
    start = next((n for n, item in enumerate(inputs) if item["frame_start"]), None)
    if start is None:
        return 0, ["no frame start reached the deinterleaver"]
    model = tdi.TdiModel(replay.fields(inputs[start]["mode"], replay.MODE), small=True)
    expected = [out for out in (model.push(item["sym"], replay.fields(item["mode"], replay.MODE))
                                for item in inputs[start:]) if out is not None]
    errors = []
    for n, (got, want) in enumerate(zip(outputs, expected)):
        word, frame_start, mode, disc = want
        if (got["sym"], got["frame_start"], replay.fields(got["mode"], replay.MODE),
                got["disc"]) != (word, int(frame_start), mode, int(disc)):
            errors.append(f"output {n} differs from the fill model")
            break
    if len(outputs) != len(expected):
        errors.append(f"{len(outputs)} outputs after {len(inputs) - start} inputs, "
                      f"the model gives {len(expected)}")
    return len(inputs) - start, errors


def demapper_replay(first_cycle, last_cycle, fail_count, results):
    compared, errors, switches = check_demap_search(first_cycle, last_cycle, fail_count)
    results["phase switches"] = switches
    return compared, errors


# ============================================================================
# Stream run
# ============================================================================
async def run_segments(dut, name, hdr_mode, segments, seed, snr_db=25.0, fail_count=None,
                       tdi_m=1, small=False, before_enable=None, carrier=0, two_iter=0,
                       during=None, profile="awgn", doppler_hz=0.0, steps=(),
                       si_override=None, replays=True):
    """Plays one stream of the given segments and checks every packet, the
    count of correct packets of each counted segment, the header mode found
    by the automatic search and every unit replay. In the small build the
    replays end at the deinterleaver input, because at M = 240 no symbol
    leaves the deinterleaver within a short stream. Where the header mode
    changes, the header mode found must be the last one sent, acquisition is
    not replayed and the frame processing is replayed over the frames
    announced in the first header mode, because those models take one header
    mode per run. during(bench, sender) runs beside the stream. The stream
    passes through the channel profile, each path fading at doppler_hz, and
    takes the channel's carrier steps. si_override maps a frame to the SI
    pattern sent in it in place of its own mode's. Without replays only the
    packets, the lock and the header mode are checked, for a run made
    without records. Returns the bench, the sender, the monitor, the
    compared counts and the failures."""
    regs = Registers()
    first = segments[0]
    mode = tx.TxMode(hdr_mode=hdr_mode, qam=first.qam, rate=first.rate, tdi_m=tdi_m,
                     carrier=carrier)
    bench = Bench(dut, seed=seed)
    sender = SegmentTransmitter(mode, segments, seed, si_override)
    frames = sender.frames
    changes = sender.changes(mode)
    samples = sender.samples(frames, changes)
    hdr_modes = sorted({changed.hdr_mode for changed in changes.values()})
    last_hdr_mode = changes[max(changes)].hdr_mode
    frame_cycles = max(FRAME_CYCLES[h] for h in hdr_modes)
    i_samples, q_samples = harness.receive(samples, seed, snr_db, profile, doppler_hz, steps)
    harness.write_samples(seed, i_samples, q_samples)
    if doppler_hz:
        frame_samples = tx.SPS * (tables.HDR_LEN[hdr_mode] + tables.BODY_LEN)
        power = harness.faded_power_db(samples, seed, profile, doppler_hz, frame_samples)
        dut._log.info("faded power per frame (dB): " + " ".join(f"{p:.1f}" for p in power))
    monitor = TsMonitor(dut, sender.packets, allow_gaps=True)
    bench.regs = regs
    bench.mode = mode

    await bench.reset()
    if small:
        await bench.load_tables(bch_t=mode.bch_t, test_m=mode.test_m, skip=(harness.TBL_NR,))
    else:
        await bench.load_tables(bch_t=mode.bch_t, test_m=mode.test_m)
    if before_enable:
        await before_enable(bench)
    if fail_count is not None:
        await bench.apb.write(regs["DLD_REG_DEMAP"],
                              fail_count << regs["DLD_DEMAP_PHASE_FAIL_COUNT_SHIFT"])
    await configure(bench, regs, mode, two_iter=two_iter)
    dut.ts_stall_level.value = 32
    cocotb.start_soon(monitor.run())
    bench.arm_watchdog(int(1.5 * frames * frame_cycles) + 200_000)
    await bench.play(seed)
    if during:
        cocotb.start_soon(during(bench, sender))
    played = int(dut.core_cycles.value)
    locked = []

    async def watch_lock():
        await RisingEdge(dut.lock)
        locked.append((int(dut.core_cycles.value) - played) / FRAME_CYCLES[hdr_mode])

    cocotb.start_soon(watch_lock())
    await bench.wait_played()
    await harness.wait_drained(dut, harness.DRAIN_QUIET_CYCLES, 2 * frame_cycles)

    failures = []
    rx_mode = await bench.apb.read(regs["DLD_REG_RX_MODE"])
    found = (rx_mode & regs["DLD_RX_MODE_HDR_MODE_MASK"]) >> regs["DLD_RX_MODE_HDR_MODE_SHIFT"]
    dut._log.info(f"header mode found {found}, sent {last_hdr_mode}")
    if found != last_hdr_mode:
        failures.append(f"RX_MODE.HDR_MODE {found}, the stream ends in header mode "
                        f"{last_hdr_mode}")

    cycles, rate = bench.throughput()
    dut._log.info(f"{cycles} core cycles at {rate:.0f} cycles per second")
    with (harness.build_dir() / "throughput.txt").open("a") as log:
        log.write(f"{name} {cycles} {rate:.0f}\n")
    dut._log.info(f"TS: {monitor.received} packets, {monitor.good} correct, "
                  f"{monitor.flagged} flagged, {len(monitor.errors)} errors")
    failures += [f"TS: {error}" for error in monitor.errors[:10]]

    # A segment is counted on only if it starts in or after the frame that was
    # being played when lock rose, since every frame from there on is decoded.
    if locked:
        dut._log.info(f"lock after {locked[0]:.1f} frames")
    else:
        failures.append("lock never rose")
    first_frame = 0
    for item, good in zip(sender.segments, good_per_segment(sender, monitor)):
        segment = item["segment"]
        if segment.counted and (not locked or first_frame < int(locked[0])):
            failures.append(f"{segment.name}: starts at frame {first_frame}, before lock")
        first_frame += segment.frames
        dut._log.info(f"{segment.name}: {good} of {item['packets']} packets correct, "
                      f"at least {item['min_good']} expected")
        if good < item["min_good"]:
            failures.append(f"{segment.name}: {good} correct packets, "
                            f"at least {item['min_good']} expected")

    results = {}
    if not replays:
        return bench, sender, monitor, results, failures

    end = int(dut.core_cycles.value)
    start = bench.start_cycles
    sample_path = harness.build_dir() / f"samples_{seed}.hex"
    search = fail_count if fail_count is not None else 4
    chain_config = dataclasses.replace(CHAIN_CONFIG, two_iter=two_iter, qam=first.qam,
                                       tdi_m=tdi_m, carrier=carrier)
    single = len(hdr_modes) == 1
    announced = None
    if not single:
        announced = 0
        for frame, _ in replay.ring_snapshots(start, end, hdr_mode):
            if frame["hdr_mode"] != hdr_mode:
                break
            announced += 1
    checks = [
        ("front end", lambda: replay.check_frontend(sample_path, start, end, AGC_TARGET,
                                                    AGC_SHIFT, 129)),
        ("frame ring", lambda: replay.check_fring(start, end)),
        ("channel estimator and header removal",
         lambda: replay.check_frame_units(start, end, chain_config, hdr_mode, announced)),
        ("frame processing", lambda: replay.check_frames(start, end, chain_config, hdr_mode,
                                                         announced)),
    ]
    if single:
        checks.insert(1, ("acquisition", lambda: replay.check_acq_ring(start, end, hdr_mode)))
    if small:
        checks.append(("deinterleaver", lambda: check_tdi_filling(start, end)))
    else:
        checks += [
            ("deinterleaver", lambda: replay.check_tdi(start, end)),
            ("demapper", lambda: demapper_replay(start, end, search, results)),
            ("LDPC decoder", lambda: replay.check_ldpc(start, end, LDPC_MAX_ITERS,
                                                       LDPC_OFFSET)),
            ("outer decoder", lambda: replay.check_ts(monitor.seen, start, end, mode.bch_t,
                                                      TS_FLYWHEEL)),
        ]
    replay_failures, compared = replay.run_checks(dut._log, checks)
    failures += replay_failures
    results.update(compared)
    return bench, sender, monitor, results, failures

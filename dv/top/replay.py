# ============================================================================
# replay.py : unit inputs recorded at the top level, replayed through models
# ============================================================================

import pathlib

import numpy as np

from harness import build_dir
from dld_model import (chain, chest, demap, fring, frontend, hdrrm, ldpc, ldpc_code, outer, tables,
                       tdi, tx, xform)


def fields(value, layout):
    """Split a packed value, layout listed from the most significant field."""
    return {name: (value >> shift) & mask for name, shift, mask in _shifts(layout)}


_layouts = {}


def _shifts(layout):
    key = id(layout)
    entry = _layouts.get(key)
    if entry is None or entry[0] is not layout:
        total = sum(width for _, width in layout)
        shifts = []
        for name, width in layout:
            total -= width
            shifts.append((name, total, (1 << width) - 1))
        entry = (layout, shifts)
        _layouts[key] = entry
    return entry[1]


MODE = [("carrier", 1), ("qam", 3), ("rate", 2), ("tdi_m", 10)]
EQ_TDI = [("sym", 32), ("frame_start", 1), ("frame_num", 16), ("mode", 16), ("disc", 1)]
TDI_DEMAP = [("sym", 32), ("frame_start", 1), ("mode", 16), ("disc", 1)]


_records = {}


def read_record(name, first_cycle=0, last_cycle=None):
    path = pathlib.Path(build_dir()) / f"{name}.txt"
    if not path.exists():
        raise FileNotFoundError(f"no record of stream {name}")

    # Several replays read the same record, so each file is parsed once for
    # as long as it keeps its size and time
    stat = path.stat()
    stamp = (stat.st_size, stat.st_mtime_ns)
    cached = _records.get(path)
    if cached is None or cached[0] != stamp:
        parsed = []
        for line in path.read_text().split("\n"):
            if not line.strip():
                continue
            cycle, value = line.split()
            parsed.append((int(cycle), int(value, 16)))
        cached = (stamp, parsed)
        _records[path] = cached
    return [item for item in cached[1]
            if item[0] >= first_cycle and (last_cycle is None or item[0] <= last_cycle)]


def run_checks(log, checks):
    """Runs each (unit, check) pair, logs its figures and returns the
    failures and the count each unit compared. A unit that compared nothing
    fails, because its replay then checked nothing."""
    failures = []
    compared_by_unit = {}
    for unit, check in checks:
        compared, errors = check()
        compared_by_unit[unit] = compared
        log.info(f"replay of the {unit}: {compared} compared, {len(errors)} errors")
        if not compared:
            failures.append(f"{unit}: nothing to compare")
        failures += [f"{unit}: {error}" for error in errors[:3]]
    return failures, compared_by_unit


def _split_at_disc(items):
    """Lists of items, a new one at every discontinuity that follows a frame
    start. Items ahead of the first frame start stay with the first list."""
    parts = [[]]
    started = False
    for item in items:
        if item["disc"] and started:
            parts.append([])
            started = False
        parts[-1].append(item)
        started = started or bool(item["frame_start"])
    return parts if parts[0] else []


def check_tdi(first_cycle, last_cycle):
    """Every output of the deinterleaver against the fill model. A
    discontinuity on the input restarts the deinterleaver, and so does a
    frame of another M or carrier mode. The first output of each fill carries
    a discontinuity, so the model starts again at each and every fill is
    compared on its own. Returns the number of outputs compared and a list of
    mismatches. A fill that ends before the model gives its first output
    has no output discontinuity of its own, so it takes no output run."""
    inputs = [fields(v, EQ_TDI) for _, v in read_record("fdi_tdi", first_cycle, last_cycle)]
    outputs = [fields(v, TDI_DEMAP) for _, v in read_record("tdi_demap", first_cycle, last_cycle)]
    fills = [part for fill in _split_at_disc(inputs)
             for part in tdi.split_at_depth(fill, lambda item: fields(item["mode"], MODE))]
    drained = _split_at_disc(outputs)
    taken = 0
    errors = []
    compared = 0
    for fill, fill_inputs in enumerate(fills):
        label = f"fill {fill}, " if len(fills) > 1 else ""
        start = next((n for n, item in enumerate(fill_inputs) if item["frame_start"]), None)
        if start is None:
            errors.append(f"{label}no frame start reached the deinterleaver")
            continue
        model = tdi.TdiModel(fields(fill_inputs[start]["mode"], MODE))
        expected = []
        for item in fill_inputs[start:]:
            out = model.push(item["sym"], fields(item["mode"], MODE))
            if out is not None:
                expected.append(out)
        if not expected:
            continue
        fill_outputs = drained[taken] if taken < len(drained) else []
        taken += 1
        for n, (got, want) in enumerate(zip(fill_outputs, expected)):
            word, frame_start, mode, disc = want
            if (got["sym"], got["frame_start"], fields(got["mode"], MODE), got["disc"]) != (
                    word, int(frame_start), mode, int(disc)):
                errors.append(f"{label}output {n}: got {got}, expected word {word:#x} start "
                              f"{frame_start} mode {mode} disc {disc}")
                if len(errors) > 10:
                    break
        if len(fill_outputs) > len(expected):
            errors.append(f"{label}{len(fill_outputs) - len(expected)} outputs more than the model gives")
        compared += min(len(fill_outputs), len(expected))
    if len(drained) > taken:
        errors.append(f"{len(drained) - taken} output runs without a fill that gives them")
    return compared, errors


# ============================================================================
# LDPC decoder
# ============================================================================
DEMAP_LDPC = [("llr", 48), ("cw_start", 1), ("rate", 2), ("disc", 1)]
LDPC_OUTER = [("bits", 32), ("nbits", 6), ("cw_start", 1), ("cw_last", 1), ("rate", 2),
              ("converged", 1), ("iters", 6), ("disc", 1)]


def _signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) & 1 else value


def ldpc_inputs(first_cycle, last_cycle):
    """Complete input codewords as (rate, disc, 7,488 LLRs)."""
    words = []
    current = None
    for _, value in read_record("demap_ldpc", first_cycle, last_cycle):
        beat = fields(value, DEMAP_LDPC)
        if beat["cw_start"]:
            current = (beat["rate"], beat["disc"], [])
        if current is None:
            continue
        current[2].extend(_signed((beat["llr"] >> (6 * lane)) & 0x3F, 6) for lane in range(8))
        if len(current[2]) == ldpc_code.CODE_LEN:
            words.append(current)
            current = None
    return words


def ldpc_outputs(first_cycle, last_cycle):
    """Output codewords as dicts of rate, disc, converged, iters and bits."""
    words = []
    current = None
    for _, value in read_record("ldpc_outer", first_cycle, last_cycle):
        beat = fields(value, LDPC_OUTER)
        if beat["cw_start"]:
            current = {"rate": beat["rate"], "disc": beat["disc"], "bits": []}
        if current is None:
            continue
        current["bits"].extend((beat["bits"] >> i) & 1 for i in range(beat["nbits"]))
        if beat["cw_last"]:
            current["converged"] = beat["converged"]
            current["iters"] = beat["iters"]
            words.append(current)
            current = None
    return words


def check_ldpc(first_cycle, last_cycle, max_iters, offset, dense_08=False):
    """Every decoded codeword against the decoder model, with the real-time
    abort off. Returns the number compared and a list of mismatches."""
    codes = {code.rate: code for code in ldpc_code.standard_codes(dense_08)}
    inputs = ldpc_inputs(first_cycle, last_cycle)
    outputs = ldpc_outputs(first_cycle, last_cycle)
    errors = []
    for n, ((rate, disc, llr), got) in enumerate(zip(inputs, outputs)):
        code = codes[rate]
        hard, converged, iters = ldpc.decode(code, np.array(llr), max_iters, offset)
        want = {"rate": rate, "disc": disc, "converged": int(converged), "iters": iters,
                "bits": hard[:code.info_bits].tolist()}
        for key, value in want.items():
            if got.get(key) != value:
                errors.append(f"codeword {n}: {key} differs from the model")
        if len(errors) > 10:
            break
    if len(outputs) > len(inputs):
        errors.append(f"{len(outputs) - len(inputs)} codewords out without a complete input")
    return min(len(inputs), len(outputs)), errors


# ============================================================================
# Frame ring
# ============================================================================
ACQ_RING = [("re", 12), ("im", 12), ("two_iter", 1), ("mode", 16), ("hdr_start", 1),
            ("hdr_mode", 2), ("frame_num", 16), ("lost", 1)]
RING_FRAME = [("two_iter", 1), ("mode", 16), ("hdr_base", 14), ("next_base", 14),
              ("hdr_mode", 2), ("frame_num", 16), ("lost", 1)]


def check_fring(first_cycle, last_cycle):
    """Announcements against the frame ring model. A write and a release in
    one cycle are taken write first."""
    events = [(cycle, 0, value) for cycle, value in read_record("acq_ring", first_cycle, last_cycle)]
    events += [(cycle, 1, None) for cycle, _ in
               read_record("fseq_fring_release", first_cycle, last_cycle)]
    ring = fring.FrameRing()
    for _, kind, value in sorted(events, key=lambda event: (event[0], event[1])):
        if kind:
            ring.release()
        else:
            item = fields(value, ACQ_RING)
            ring.write((item["re"], item["im"]), item)
    got = [tuple(fields(v, RING_FRAME).values())
           for _, v in read_record("fring_fseq", first_cycle, last_cycle)]
    want = [(two_iter, word, base, nxt, mode, num, int(lost))
            for base, nxt, mode, num, lost, (two_iter, word) in ring.announcements]
    errors = [f"announcement {n}: got {g}, expected {w}"
              for n, (g, w) in enumerate(zip(got, want)) if g != w][:10]
    if len(got) > len(want):
        errors.append(f"{len(got) - len(want)} announcements more than the model gives")
    return min(len(got), len(want)), errors


# ============================================================================
# Demapper
# ============================================================================
SYM = [("re", 14), ("im", 14), ("csi", 4)]


def check_demap(first_cycle, last_cycle):
    """Complete codewords out of the demapper against the model fed with the
    recorded deinterleaver output."""
    model = demap.Demapper()
    for _, value in read_record("tdi_demap", first_cycle, last_cycle):
        item = fields(value, TDI_DEMAP)
        sym = fields(item["sym"], SYM)
        mode = fields(item["mode"], MODE)
        model.push(_signed(sym["re"], 14), _signed(sym["im"], 14), sym["csi"],
                   item["frame_start"], mode["qam"], mode["rate"], item["disc"])
    got = ldpc_inputs(first_cycle, last_cycle)
    errors = []
    for n, (g, w) in enumerate(zip(got, model.codewords)):
        if (g[0], g[1], list(g[2])) != (w[0], w[1], list(w[2])):
            errors.append(f"codeword {n}: rate, disc or LLRs differ from the model")
        if len(errors) > 10:
            break
    if len(got) != len(model.codewords):
        errors.append(f"{len(got)} complete codewords, the model gives {len(model.codewords)}")
    return min(len(got), len(model.codewords)), errors


# ============================================================================
# Outer decoder and TS
# ============================================================================
def expected_packets(first_cycle, last_cycle, bch_t, flywheel):
    """Packets and error flags that the outer decoder must give for the
    recorded LDPC output."""
    words = ldpc_outputs(first_cycle, last_cycle)
    return outer.outer_stream(words, bch_t, flywheel).packets


def check_ts(seen, first_cycle, last_cycle, bch_t, flywheel):
    """The TS packets seen, data and flags, against the outer decoder model
    fed with the recorded LDPC output. The consumer must never have let the
    output FIFO fill. At most the packets of the last codeword may be missing
    at the end."""
    predicted = expected_packets(first_cycle, last_cycle, bch_t, flywheel)
    errors = []
    for n, (got, want) in enumerate(zip(seen, predicted)):
        if got[1] != want[1]:
            errors.append(f"packet {n}: error flag {got[1]}, model {want[1]}")
        elif got[0] != want[0]:
            errors.append(f"packet {n}: data differ from the model")
        if len(errors) > 10:
            break
    if len(seen) > len(predicted):
        errors.append(f"{len(seen) - len(predicted)} packets more than the model gives")
    elif len(predicted) - len(seen) > 8:
        errors.append(f"{len(predicted) - len(seen)} predicted packets never seen")
    return min(len(seen), len(predicted)), errors


# ============================================================================
# Carrier steering
# ============================================================================
ACQ_FE_CTL = [("nco_freq", 24), ("nco_phase", 24), ("nco_phase_valid", 1), ("timing_step", 24),
              ("agc_freeze", 1)]

# The NCO frequency is in turns times 2^24 per sample at two samples per
# symbol, and one alias of the medium stage is 2^24 / 2L
NCO_HZ = 2 * 7.56e6 / 2 ** 24
ALIAS_STEPS = {0: 32897, 1: 16416, 2: 16416}


def carrier_history(first_cycle, last_cycle):
    """(cycle, NCO frequency) at every change of the frequency."""
    history = []
    for cycle, value in read_record("acq_fe_ctl", first_cycle, last_cycle):
        freq = _signed(fields(value, ACQ_FE_CTL)["nco_freq"], 24)
        if not history or history[-1][1] != freq:
            history.append((cycle, freq))
    return history


def last_sync_cycle(first_cycle, last_cycle):
    """Cycle of the ring write of the last first header (frame number 0),
    the header whose window gave the last sync_found. None without one."""
    found = None
    for cycle, value in read_record("acq_ring", first_cycle, last_cycle):
        item = fields(value, ACQ_RING)
        if item["hdr_start"] and item["frame_num"] == 0:
            found = cycle
    return found


def carrier_stages(history, hdr_mode, sync_cycle):
    """Carrier steps of the acquisition whose first header was written at
    sync_cycle: a dict with the cycle of the medium step, whether the alias
    test stepped, the NCO frequency they left, and the cycle and size of
    the first change after that header, the first fine update that moved the
    NCO, or None when no update moved it. The medium and alias steps come
    before the header is written, the alias step at its core. A medium step
    of zero is not seen, and the coarse step is then taken for it. None
    when no step precedes the header."""
    before = [(history[n][0], history[n][1] - history[n - 1][1], history[n][1])
              for n in range(1, len(history)) if history[n][0] < sync_cycle]
    after = [(history[n][0], history[n][1] - history[n - 1][1])
             for n in range(1, len(history)) if history[n][0] >= sync_cycle]
    if not before:
        return None
    alias = abs(before[-1][1]) == ALIAS_STEPS[hdr_mode]
    medium = before[-2] if alias and len(before) > 1 else before[-1]
    return {"medium_cycle": medium[0], "alias": alias, "held": before[-1][2],
            "fine_cycle": after[0][0] if after else None,
            "fine_step": after[0][1] if after else 0}


# ============================================================================
# Front end
# ============================================================================
FE_ACQ = [("re", 12), ("im", 12), ("on_time", 1)]


def read_samples(path):
    words = [int(line, 16) for line in pathlib.Path(path).read_text().split()]
    return [(_signed(w >> 12 & 0xFFF, 12), _signed(w & 0xFFF, 12)) for w in words]


def check_frontend(sample_path, first_cycle, last_cycle, agc_target, agc_shift, taps):
    """Front end output against its model fed with every played sample, up to
    the first change of the steering from acquisition, after which the cycle
    that a stage samples the steering in is not known to the model."""
    limit = last_cycle
    for cycle, value in read_record("acq_fe_ctl", first_cycle, last_cycle):
        if value:
            limit = cycle
            break
    got = [fields(v, FE_ACQ) for c, v in read_record("fe_acq", first_cycle, limit)]
    # The model is causal and gives about one output per two samples, so it
    # runs only over the samples that the compared outputs come from, and
    # over the whole stream where that prefix falls short.
    samples = read_samples(sample_path)
    prefix = 4 * (len(got) + taps) + 4096
    want = frontend.run(samples[:prefix], tx.rrc_table(), agc_target, agc_shift, taps=taps)
    if len(want) < len(got) and prefix < len(samples):
        want = frontend.run(samples, tx.rrc_table(), agc_target, agc_shift, taps=taps)
    errors = []
    for n, (g, w) in enumerate(zip(got, want)):
        if (_signed(g["re"], 12), _signed(g["im"], 12), g["on_time"]) != tuple(w):
            errors.append(f"output {n}: got {(_signed(g['re'], 12), _signed(g['im'], 12))},"
                          f" model {w[:2]}")
            if len(errors) > 5:
                break
    return min(len(got), len(want)), errors


# ============================================================================
# Acquisition ring writer
# ============================================================================
def tuner_resets(first_cycle, last_cycle):
    """Core cycles at which the tuner reset was asserted, from the mark that
    the stream test records. An empty list when the run had none."""
    path = pathlib.Path(build_dir()) / "tuner_reset.txt"
    if not path.exists():
        return []
    return [cycle for cycle, _ in read_record("tuner_reset", first_cycle, last_cycle)]


# Streams out of each replayed unit, in chain order
UNIT_STREAMS = [("front end", "fe_acq"), ("acquisition", "acq_ring"), ("frame ring", "fring_fseq"),
                ("channel estimator", "chest_hdrrm_tap"), ("header removal", "hdrrm_xf_load"),
                ("frame processing", "fdi_tdi"), ("deinterleaver", "tdi_demap"),
                ("demapper", "demap_ldpc"), ("LDPC decoder", "ldpc_outer")]


def reset_sides(first_cycle, last_cycle):
    """For every tuner reset, the units whose output stream has no transfer
    before it or none after it, as a list of messages."""
    errors = []
    for reset in tuner_resets(first_cycle, last_cycle):
        for unit, name in UNIT_STREAMS:
            cycles = [cycle for cycle, _ in read_record(name, first_cycle, last_cycle)]
            before = sum(1 for cycle in cycles if cycle < reset)
            if not before or before == len(cycles):
                side = "before" if not before else "after"
                errors.append(f"{unit}: no transfer {side} the tuner reset at cycle {reset}")
    return errors


def sync_runs(ring):
    """Ring writes split where a new frame sync starts writing, at a header
    numbered 0 other than the first. Each run is a list of write indices."""
    starts = [n for n, item in enumerate(ring) if n and item["hdr_start"] and item["frame_num"] == 0]
    bounds = [0] + starts + [len(ring)]
    return [range(a, b) for a, b in zip(bounds, bounds[1:]) if b > a]


def check_acq_ring(first_cycle, last_cycle, hdr_mode):
    """Ring writes against the front end's on-time samples and the header.
    Writing stops at a loss of sync and starts again with frame 0 at the next
    frame sync, so each run of writes from one sync is checked on its own:
    every written sample must be the next on-time sample, headers must start
    one frame apart unless the frame before was lost, frame numbers count up
    from 0, and the header correlation over each written header must peak at
    its start. Every tuner reset must be followed by a lost frame or a new
    sync."""
    records = read_record("acq_ring", first_cycle, last_cycle)
    ring = [fields(v, ACQ_RING) for _, v in records]
    if not ring:
        return 0, ["no sample was written to the frame ring"]
    cycles = [cycle for cycle, _ in records]
    on_time = [(g["re"], g["im"]) for g in
               (fields(v, FE_ACQ) for _, v in read_record("fe_acq", first_cycle, last_cycle))
               if g["on_time"]]
    written = [(item["re"], item["im"]) for item in ring]
    values = np.array([_signed(re, 12) + 1j * _signed(im, 12) for re, im in written])
    frame = tables.HDR_LEN[hdr_mode] + tables.BODY_LEN
    bits = np.array(tables.header_bits(hdr_mode))
    reference = (1 - 2.0 * bits) * (1 + 1j)
    errors = []
    runs = sync_runs(ring)
    search_from = 0
    for run_index, run in enumerate(runs):
        label = f"sync {run_index}, " if len(runs) > 1 else ""

        # Position of the run's first sample among the on-time samples
        key = written[run.start:run.start + 8]
        offset = next((n for n in range(search_from, len(on_time) - 7) if on_time[n:n + 8] == key),
                      None)
        if offset is None:
            errors.append(f"{label}the first written samples are not on-time front end samples")
            continue
        for n in run:
            position = offset + n - run.start
            if position >= len(on_time) or on_time[position] != written[n]:
                errors.append(f"{label}ring sample {n} is not the next on-time sample")
                break
        search_from = offset + len(run)

        # Header starts, frame numbers and header alignment
        starts = [n for n in run if ring[n]["hdr_start"]]
        if not starts or starts[0] != run.start:
            errors.append(f"{label}writing does not start with a header")
        for index, start in enumerate(starts):
            item = ring[start]
            if item["frame_num"] != index:
                errors.append(f"{label}header {index}: frame number {item['frame_num']}")
            previous_lost = index and any(ring[n]["lost"] for n in range(starts[index - 1], start))
            if index and not previous_lost and start - starts[index - 1] != frame:
                errors.append(f"{label}header {index}: {start - starts[index - 1]} symbols after the last")
            if item["lost"]:
                continue
            lags = range(-3, 4)
            corr = [abs(np.vdot(reference, values[start + lag:start + lag + bits.size]))
                    if run.start <= start + lag and start + lag + bits.size <= run.stop else 0
                    for lag in lags]
            if max(corr) and int(np.argmax(corr)) != 3:
                errors.append(f"{label}header {index}: correlation peaks {int(np.argmax(corr)) - 3} "
                              f"symbols from the written start")
            if len(errors) > 10:
                break

    # Each tuner reset ends the frame it falls in: that frame or a later one
    # is marked lost, or a new sync starts after it
    for reset in tuner_resets(first_cycle, last_cycle):
        after = [n for n, cycle in enumerate(cycles) if cycle > reset]
        if not after:
            errors.append(f"nothing written to the ring after the tuner reset at cycle {reset}")
            continue
        marked = any(ring[n]["lost"] for n in after[:2 * frame])
        restarted = any(after[0] <= run.start for run in runs[1:])
        if not (marked or restarted):
            errors.append(f"the tuner reset at cycle {reset} marks no frame lost and starts no new sync")
    return len(written), errors


# ============================================================================
# Frame processing from the ring to the deinterleaver
# ============================================================================
def check_frames(first_cycle, last_cycle, config, hdr_mode, frames=None):
    """Data symbols delivered to the deinterleaver against the chained models
    of the channel estimator, header removal, engine, equalizer and frequency
    deinterleaver, fed with the ring contents that the recorded writes left
    when each frame was announced. Every complete frame is compared, or the
    first `frames` of them. A lost frame must leave as 3,744 erasures (symbol
    words of zero), as it does across a loss of sync."""
    snapshots = ring_snapshots(first_cycle, last_cycle, hdr_mode)
    delivered = [fields(v, EQ_TDI) for _, v in read_record("fdi_tdi", first_cycle, last_cycle)]
    model = chain.FrameChain(hdr_mode, config)
    errors = []
    compared = 0
    for index, (frame, samples) in enumerate(snapshots[:frames]):
        got = delivered[index * 3744:(index + 1) * 3744]
        if len(got) < 3744:
            break
        if frame["lost"]:
            model.lost()
            bad = sum(1 for item in got if item["sym"])
            if bad:
                errors.append(f"frame {index}: lost, but {bad} of 3,744 symbols are not erasures")
            compared += 3744
            continue
        result = model.frame(np.array(samples), 0, frame["frame_num"], frame_mode(frame))
        bad = 0
        for item, want in zip(got, result.symbols[36:]):
            sym = fields(item["sym"], SYM)
            if (_signed(sym["re"], 14), _signed(sym["im"], 14), sym["csi"]) != want:
                bad += 1
        compared += 3744
        if bad:
            errors.append(f"frame {index}: {bad} of 3,744 data symbols differ from the model")
    return compared, errors


def frame_mode(frame):
    """Mode tagged on an announced frame, as the chain model takes it."""
    return dict(fields(frame["mode"], MODE), two_iter=frame["two_iter"])


def ring_snapshots(first_cycle, last_cycle, hdr_mode):
    """Each announced frame with the ring samples it was processed from."""
    ring = fring.FrameRing()
    span = 2 * tables.HDR_LEN[hdr_mode] + 3780
    events = [(c, 0, v) for c, v in read_record("acq_ring", first_cycle, last_cycle)]
    events += [(c, 1, None) for c, _ in read_record("fseq_fring_release", first_cycle, last_cycle)]
    events += [(c, 2, v) for c, v in read_record("fring_fseq", first_cycle, last_cycle)]
    snapshots = []
    for _, kind, value in sorted(events, key=lambda event: (event[0], event[1])):
        if kind == 1:
            ring.release()
        elif kind == 2:
            frame = fields(value, RING_FRAME)
            snapshots.append((frame, [ring.ram[(frame["hdr_base"] + m) % fring.RING_WORDS]
                                      or (0, 0) for m in range(span)]))
        else:
            item = fields(value, ACQ_RING)
            ring.write((_signed(item["re"], 12), _signed(item["im"], 12)), item)
    return snapshots


TAP = [("pos", 10), ("re", 16), ("im", 16), ("last", 1)]
LOAD = [("re", 16), ("im", 16), ("last", 1)]


def _groups(name, layout, first_cycle, last_cycle):
    groups = [[]]
    for _, value in read_record(name, first_cycle, last_cycle):
        item = fields(value, layout)
        groups[-1].append(item)
        if item["last"]:
            groups.append([])
    return [group for group in groups if group and group[-1]["last"]]


def check_frame_units(first_cycle, last_cycle, config, hdr_mode, frames=None):
    """Tap lists, CIR loads and body loads of every frame not lost, or of the
    first `frames`, each against its own unit model: the channel estimator on the
    ring snapshot, and header removal on the same snapshot with the recorded
    taps."""
    snapshots = ring_snapshots(first_cycle, last_cycle, hdr_mode)
    tap_lists = _groups("chest_hdrrm_tap", TAP, first_cycle, last_cycle)
    cir_loads = _groups("chest_xf_load", LOAD, first_cycle, last_cycle)
    body_loads = _groups("hdrrm_xf_load", LOAD, first_cycle, last_cycle)
    if config.two_iter:
        return _check_frame_units_two_iter(snapshots[:frames], tap_lists, cir_loads, body_loads,
                                           config, hdr_mode)
    estimator = chest.ChannelEstimator()
    length = tables.HDR_LEN[hdr_mode]
    errors = []
    compared = 0
    for index, (frame, samples) in enumerate(snapshots[:frames]):
        if index >= min(len(tap_lists), len(cir_loads), len(body_loads)):
            break
        step = estimator.correlate(lambda m: samples[m], hdr_mode, frame["frame_num"],
                                   config.thresh_factor, config.iir_shift, config.track_enable)

        # A lost frame is still processed, so that every list stays in
        # order, but its ring contents may end early and its result is erased
        if frame["lost"]:
            continue
        got_taps = [(t["pos"], _signed(t["re"], 16), _signed(t["im"], 16)) for t in tap_lists[index]]
        if got_taps != step.taps:
            errors.append(f"frame {index}: taps {got_taps[:3]}..., model {step.taps[:3]}...")
        got_cir = [(_signed(w["re"], 16), _signed(w["im"], 16)) for w in cir_loads[index]]
        if got_cir != estimator.cir_words():
            errors.append(f"frame {index}: CIR load differs from the model")
        words = hdrrm.body_words(samples[length:length + 3780],
                                 samples[length + 3780:2 * length + 3780], got_taps, hdr_mode)
        got_body = [(_signed(w["re"], 16), _signed(w["im"], 16)) for w in body_loads[index]]
        bad = sum(1 for g, w in zip(got_body, words) if g != w)
        if bad or len(got_body) != 3780:
            errors.append(f"frame {index}: {bad} body load words differ from the model")
        compared += 1
    return compared, errors


def _check_frame_units_two_iter(snapshots, tap_lists, cir_loads, body_loads, config, hdr_mode):
    """With two iterations a frame gives two tap lists (ring step and window
    step), one CIR load and three header-removal loads (body of iteration 1,
    decision window, body of iteration 2). The chained model runs each frame
    from its ring snapshot, and every list and load is compared with the
    model's own for that step."""
    model = chain.FrameChain(hdr_mode, config)
    length = tables.HDR_LEN[hdr_mode]
    errors = []
    compared = 0

    def words_of(group):
        return [(_signed(w["re"], 16), _signed(w["im"], 16)) for w in group]

    for index, (frame, samples) in enumerate(snapshots):
        if 2 * index + 1 >= len(tap_lists) or index >= len(cir_loads) \
                or 3 * index + 2 >= len(body_loads):
            break
        model.frame(np.array(samples), 0, frame["frame_num"])
        body = [tuple(map(int, samples[length + n])) for n in range(3780)]
        following = [tuple(map(int, samples[length + 3780 + n])) for n in range(length)]
        for step in range(2):
            got_taps = [(t["pos"], _signed(t["re"], 16), _signed(t["im"], 16))
                        for t in tap_lists[2 * index + step]]
            if got_taps != model.iteration_taps[step]:
                errors.append(f"frame {index}, iteration {step + 1}: taps {got_taps[:3]}..., "
                              f"model {model.iteration_taps[step][:3]}...")
        if words_of(cir_loads[index]) != model.estimator.cir_words():
            errors.append(f"frame {index}: CIR load differs from the model")
        expected = [hdrrm.body_words(body, following, model.iteration_taps[0], hdr_mode,
                                     phase=model.estimator.phase),
                    [tuple(map(int, w)) for w in model.window],
                    hdrrm.body_words(body, following, model.iteration_taps[1], hdr_mode)]
        for load, name in enumerate(("iteration-1 body", "decision window", "iteration-2 body")):
            got = words_of(body_loads[3 * index + load])
            bad = sum(1 for g, w in zip(got, expected[load]) if g != tuple(w))
            if bad or len(got) != len(expected[load]):
                errors.append(f"frame {index}: {bad} words of the {name} load differ from the model")
        compared += 1
    return compared, errors


# ============================================================================
# Frame processing figures
# ============================================================================
def tap_lists(first_cycle, last_cycle):
    return [[(t["pos"], _signed(t["re"], 16), _signed(t["im"], 16)) for t in group]
            for group in _groups("chest_hdrrm_tap", TAP, first_cycle, last_cycle)]


def ghost_taps(first_cycle, last_cycle, hdr_mode, spread=2):
    """Taps that lie one PN period (255 or 511) from the strongest tap of
    their list, within `spread`. Returns the number of lists seen and one
    (list, strongest position, ghost position) per ghost."""
    period = (1 << tables.HEADERS[hdr_mode][1]) - 1
    lists = tap_lists(first_cycle, last_cycle)
    ghosts = []
    for index, taps in enumerate(lists):
        main = max(taps, key=lambda tap: tap[1] ** 2 + tap[2] ** 2)[0]
        ghosts += [(index, main, pos) for pos, _, _ in taps
                   if abs(abs(pos - main) - period) <= spread]
    return len(lists), ghosts


def body_exponents(first_cycle, last_cycle):
    """Result exponent of the forward job on each recorded body load, from
    the engine model."""
    exponents = []
    for group in _groups("hdrrm_xf_load", LOAD, first_cycle, last_cycle):
        if len(group) != 3780:
            continue
        words = [(_signed(w["re"], 16), _signed(w["im"], 16)) for w in group]
        exponents.append(xform.engine_job(words, hdrrm.LOAD_EXP)[1])
    return exponents


def _spans(name, layout, first_cycle, last_cycle):
    """(first cycle, last cycle) of each group of a stream that ends on its
    last flag."""
    spans, start = [], None
    for cycle, value in read_record(name, first_cycle, last_cycle):
        start = cycle if start is None else start
        if fields(value, layout)["last"]:
            spans.append((start, cycle))
            start = None
    return spans


def frame_timing(first_cycle, last_cycle):
    """Per frame, in core cycles: the announcement to the frame sequencer, the
    CIR and body loads of the engine and the data symbols delivered to the
    deinterleaver. Frames are paired in order, so a run with a lost frame
    must not be measured with it."""
    announced = [cycle for cycle, _ in read_record("fring_fseq", first_cycle, last_cycle)]
    cir = _spans("chest_xf_load", LOAD, first_cycle, last_cycle)
    body = _spans("hdrrm_xf_load", LOAD, first_cycle, last_cycle)
    delivered = []
    for cycle, value in read_record("fdi_tdi", first_cycle, last_cycle):
        if fields(value, EQ_TDI)["frame_start"]:
            delivered.append([cycle, cycle, 0])
        if delivered:
            delivered[-1][1] = cycle
            delivered[-1][2] += 1
    rows = []
    for n, start in enumerate(announced):
        if n >= min(len(cir), len(body), len(delivered)) or delivered[n][2] != 3744:
            break
        rows.append({
            "announced": start,
            "cir_load": cir[n][1] - cir[n][0] + 1,
            "body_load": body[n][1] - body[n][0] + 1,
            "cir_to_body": body[n][0] - cir[n][1],
            "body_to_symbols": delivered[n][0] - body[n][1],
            "delivery": delivered[n][1] - delivered[n][0] + 1,
            "serial_path": delivered[n][1] - start,
        })
    return rows


def si_failures(first_cycle, last_cycle, config, hdr_mode):
    """Frames announced without lost whose SI the chained models cannot
    decode. A lost frame skips SI decoding and raises no event."""
    model = chain.FrameChain(hdr_mode, config)
    failed = 0
    for frame, samples in ring_snapshots(first_cycle, last_cycle, hdr_mode):
        if frame["lost"]:
            continue
        if model.frame(np.array(samples), 0, frame["frame_num"]).si_pattern is None:
            failed += 1
    return failed

# ============================================================================
# test_acq.py : header search, frame sync, carrier and ring writes
# ============================================================================

import cmath
import math
import os
import pathlib
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer, with_timeout
from cocotb.utils import get_sim_time

import dtmb_stim

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
from dld_model import acq as acq_model  # noqa: E402

CLK_PS = 1654
TBL_HDR = 1
CYCLES_PER_SAMPLE = 35
# A symbol takes two sample slots, and the test computes the next symbol a
# quarter period ahead of the falling edge that sends it
SYMBOL_PS = 2 * CYCLES_PER_SAMPLE * CLK_PS
LEAD_PS = CLK_PS // 4
THRESH = 0x4000              # reset value of SEARCH_THRESH
UNITY_GAIN = 0x100           # AGC gain of the played symbols, unsigned 4.8
PEAK_OFFSET = {0: 336, 1: 510, 2: 727}

# Two-path runs whose search peak lies on the echo (seen by the model
# before the coarse carrier step, so independent of the unit's NCO)
START_AFTER_SEARCH = 3000
SEED_AFTER_SEARCH = 1
START_IN_SEARCH = 217
SEED_IN_SEARCH = 1

# Paths at a phase of 0.5 rad, where the model without the coherent check
# puts the first window on a ghost 35 symbols before the direct path
SEED_GHOST = 3

# Echo amplitude 1 dB above the direct path, and a seed on which the search
# peak lands on the echo at PN420
ECHO_1DB = 1.12
SEED_STRONG_ECHO = 1


def signed(value, bits):
    return value - (1 << bits) if value & (1 << (bits - 1)) else value


def clamp12(v):
    return max(-2048, min(2047, int(round(v))))


class Record:
    """Lines that the testbench writes to a file, read as they are needed."""

    def __init__(self, name):
        self.path = os.path.join(os.environ.get("DLD_BUILD", "."), name)
        self.lines = []
        self.offset = 0
        self.first = 0

    def update(self):
        with open(self.path, "rb") as handle:
            handle.seek(self.offset)
            data = handle.read()
        end = data.rfind(b"\n") + 1
        self.offset += end
        self.lines.extend(data[:end].decode().split())
        return self.lines[self.first:]

    def mark(self):
        """Drop every line written so far."""
        self.update()
        self.first = len(self.lines)


def ring_entry(line):
    v = int(line, 16)
    sample = (signed(v >> 49, 12), signed((v >> 37) & 0xFFF, 12))
    return (sample, (v >> 19) & 1, (v >> 17) & 3, (v >> 1) & 0xFFFF, v & 1)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.acq = dut.u_acq
        self.ring_record = Record("acq_ring.txt")
        self.corr_record = Record("acq_corr.txt")
        self.ring_entries = []
        self.sent = []           # (re, im) of every symbol in order
        self.events = {"sync_found": [], "sync_lost": [], "frame_start": 0, "frame_lost": 0}
        self.sym_count = 0
        self.strobe = 0
        self.carrier = []        # carrier stage events in order
        self.phase = 0           # NCO phase of the derotation, kept across drive calls
        self.holds = []          # [first symbol, end symbol] of every AGC hold

    async def start(self, mode, auto, confirm=2, loss=3, kp=4, ki=8, avg=4, thresh=THRESH,
                    clock=True):
        dut = self.dut
        if clock:
            # The clock toggles in the simulator interface, because a Python
            # clock wakes the interpreter at every edge
            Clock(dut.clk, CLK_PS, unit="ps", impl="gpi").start()
        dut.rst_n.value = 0
        dut.cfg_rx.value = 0
        dut.cfg_acq.value = ((thresh << 28) | (confirm << 24) | (loss << 20) | (kp << 16)
                             | (ki << 12) | (avg << 8))
        dut.tbl_req.value = 0
        dut.player_strobe.value = self.strobe
        dut.player_sample.value = 0
        dut.fe_acq_evt.value = 0
        dut.fe_acq_gain.value = UNITY_GAIN
        dut.ctrl_acq_relock.value = 0
        dut.fring_acq_overrun.value = 0

        # The testbench opens its record files in the working folder, so the
        # folder is the build folder while it does
        cwd = os.getcwd()
        os.chdir(os.environ.get("DLD_BUILD", "."))
        dut.player_open.value = 1
        await ClockCycles(dut.clk, 5)
        os.chdir(cwd)
        dut.player_open.value = 0
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 5)
        for m in range(3):
            for w, word in enumerate(dtmb_stim.table_words(m)):
                await self.table(1, m * 64 + w, word)
        self.cfg_rx = (1 << 21) | (int(auto) << 19) | (mode << 17)
        dut.cfg_rx.value = self.cfg_rx
        self.ring_record.mark()
        self.corr_record.mark()
        cocotb.start_soon(self.monitor())
        # The first reference load ends before the first symbol arrives
        await ClockCycles(dut.clk, 100)

    async def table(self, write, addr, data=0):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.tbl_req.value = (1 << 47) | (write << 46) | (TBL_HDR << 42) | (addr << 32) | data
        await FallingEdge(dut.clk)
        dut.tbl_req.value = 0
        rdata = []
        for _ in range(3):
            rdata.append(int(dut.acq_ctrl_tbl_rdata.value))
            await FallingEdge(dut.clk)
        return rdata

    def nco_freq(self):
        return signed((int(self.dut.acq_fe_ctl.value) >> 50) & 0xFFFFFF, 24)

    def status(self):
        v = int(self.dut.acq_ctrl_status.value)
        return {"signal": (v >> 29) & 1, "frame_sync": (v >> 28) & 1, "carrier": (v >> 27) & 1,
                "mode": (v >> 24) & 3, "freq": signed(v & 0xFFFFFF, 24)}

    @property
    def ring(self):
        """(symbol, hdr_start, mode, frame_num, lost) of every ring write."""
        lines = self.ring_record.update()
        while len(self.ring_entries) < len(lines):
            self.ring_entries.append(ring_entry(lines[len(self.ring_entries)]))
        return self.ring_entries

    def corr_lines(self):
        return self.corr_record.update()

    @property
    def loads(self):
        return self.corr_lines().count("L")

    @property
    def results(self):
        """(re, im, mag, thresh, above) of every correlator result since the
        last reference load."""
        lines = self.corr_lines()
        if "L" in lines:
            lines = lines[len(lines) - lines[::-1].index("L"):]
        words = [int(word, 16) for word in lines]
        return [(signed(words[k], 22), signed(words[k + 1], 22), words[k + 2], words[k + 3],
                 words[k + 4]) for k in range(0, len(words), 5)]

    def carrier_record(self, name):
        """Record of a carrier signal's pulse, read at the falling edge of its
        cycle."""
        unit = self.acq.u_carrier
        record = {"event": name, "symbol": self.sym_count,
                  "stage": int(unit.stage.value), "start": int(unit.hdr_start.value),
                  "nco": signed(int(unit.nco_freq.value), 24)}
        if name == "cordic_start":
            record.update(user=int(unit.cordic_user.value),
                          re=unit.cordic_re.value.to_signed(),
                          im=unit.cordic_im.value.to_signed())
        elif name == "cordic_done":
            record.update(user=int(unit.cordic_user.value),
                          angle=unit.cordic_angle.value.to_signed())
        elif name == "alias_ready":
            record.update(mags=[int(unit.alias_mag[k].value) for k in range(3)])
        elif name == "window_done":
            record.update(peak=int(unit.window_peak.value),
                          theta=unit.theta_new.value.to_signed(),
                          prev=unit.theta_prev.value.to_signed(),
                          valid=int(unit.theta_new_valid.value),
                          prev_valid=int(unit.theta_prev_valid.value),
                          centered=int(unit.window_centered.value),
                          integ=unit.integ.value.to_signed(),
                          lock=int(unit.carrier_lock.value))
        return record

    async def window_record(self, record):
        """The fine update lands three cycles after the window end."""
        unit = self.acq.u_carrier
        await ClockCycles(self.dut.clk, 3)
        record.update(prop=unit.fine_prop.value.to_signed(),
                      integ_part=unit.fine_integ.value.to_signed(),
                      integ_after=unit.integ.value.to_signed())
        self.carrier.append(record)

    async def monitor(self):
        """Carrier pulses, control events and AGC holds, read at the falling
        edge of their cycle. The testbench raises monitor_hit in every cycle
        that holds one of them, and the monitor sleeps otherwise, because a
        watch on each signal costs the simulator time at every edge."""
        dut = self.dut
        unit = self.acq.u_carrier
        pulses = {name: getattr(unit, name)
                  for name in ("cordic_start", "cordic_done", "alias_ready", "window_done")}
        seen = dict.fromkeys(pulses, 0)
        seen.update(event=0, hold=0)
        await FallingEdge(dut.clk)
        while True:
            self.monitor_step(pulses, seen)
            await FallingEdge(dut.clk)
            if not int(dut.monitor_hit.value):
                # Every pulse and event is low here, and the hold unchanged
                self.monitor_step(pulses, seen)
                await RisingEdge(dut.monitor_hit)
                await FallingEdge(dut.clk)

    def monitor_step(self, pulses, seen):
        dut = self.dut

        # Carrier pulses, one record per rise
        for name, pulse in pulses.items():
            now = int(pulse.value)
            if now and not seen[name]:
                record = self.carrier_record(name)
                if name == "window_done":
                    cocotb.start_soon(self.window_record(record))
                else:
                    self.carrier.append(record)
            seen[name] = now

        # Events, one record per change of the event word
        v = int(dut.acq_ctrl_evt.value)
        if v != seen["event"]:
            if v & 1:
                self.events["sync_found"].append(self.sym_count)
            if v & 2:
                self.events["sync_lost"].append(self.sym_count)
            if v & 4:
                self.events["frame_lost"] += 1
            if v & 16:
                self.events["frame_start"] += 1
        seen["event"] = v

        # Symbol counts at which agc_freeze rises and falls
        now = int(dut.acq_fe_ctl.value) & 1
        if now and not seen["hold"]:
            self.holds.append([self.sym_count, None])
        elif seen["hold"] and not now:
            self.holds[-1][1] = self.sym_count
        seen["hold"] = now

    async def drive(self, source, symbols):
        """Two samples per symbol; the on-time one carries the symbol,
        derotated with the acq NCO as the front end would. The testbench
        sends it at the next falling edge and the zero off-time sample 35
        cycles later, and the test wakes once per symbol, a quarter period
        ahead of the next one."""
        dut = self.dut
        for number in range(symbols):
            x, _ = source.next()
            freq = self.nco_freq()
            rot = cmath.exp(-2j * math.pi * self.phase / (1 << 24))
            y = x * rot
            self.phase = (self.phase + 2 * freq) % (1 << 24)
            sample = (clamp12(y.real), clamp12(y.imag))
            self.sent.append(sample)
            self.sym_count += 1
            dut.player_sample.value = ((sample[0] & 0xFFF) << 12) | (sample[1] & 0xFFF)
            self.strobe ^= 1
            dut.player_strobe.value = self.strobe
            if number == 0:
                await FallingEdge(dut.clk)
                await Timer(SYMBOL_PS - LEAD_PS, "ps")
            else:
                await Timer(SYMBOL_PS, "ps")


def check_correlator(bench, mode, thresh=THRESH):
    """Every correlation result since the single reference load against the
    model, from the first result whose window holds no value from before the
    load."""
    assert bench.loads == 1, f"{bench.loads} reference loads"
    model = acq_model.Correlator(dtmb_stim.header_bits(mode), mode, thresh)
    length = acq_model.CORES[mode][1]
    compared = 0
    for n, (sample, raw) in enumerate(zip(bench.sent, bench.results)):
        expected = model.step(sample)
        if n < length - 2:
            continue
        got = tuple(raw)
        assert got == expected, f"result {n}: {got}, model {expected}"
        compared += 1
    assert compared > 1000, f"only {compared} results compared"
    cocotb.log.info(f"{compared} correlation results match the model")


def check_carrier(bench, mode, kp=4, ki=8, avg=4):
    """Every angle request, alias decision and fine update of the carrier
    stages against the model, with header starts taken from the unit."""
    bits = dtmb_stim.header_bits(mode)
    sent = bench.sent
    starts = [r for r in bench.carrier if r["event"] == "cordic_start"]
    done = [r for r in bench.carrier if r["event"] == "cordic_done"]
    for r in done:
        cocotb.log.info(f"angle at symbol {r['symbol']}: user {r['user']}, stage {r['stage']}, "
                        f"angle {r['angle']}, NCO before {r['nco']}")
    assert len(starts) == len(done), "an angle request without its result"
    for request, result in zip(starts, done):
        expected = acq_model.cordic_angle(request["re"], request["im"])
        assert result["angle"] == expected, f"angle of {request}: {result['angle']}, {expected}"

    # Medium: the unit's own starts of the averaged headers
    medium = [r for r in starts if r["user"] == 1]
    assert len(medium) == 1, f"{len(medium)} medium estimates"
    first = medium[0]["start"] - avg * dtmb_stim.FRAME_LEN[mode]
    q_re = q_im = 0
    for k in range(avg):
        p_re, p_im = acq_model.medium_pairs(sent, first + k * dtmb_stim.FRAME_LEN[mode], mode)
        q_re, q_im = q_re + p_re, q_im + p_im
    expected = acq_model.normalize(q_re, q_im)
    assert (medium[0]["re"], medium[0]["im"]) == expected, f"medium {medium[0]}, model {expected}"

    # Alias decision and header phases
    alias = [r for r in bench.carrier if r["event"] == "alias_ready"]
    assert len(alias) == 1, f"{len(alias)} alias tests"
    segs = acq_model.segments(sent, alias[0]["start"], mode, bits)
    choice, mags = acq_model.alias_choice(segs)
    assert alias[0]["mags"] == mags, f"alias {alias[0]['mags']}, model {mags}"
    fine = [r for r in starts if r["user"] == 2]
    assert fine, "no header phase"
    for r in fine:
        expected = acq_model.candidates(acq_model.segments(sent, r["start"], mode, bits))[1]
        assert (r["re"], r["im"]) == expected, f"header phase input {r}, model {expected}"

    # The first fine update takes its reference from the alias header, or
    # from the header after it when the alias test stepped the NCO
    phases = [(request["start"], result["angle"]) for request, result in zip(starts, done)
              if request["user"] == 2]
    after_alias = [angle for start, angle in phases if start >= alias[0]["start"]]
    reference = after_alias[0] if choice == 0 else after_alias[1]

    # Fine updates
    updates = skipped = 0
    integ = 0
    lock = 0
    for r in bench.carrier:
        if r["event"] != "window_done" or r["stage"] != 3:
            continue
        if not (r["valid"] and r["centered"] and r["prev_valid"]):
            continue
        if updates + skipped == 0:
            assert r["prev"] == reference, \
                f"first fine update from theta {r['prev']}, alias {choice}, phases {phases}"
        assert r["integ"] == integ, f"integrator {r['integ']}, model {integ}"
        assert r["lock"] == lock, f"carrier lock {r['lock']} before an update, model {lock}"
        step, integ, delta, lock = acq_model.fine_update(r["theta"], r["prev"], integ, kp, ki,
                                                         lock)
        if step is None:
            assert r["integ_after"] == integ, f"skipped update {r}, model integrator {integ}"
            skipped += 1
            continue
        assert r["prop"] + r["integ_part"] == step and r["integ_after"] == integ, \
            f"fine update {r}, model step {step} integrator {integ}"
        updates += 1
    bench.fine_skipped = skipped
    cocotb.log.info(f"carrier: medium {first}, alias {choice} {mags}, {len(fine)} header phases, "
                    f"{updates} fine updates and {skipped} skipped ones match the model")
    return choice, updates


def check_first_window(bench, mode, gains=None):
    """Peak of the search and of the first confirmation window against the
    model, from the unit's own correlation results and the AGC gain of each
    symbol (unity when none are given). Returns both."""
    assert bench.loads == 1, f"{bench.loads} reference loads"
    results = [(raw[2], raw[4]) for raw in bench.results]
    if gains is not None:
        assert len(gains) >= len(results), f"{len(gains)} gains for {len(results)} results"
        results = [(mag, above, gain) for (mag, above), gain in zip(results, gains)]
    search, first = acq_model.search_peaks(results, bench.sent, dtmb_stim.header_bits(mode), mode)
    assert first is not None, "the model found no first window"
    windows = [r for r in bench.carrier if r["event"] == "window_done"]
    assert windows, "no window end"
    assert windows[0]["peak"] == first, \
        f"first window peak {windows[0]['peak']}, model {first} (search peak {search})"
    return search, first


def path_offset(index, mode, start):
    """Position of a result relative to the peak of the direct path."""
    frame_len = dtmb_stim.FRAME_LEN[mode]
    rel = (index + start - acq_model.peak_offset(mode)) % frame_len
    return rel - frame_len if rel > frame_len // 2 else rel


def checker_clean(dut):
    failures = (int(dut.u_acq.u_acq_checker.failures.value)
                + int(dut.u_acq.u_sync.u_path.u_path_checker.failures.value)
                + int(dut.u_acq.u_corr.u_corr_checker.failures.value))
    assert failures == 0, f"{failures} bound assertion failures"


def check_ring(bench, mode, start):
    """The ring stream is the symbol stream from the first header written on,
    every header tag sits on the first symbol of a header, and frame numbers
    count from 0."""
    frame_len = dtmb_stim.FRAME_LEN[mode]
    ring = bench.ring
    assert ring and ring[0][1], "ring does not start with a header"
    matches = [i for i, s in enumerate(bench.sent) if s == ring[0][0]
               and (i + start) % frame_len == 0]
    assert len(matches) == 1, f"first ring sample matches {len(matches)} header starts"
    first = matches[0]
    heads = 0
    for k, (sample, hdr, tag_mode, num, lost) in enumerate(ring):
        index = first + k
        assert sample == bench.sent[index], f"ring sample {k} is not symbol {index}"
        assert hdr == int((index + start) % frame_len == 0), f"header tag wrong at symbol {index}"
        if hdr:
            assert num == heads and tag_mode == mode and lost == 0, f"tag at symbol {index}"
            heads += 1
    assert heads >= 2, f"only {heads} ring headers"


async def lock_run(dut, mode, offset_hz, start, frames, auto=False, seed=1, amplitude=700,
                   clock=True, echo=None, jump_hz=0.0):
    """Drive frames; jump_hz is added to the carrier offset at the first
    window end, where the medium stage starts, as a coarse estimate that far
    off would leave it."""
    bench = Bench(dut)
    await bench.start(mode, auto, clock=clock)
    source = dtmb_stim.FrameSource(mode, amplitude, 25, offset_hz, seed, start=start, echo=echo)
    frame_len = dtmb_stim.FRAME_LEN[mode]
    total = int(frames * frame_len)
    if jump_hz:
        while not any(r["event"] == "window_done" for r in bench.carrier):
            await bench.drive(source, 1)
            total -= 1
        source.step += 2 * math.pi * jump_hz / dtmb_stim.SYMBOL_RATE
    await bench.drive(source, total)
    await ClockCycles(dut.clk, 200)
    return bench


def report_lock(bench, mode, start, offset_hz):
    found = bench.events["sync_found"]
    assert found, "no frame sync"
    frames_to_lock = (found[0] + start) / dtmb_stim.FRAME_LEN[mode]
    st = bench.status()
    cocotb.log.info(f"mode {mode} offset {offset_hz} Hz: frame sync after {frames_to_lock:.2f} frames, "
                    f"nco_freq {st['freq']} ({st['freq'] * 2 * dtmb_stim.SYMBOL_RATE / (1 << 24):.0f} Hz)")
    return frames_to_lock, st


@cocotb.test()
async def table_readback(dut):
    """Header table words read back two cycles after the request; the
    unused fourth mode reads zero."""
    bench = Bench(dut)
    await bench.start(0, False)
    dut.cfg_rx.value = 0
    await ClockCycles(dut.clk, 4)
    for m in range(3):
        words = dtmb_stim.table_words(m)
        for w in (0, 5, len(words) - 1):
            rdata = await bench.table(0, m * 64 + w)
            assert rdata == [0, words[w], 0], f"mode {m} word {w}: {rdata}"
    assert await bench.table(0, 3 * 64 + 1) == [0, 0, 0]
    checker_clean(dut)


@cocotb.test()
async def pn420_lock_plus_150khz(dut):
    """PN420 at +150 kHz and 25 dB with every register at its reset value:
    frame sync, then the medium, alias and fine carrier stages bit for bit
    with the model, carrier lock with the NCO within 100 Hz of the offset,
    and ring header tags on header starts."""
    mode, offset, start = 0, 150e3, 3900
    bench = await lock_run(dut, mode, offset, start, frames=11.5)
    frames, st = report_lock(bench, mode, start, offset)
    assert frames <= 30, f"{frames:.2f} frames to lock"
    assert st["frame_sync"] and st["carrier"], st
    est = st["freq"] * 2 * dtmb_stim.SYMBOL_RATE / (1 << 24)
    assert abs(est - offset) < 100, f"NCO at {est:.0f} Hz"
    check_ring(bench, mode, start)
    assert not bench.events["sync_lost"]
    choice, updates = check_carrier(bench, mode)
    assert choice == 0 and updates >= 1, (choice, updates)
    check_correlator(bench, mode)
    checker_clean(dut)


async def lock_all_stages(dut, mode, offset, start, frames, seed):
    """Frame sync, then the medium, alias and fine carrier stages bit for bit
    with the model, carrier lock with the NCO within 100 Hz of the offset,
    and ring header tags on header starts."""
    bench = await lock_run(dut, mode, offset, start, frames=frames, seed=seed)
    found, st = report_lock(bench, mode, start, offset)
    assert found <= 30, f"{found:.2f} frames to lock"
    assert st["frame_sync"] and st["carrier"] and st["mode"] == mode, st
    est = st["freq"] * 2 * dtmb_stim.SYMBOL_RATE / (1 << 24)
    cocotb.log.info(f"mode {mode}: carrier error {est - offset:.1f} Hz after {frames} frames")
    assert abs(est - offset) < 100, f"NCO at {est:.0f} Hz"
    check_ring(bench, mode, start)
    assert not bench.events["sync_lost"]
    choice, updates = check_carrier(bench, mode)
    assert choice == 0 and updates >= 1, (choice, updates)
    check_correlator(bench, mode)

    # One path: the first window stays one frame after the search peak
    search, first = check_first_window(bench, mode)
    assert first == search + dtmb_stim.FRAME_LEN[mode], (search, first)
    assert path_offset(first, mode, start) == 0, f"peak {first} is not on the path"
    checker_clean(dut)


async def echo_first_path(dut, start, seed, gain=-1.0, search_path=302, mode=2):
    """Two paths 302 symbols apart (0 dB echo, phase half a turn, at PN945
    unless given). The search peak lies on search_path, and the first
    confirmation window must put the frame timing on the direct path, bit for
    bit with the model. The ring headers then start with the direct path."""
    bench = await lock_run(dut, mode, 0.0, start, frames=4.6, seed=seed, echo=(302, gain))
    frames, st = report_lock(bench, mode, start, 0.0)
    assert st["frame_sync"], st
    assert not bench.events["sync_lost"], "sync lost"
    check_correlator(bench, mode)
    search, first = check_first_window(bench, mode)
    cocotb.log.info(f"search peak at {path_offset(search, mode, start)}, first window at "
                    f"{path_offset(first, mode, start)} from the direct path")
    assert path_offset(search, mode, start) == search_path, "search peak not where expected"
    assert path_offset(first, mode, start) == 0, "frame timing not on the direct path"
    check_ring(bench, mode, start)
    checker_clean(dut)


@cocotb.test()
async def pn945_echo_first_path(dut):
    """Echo peak found first, direct path in the first window."""
    await echo_first_path(dut, START_AFTER_SEARCH, SEED_AFTER_SEARCH)


@cocotb.test()
async def pn945_echo_first_path_in_search(dut):
    """The search starts between the two paths, so the direct path of the
    next frame passes while the search still runs."""
    await echo_first_path(dut, START_IN_SEARCH, SEED_IN_SEARCH)


@cocotb.test()
async def pn945_echo_ghost_rejected(dut):
    """At a phase of 0.5 rad between the paths a ghost of the differential
    correlation 35 symbols before the direct path passes 27/32 of the echo
    peak. The coherent check must reject it and keep the direct path."""
    await echo_first_path(dut, START_AFTER_SEARCH, SEED_GHOST, gain=cmath.exp(0.5j))


@cocotb.test()
async def pn945_ghost_before_direct(dut):
    """The same channel with the search peak on the direct path, where the
    ghost leads the direct path of the first window."""
    await echo_first_path(dut, START_IN_SEARCH, SEED_GHOST, gain=cmath.exp(0.5j), search_path=0)


@cocotb.test()
async def pn420_echo_first_path(dut):
    """PN420 with the echo 1 dB above the direct path, whose differential
    peak then reaches about 0.8 of the echo's. The search peak lies on the
    echo, and the frame timing must still land on the direct path."""
    await echo_first_path(dut, START_AFTER_SEARCH, SEED_STRONG_ECHO, gain=-ECHO_1DB, mode=0)


# ============================================================================
# AGC gain stepped between the search peak and the next header
# ============================================================================
# The search peak of the echo run lies near symbol 2,754 and the look-back
# span of the next header starts near 6,535
GAIN_STEP_SYMBOL = 4500
FALLING_GAIN = 0x0A8
RISING_GAIN = 0x180


class ScaledSource:
    """Symbols of a FrameSource scaled by g / 256, as the front end's AGC
    would leave them, with fe_acq_gain set to g from the symbol that first
    carries it. steps are (symbol count, gain)."""

    def __init__(self, dut, source, steps):
        self.dut = dut
        self.source = source
        self.steps = dict(steps)
        self.gain = UNITY_GAIN
        self.gains = []
        dut.fe_acq_gain.value = self.gain

    def next(self):
        if len(self.gains) in self.steps:
            self.gain = self.steps[len(self.gains)]
            self.dut.fe_acq_gain.value = self.gain
        x, pos = self.source.next()
        self.gains.append(self.gain)
        return x * self.gain / UNITY_GAIN, pos


async def echo_gain_step(dut, gain, amplitude):
    """The two paths of pn945_echo_first_path with the gain stepped from
    unity to gain between the search peak on the echo and the next header.
    The first window must land on the direct path, bit for bit with the
    model given the gain of every symbol. Returns the model's first window
    at unity gain throughout."""
    mode, start = 2, START_AFTER_SEARCH
    bench = Bench(dut)
    await bench.start(mode, False)
    frames = dtmb_stim.FrameSource(mode, amplitude, 25, 0.0, SEED_AFTER_SEARCH, start=start,
                                   echo=(302, -1.0))
    source = ScaledSource(dut, frames, [(GAIN_STEP_SYMBOL, gain)])
    await bench.drive(source, int(4.6 * dtmb_stim.FRAME_LEN[mode]))
    await ClockCycles(dut.clk, 200)
    found, st = report_lock(bench, mode, start, 0.0)
    assert st["frame_sync"], st
    assert not bench.events["sync_lost"], "sync lost"
    check_correlator(bench, mode)
    search, first = check_first_window(bench, mode, source.gains)
    cocotb.log.info(f"gain {UNITY_GAIN:#05x} to {gain:#05x} at symbol {GAIN_STEP_SYMBOL}: "
                    f"search peak at {path_offset(search, mode, start)}, first window at "
                    f"{path_offset(first, mode, start)} from the direct path")
    assert search < GAIN_STEP_SYMBOL, f"search peak {search} after the gain step"
    assert path_offset(search, mode, start) == 302, "search peak not on the echo"
    assert path_offset(first, mode, start) == 0, "frame timing not on the direct path"
    check_ring(bench, mode, start)
    checker_clean(dut)

    results = [(raw[2], raw[4]) for raw in bench.results]
    return acq_model.search_peaks(results, bench.sent, dtmb_stim.header_bits(mode), mode)[1]


@cocotb.test()
async def pn945_echo_gain_falls(dut):
    """The gain falls to 0x0A8, so both paths of the next header come in at
    about 0.43 of the search peak. Only a floor taken to the gain keeps the
    direct path, which the model at unity gain confirms by staying on the
    echo."""
    unity = await echo_gain_step(dut, FALLING_GAIN, 700)
    assert unity is not None, "the model at unity gain found no first window"
    offset = path_offset(unity, 2, START_AFTER_SEARCH)
    assert offset == 302, f"the model at unity gain puts the first window at {offset}"


@cocotb.test()
async def pn945_echo_gain_rises(dut):
    """The gain rises to 0x180, so the next header comes in at 2.25 times
    the search peak and the floor rises with it. The symbol level is 600,
    so that the sum of both paths stays inside 12 bits."""
    await echo_gain_step(dut, RISING_GAIN, 600)


@cocotb.test()
async def pn595_lock_plus_150khz(dut):
    """PN595 at +150 kHz and 25 dB, all three carrier stages to carrier lock."""
    await lock_all_stages(dut, 1, 150e3, 2500, 11.5, 9)


@cocotb.test()
async def pn945_lock_plus_150khz(dut):
    """PN945 at +150 kHz and 25 dB, all three carrier stages to carrier lock."""
    await lock_all_stages(dut, 2, 150e3, 1200, 11.5, 10)


@cocotb.test()
async def pn420_carrier_at_sync(dut):
    """PN420 at 0 Hz with the stream tests' settings (three confirmations,
    one medium header): the medium and alias stages finish while the header
    is confirmed, so the NCO lies within 100 Hz of the offset at sync_found
    and the first ring frame is received with it. The fine loop then runs,
    all bit for bit with the model."""
    mode, offset, start = 0, 0.0, 1800
    bench = Bench(dut)
    await bench.start(mode, False, confirm=3, loss=4, avg=1)
    source = dtmb_stim.FrameSource(mode, 700, 25, offset, 11, start=start)
    while not bench.events["sync_found"]:
        await bench.drive(source, 1)
    coarse = next(r for r in bench.carrier if r["event"] == "window_done")["nco"]
    at_sync = bench.nco_freq()
    hz = dtmb_stim.SYMBOL_RATE * 2 / (1 << 24)
    cocotb.log.info(f"NCO after the coarse stage {coarse * hz:.0f} Hz, at sync_found {at_sync * hz:.0f} Hz")
    assert abs(at_sync * hz - offset) < 100, f"NCO at {at_sync * hz:.0f} Hz at sync_found"
    await bench.drive(source, int(2.6 * dtmb_stim.FRAME_LEN[mode]))
    await ClockCycles(dut.clk, 200)
    st = bench.status()
    assert st["frame_sync"] and st["carrier"], st
    assert not bench.events["sync_lost"]
    check_ring(bench, mode, start)
    choice, updates = check_carrier(bench, mode, avg=1)
    assert choice == 0 and updates >= 1, (choice, updates)
    checker_clean(dut)


@cocotb.test()
async def pn420_phase_step_after_lock(dut):
    """PN420 at 0 Hz, settings of pn420_carrier_at_sync. Once carrier lock
    is high the carrier phase steps by 60 degrees in a body. The fine update
    of the next header is skipped, carrier lock falls for that frame only,
    the NCO keeps its frequency, and every update matches the model."""
    mode, offset, start = 0, 0.0, 1800
    frame_len = dtmb_stim.FRAME_LEN[mode]
    bench = Bench(dut)
    await bench.start(mode, False, confirm=3, loss=4, avg=1)
    source = dtmb_stim.FrameSource(mode, 700, 25, offset, 11, start=start)
    while not bench.events["sync_found"]:
        await bench.drive(source, 1)
    await bench.drive(source, int(2.6 * frame_len))
    await ClockCycles(dut.clk, 200)
    assert bench.status()["carrier"], "no carrier lock before the step"
    before = bench.nco_freq()
    source.phase += math.pi / 3
    await bench.drive(source, frame_len)
    await ClockCycles(dut.clk, 200)
    after_step = bench.status()["carrier"]
    held = bench.nco_freq()
    await bench.drive(source, int(1.5 * frame_len))
    await ClockCycles(dut.clk, 200)
    st = bench.status()
    hz = dtmb_stim.SYMBOL_RATE * 2 / (1 << 24)
    cocotb.log.info(f"NCO {before * hz:.1f} Hz before the step, {bench.nco_freq() * hz:.1f} Hz "
                    f"at the end, carrier lock {after_step} one frame after the step")
    assert not after_step, "carrier lock stayed high over the phase step"
    assert abs(held - before) * hz < 20, \
        f"NCO moved from {before * hz:.1f} to {held * hz:.1f} Hz over the phase step"
    assert st["frame_sync"] and st["carrier"], st
    assert abs(bench.nco_freq() - before) * hz < 20, \
        f"NCO moved from {before * hz:.1f} to {bench.nco_freq() * hz:.1f} Hz"
    assert not bench.events["sync_lost"]
    check_carrier(bench, mode, avg=1)
    assert bench.fine_skipped == 1, f"{bench.fine_skipped} skipped fine updates"
    checker_clean(dut)


@cocotb.test()
async def pn420_lock_minus_120khz(dut):
    """PN420 at -120 kHz, a different start phase: frame sync, the coarse
    estimate within 2 kHz and the ring tags."""
    mode, offset, start = 0, -120e3, 3700
    bench = await lock_run(dut, mode, offset, start, frames=3.7, seed=2)
    frames, st = report_lock(bench, mode, start, offset)
    assert st["frame_sync"], st
    est = st["freq"] * 2 * dtmb_stim.SYMBOL_RATE / (1 << 24)
    assert abs(est - offset) < 2e3, f"NCO at {est:.0f} Hz"
    check_ring(bench, mode, start)
    check_correlator(bench, mode)
    checker_clean(dut)


@cocotb.test()
async def pn420_lock_input_levels(dut):
    """The threshold at its reset value follows the input energy: symbols
    at a sixth and at twice the usual level both lock, with the correlator
    bit for bit with the model."""
    mode, offset, start = 0, 60e3, 1000
    for run, amplitude in enumerate((120, 1400)):
        bench = await lock_run(dut, mode, offset, start, frames=3.3, seed=5, amplitude=amplitude,
                               clock=run == 0)
        frames, st = report_lock(bench, mode, start, offset)
        assert st["frame_sync"], (amplitude, st)
        check_correlator(bench, mode)
        checker_clean(dut)


@cocotb.test()
async def pn945_auto_search(dut):
    """PN945 with the automatic search starting at PN420: the mode is found
    and frame sync is reached."""
    mode, offset, start = 2, 40e3, 100
    bench = await lock_run(dut, mode, offset, start, frames=9, auto=True, seed=3)
    frames, st = report_lock(bench, mode, start, offset)
    assert st["mode"] == mode and st["frame_sync"], st
    check_ring(bench, mode, start)
    checker_clean(dut)



@cocotb.test()
async def pn595_lock(dut):
    """PN595 in the header table's own format (42 + 511 + 42 symbols) at
    +80 kHz: frame sync, the coarse estimate within 2 kHz, ring header tags
    on header starts and the correlator bit for bit with the model."""
    mode, offset, start = 1, 80e3, 2500
    bench = await lock_run(dut, mode, offset, start, frames=3.9, seed=8)
    frames, st = report_lock(bench, mode, start, offset)
    assert st["frame_sync"] and st["mode"] == mode, st
    est = st["freq"] * 2 * dtmb_stim.SYMBOL_RATE / (1 << 24)
    assert abs(est - offset) < 2e3, f"NCO at {est:.0f} Hz"
    check_ring(bench, mode, start)
    check_correlator(bench, mode)
    checker_clean(dut)

@cocotb.test()
async def sync_loss(dut):
    """Headers stop after lock: sync_lost after loss_frames missing headers,
    missing headers mark their frames lost with one frame_lost pulse each,
    the last one included, and writing stops."""
    mode, start = 0, 3900
    bench = Bench(dut)
    await bench.start(mode, False, loss=2)
    source = dtmb_stim.FrameSource(mode, 700, 25, 10e3, 4, start=start)
    await bench.drive(source, 3 * 4200)
    assert bench.events["sync_found"], "no frame sync"
    lost_before = bench.events["frame_lost"]
    source.headers_on = False
    await bench.drive(source, 3 * 4200)
    assert bench.events["sync_lost"], "no sync loss"
    lost = bench.events["frame_lost"] - lost_before
    assert lost == 2, f"{lost} frame_lost pulses for 2 missed windows"
    assert not bench.status()["frame_sync"]
    lost_tags = [r for r in bench.ring if r[1] and r[4]]
    assert lost_tags, "missing header not marked lost"
    count = len(bench.ring)
    await bench.drive(source, 500)
    assert len(bench.ring) == count, "ring written after sync loss"
    checker_clean(dut)


@cocotb.test()
async def alias_with_echo(dut):
    """A 0 dB echo at 40 us (302 symbols) and a carrier that jumps by
    +25 kHz at the first window end. The echo's header overlaps the core of the direct
    path and biases the lag-1 coarse estimate by tens of kHz, so with the
    jump the medium estimate lands one alias (29.6 kHz) off. The alias test
    must pick that alias and the fine loop lock within 100 Hz of the offset,
    all bit for bit with the model."""
    mode, offset, start = 0, -40e3, 2000
    bench = await lock_run(dut, mode, offset, start, frames=11.5, seed=6,
                           echo=(302, 1.0), jump_hz=25e3)
    frames, st = report_lock(bench, mode, start, offset)
    assert st["frame_sync"] and st["carrier"], st
    est = st["freq"] * 2 * dtmb_stim.SYMBOL_RATE / (1 << 24)
    assert abs(est - (offset + 25e3)) < 100, f"NCO at {est:.0f} Hz"
    assert not bench.events["sync_lost"], "sync lost"
    choice, updates = check_carrier(bench, mode)
    assert choice != 0 and updates >= 1, (choice, updates)
    checker_clean(dut)


async def pulse_loss(dut, bit):
    """One-cycle front end event: bit 1 FIFO overflow, bit 0 sample gap."""
    await FallingEdge(dut.clk)
    dut.fe_acq_evt.value = 1 << bit
    await FallingEdge(dut.clk)
    dut.fe_acq_evt.value = 0


@cocotb.test()
async def front_end_loss(dut):
    """A FIFO overflow event in sync marks the frame in progress lost and
    keeps sync when the next header is where it was expected. A sample gap
    that really drops 1,000 symbols loses sync at once, without waiting for
    a window."""
    mode, start = 0, 3900
    frame_len = dtmb_stim.FRAME_LEN[mode]
    bench = Bench(dut)
    await bench.start(mode, False, loss=3)
    source = dtmb_stim.FrameSource(mode, 700, 25, 20e3, 7, start=start)
    while not bench.events["sync_found"]:
        await bench.drive(source, 1)
    await bench.drive(source, 1000)

    # Overflow: frame marked lost, sync kept
    lost_before = bench.events["frame_lost"]
    overflow_at = bench.sym_count
    await pulse_loss(dut, 1)
    await bench.drive(source, frame_len + 1500)
    assert bench.events["frame_lost"] == lost_before + 1, bench.events
    assert not bench.events["sync_lost"], "sync lost after an overflow with the header in place"
    check_ring(bench, mode, start)
    ring = bench.ring
    first = next(i for i, s in enumerate(bench.sent) if s == ring[0][0]
                 and (i + start) % frame_len == 0)
    marks = {first + k: item[4] for k, item in enumerate(ring)}
    assert all(marks[n] for n in range(overflow_at + 2, overflow_at + 60)), "loss not marked"
    frame_of = (overflow_at + start) // frame_len
    following = [n for n in marks if (n + start) // frame_len == frame_of + 1]
    assert following and not any(marks[n] for n in following), "the following frame is marked"

    # Sample gap: 1,000 symbols never arrive
    gap_at = bench.sym_count
    await pulse_loss(dut, 0)
    for _ in range(1000):
        source.next()
    await bench.drive(source, frame_len + 600)
    assert bench.events["sync_lost"], "no sync loss after a sample gap"
    assert bench.events["sync_lost"][0] - gap_at <= 2, (bench.events["sync_lost"], gap_at)
    assert not bench.status()["frame_sync"]
    checker_clean(dut)


@cocotb.test()
async def sample_gap_restarts_search(dut):
    """A sample-gap event in sync with no symbol lost still loses sync at
    once, because the gap after a tuner reset has no known length. Writing
    stops, the frame in progress is marked lost and sync is found again."""
    mode, start = 0, 3900
    bench = Bench(dut)
    await bench.start(mode, False, loss=3)
    source = dtmb_stim.FrameSource(mode, 700, 25, 20e3, 8, start=start)
    while not bench.events["sync_found"]:
        await bench.drive(source, 1)
    await bench.drive(source, 1000)
    lost_before = bench.events["frame_lost"]
    gap_at = bench.sym_count
    await pulse_loss(dut, 0)
    await bench.drive(source, 4)
    assert bench.events["sync_lost"], "sync kept over a sample gap"
    assert bench.events["sync_lost"][0] - gap_at <= 2, (bench.events["sync_lost"], gap_at)
    assert not bench.status()["frame_sync"]
    assert bench.events["frame_lost"] == lost_before + 1, bench.events
    count = len(bench.ring)
    await bench.drive(source, 1500)
    assert len(bench.ring) == count, "ring written after the sample gap"
    found = len(bench.events["sync_found"])
    await bench.drive(source, 5 * dtmb_stim.FRAME_LEN[mode])
    assert len(bench.events["sync_found"]) > found, "sync not found again after the gap"
    checker_clean(dut)


@cocotb.test()
async def agc_hold_over_headers(dut):
    """After the first window end every expected header holds the AGC once,
    for exactly the header length and 16 symbols, starting 42 symbols ahead
    of the header at the acquisition input (the front end delay of 34 and
    8 of margin). A few symbols of queue lie between the test's count and
    the unit, so the start may come up to 6 symbols late in that count."""
    mode, start = 0, 1800
    frame_len = dtmb_stim.FRAME_LEN[mode]
    bench = Bench(dut)
    await bench.start(mode, False, confirm=3, loss=4, avg=1)
    source = dtmb_stim.FrameSource(mode, 700, 25, 0.0, 12, start=start)
    await bench.drive(source, 6 * frame_len)
    await ClockCycles(dut.clk, 200)
    assert bench.status()["frame_sync"], bench.status()
    closed = [hold for hold in bench.holds if hold[1] is not None]
    assert len(closed) >= 4, f"only {len(closed)} AGC holds: {bench.holds}"
    for first, end in closed:
        header = first + 42 + (-(first + 42 + start)) % frame_len
        if header - first > 42 + frame_len // 2:
            header -= frame_len
        lead = header - first
        cocotb.log.info(f"AGC hold from symbol {first} to {end}, header at {header}")
        assert 36 <= lead <= 42, f"hold starts {lead} symbols ahead of the header at {header}"
        assert end - first == 420 + 16, f"hold of {end - first} symbols from symbol {first}"
    checker_clean(dut)


# ============================================================================
# Stop in the cycle of a ring sample
# ============================================================================
RX_ENABLE = 1 << 21
RING_PERIOD = 2 * CYCLES_PER_SAMPLE
STOP_CYCLES = 3 * RING_PERIOD


async def ring_writes(dut, count):
    """Simulation times in ps of the next count ring samples, each taken at
    the rise of acq_ring_valid."""
    times = []
    while len(times) < count:
        await RisingEdge(dut.acq_ring_valid)
        times.append(get_sim_time("ps"))
    return times


async def stop_at_ring_sample(bench, shift):
    """Waits for ring samples one symbol apart and clears rx_enable at the
    rising edge that begins the cycle of the next one, moved by shift
    cycles. Every cycle while stopped must be free of ring samples, and
    idle must never be high with a ring sample. Returns the failures and
    whether the predicted sample was seen, which it can be only when the
    stop comes after it."""
    dut = bench.dut
    limit_ps = 6 * dtmb_stim.FRAME_LEN[0] * SYMBOL_PS
    times = await with_timeout(ring_writes(dut, 1), limit_ps, "ps")
    while True:
        times += await ring_writes(dut, 1)
        gaps = {round((later - earlier) / CLK_PS) for earlier, later in zip(times[-4:], times[-3:])}
        if len(times) >= 4 and gaps == {RING_PERIOD}:
            break
        assert len(times) < 100, f"no four ring samples {RING_PERIOD} cycles apart"

    # The last sample's cycle began at this edge, so the next one's begins
    # RING_PERIOD edges later
    failures = []
    seen = False
    for edge in range(RING_PERIOD + shift):
        await RisingEdge(dut.clk)
        if edge == RING_PERIOD - 1 and shift > 0:
            await FallingEdge(dut.clk)
            seen = bool(int(dut.acq_ring_valid.value))
    dut.cfg_rx.value = bench.cfg_rx & ~RX_ENABLE
    for cycle in range(STOP_CYCLES):
        await FallingEdge(dut.clk)
        valid = int(dut.acq_ring_valid.value)
        if valid:
            failures.append(f"shift {shift}: ring sample in stopped cycle {cycle}")
        if valid and int(dut.acq_ctrl_idle.value):
            failures.append(f"shift {shift}: idle with a ring sample in stopped cycle {cycle}")
        await RisingEdge(dut.clk)
    dut.cfg_rx.value = bench.cfg_rx
    return failures, seen


@cocotb.test()
async def stop_in_ring_sample_cycle(dut):
    """rx_enable cleared at the rising edge that begins the cycle of a ring
    sample, one cycle later and one cycle earlier, each after sync was found
    again. No ring sample may be offered in any cycle with rx_enable low,
    including the first, and the bound checker must stay clean."""
    mode, start = 0, 3900
    bench = Bench(dut)
    await bench.start(mode, False)
    source = dtmb_stim.FrameSource(mode, 700, 25, 20e3, 9, start=start)
    shifts = (1, 0, -1)
    driver = cocotb.start_soon(bench.drive(source, 6 * len(shifts) * dtmb_stim.FRAME_LEN[mode]))
    failures = []
    for shift in shifts:
        found, seen = await stop_at_ring_sample(bench, shift)
        failures += found
        if shift > 0 and not seen:
            failures.append(f"shift {shift}: the predicted ring sample was not seen")
    driver.cancel()
    checker = int(dut.u_acq.u_acq_checker.failures.value)
    cocotb.log.info(f"stops at shifts {shifts}: {len(failures)} failures, checker {checker}")
    assert not failures, failures
    checker_clean(dut)

# ============================================================================
# harness.py : bus models, sample files and TS monitor of the top tests
# ============================================================================

import heapq
import itertools
import os
import pathlib
import random
import re
import sys
import time

import numpy as np
from cocotb import start_soon
from cocotb.triggers import ClockCycles, Event, FallingEdge, First, RisingEdge, Waitable
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus, AxiRam

ROOT = pathlib.Path(os.environ.get("DLD_ROOT", pathlib.Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(ROOT / "dv" / "model"))

from dld_model import chain, channel, ldpc_code, tables, tx  # noqa: E402

TS_LEN = 188

# Table regions, APB paddr[15:12]
TBL_HDR, TBL_RRC, TBL_SI = 1, 2, 3
TBL_PERM0, TBL_NR, TBL_LDPC0, TBL_OUTER = 4, 8, 9, 11
UNMAPPED_REGION = 12
SAMPLE_DELAY = 1


def build_dir():
    path = pathlib.Path(os.environ.get("DLD_BUILD", "."))
    if not path.is_absolute():
        path = ROOT / path
    path.mkdir(parents=True, exist_ok=True)
    return path


# Words per table region, past which an access is refused
REGION_WORDS = {1: 192, 2: 65, 3: 320, 4: 1024, 5: 1024, 6: 1024, 7: 708, 8: 256, 9: 1024,
                10: 512, 11: 4}


def table_address(region, index):
    """APB address of word index of a table region."""
    return (region << 12) | (index << 2)


def table_images(bch_t=1, dense_08=False, test_m=(1, 2)):
    """(region, words) of every table of the large build, each cut to the
    region's size."""
    perm = tables.permutation_table()
    ldpc_image = ldpc_code.table_image(ldpc_code.standard_codes(dense_08))
    images = {
        TBL_HDR: tables.header_table(),
        TBL_RRC: tx.rrc_table(),
        TBL_SI: tables.si_table(test_m),
        TBL_PERM0: perm[0], TBL_PERM0 + 1: perm[1], TBL_PERM0 + 2: perm[2],
        TBL_PERM0 + 3: perm[3],
        TBL_NR: tables.nr_codebook(),
        TBL_LDPC0: ldpc_image[:1024],
        TBL_LDPC0 + 1: ldpc_image[1024:],
        TBL_OUTER: tables.outer_table(bch_t),
    }
    return [(region, words[:REGION_WORDS[region]]) for region, words in images.items()]


# ============================================================================
# Register header
# ============================================================================
class Registers:
    """Register offsets and fields from the software header."""

    def __init__(self, header=ROOT / "sw" / "dld_regs.h"):
        if not header.exists():
            raise FileNotFoundError(f"register header {header.relative_to(ROOT)} is missing")
        self.values = {}
        for match in re.finditer(r"#define\s+(\w+)\s+\(?\s*(0x[0-9a-fA-F]+|\d+)[uU]?\s*\)?",
                                 header.read_text()):
            self.values[match.group(1)] = int(match.group(2), 0)

    def __getitem__(self, name):
        if name not in self.values:
            raise KeyError(f"{name} is not defined in the register header")
        return self.values[name]


# ============================================================================
# Sample files
# ============================================================================
def write_samples(index, i_samples, q_samples):
    words = ((np.asarray(i_samples, dtype=np.int64) & 0xFFF) << 12) | (
        np.asarray(q_samples, dtype=np.int64) & 0xFFF)
    path = build_dir() / f"samples_{index}.hex"
    path.write_text("\n".join(f"{int(w):06x}" for w in words) + "\n")
    return path


def make_stream(mode, frames, seed, snr_db=25.0, profile="awgn", offset_hz=0.0, ppm=0.0,
                changes=None, burst=None, doppler_hz=0.0):
    """Transmitter and 12-bit samples of `frames` frames through the channel.
    burst = (first sample, count, noise power relative to the signal) adds a
    noise burst on top of the channel."""
    sender = tx.Transmitter(mode, seed=seed)
    samples = sender.samples(frames, changes)
    rng = np.random.default_rng(seed + 1000)
    received = channel.apply(samples, rng, snr_db=snr_db, profile=profile,
                             offset_hz=offset_hz, ppm=ppm, doppler_hz=doppler_hz)
    # The stream starts one sample late, so that with the front end's own
    # delay the on-time outputs fall on symbol instants from the start.
    received = np.concatenate([np.zeros(SAMPLE_DELAY, dtype=complex), received])
    if burst is not None:
        first, count, power = burst
        scale = np.sqrt(power * np.mean(np.abs(samples) ** 2) / 2)
        received[first:first + count] += scale * (rng.standard_normal(count)
                                                  + 1j * rng.standard_normal(count))
    i_samples, q_samples = tx.quantize(received)
    return sender, i_samples, q_samples


def receive(samples, seed, snr_db=25.0, profile="awgn", doppler_hz=0.0, steps=()):
    """12-bit samples of a transmitted stream through the channel, with the
    half-symbol lead of make_stream and its noise generator. steps are the
    channel's carrier steps."""
    rng = np.random.default_rng(seed + 1000)
    received = channel.apply(samples, rng, snr_db=snr_db, profile=profile,
                             doppler_hz=doppler_hz, steps=steps)
    received = np.concatenate([np.zeros(SAMPLE_DELAY, dtype=complex), received])
    return tx.quantize(received)


def faded_power_db(samples, seed, profile, doppler_hz, length):
    """Power of the faded multipath sum over each run of `length` samples,
    in dB against the transmitted power. The fading is drawn from the same
    generator as in receive, so the figures are those of the played stream."""
    rng = np.random.default_rng(seed + 1000)
    faded = channel.multipath(samples, profile, doppler_hz=doppler_hz, rng=rng)
    runs = samples.size // length
    sent = np.abs(samples[:runs * length].reshape(runs, length)) ** 2
    got = np.abs(faded[:runs * length].reshape(runs, length)) ** 2
    return 10 * np.log10(got.mean(axis=1) / sent.mean(axis=1))


# ============================================================================
# DRAM models
# ============================================================================
DRAM_BYTES = 1 << 24


class SvDram:
    """The harness's DRAM model (dv/tb/dld_tb_dram.sv), which runs in the
    simulator. Every Nth write beat or read burst is answered with SLVERR,
    and a failed write beat stores nothing. arm_erasure makes the next read
    burst fail on every attempt, so that its words are erased."""

    def __init__(self, dut, write_error_every=0, read_error_every=0):
        self.dut = dut
        dut.dram_external.value = 0
        dut.dram_stall_level.value = 0
        dut.dram_hold.value = 0
        dut.dram_write_error_every.value = write_error_every
        dut.dram_read_error_every.value = read_error_every
        dut.dram_erase_attempts.value = 0

    def set_stalls(self, probability):
        self.dut.dram_hold.value = 0
        self.dut.dram_stall_level.value = min(256, int(round(probability * 256)))

    def hold_responses(self):
        self.dut.dram_hold.value = 1

    def arm_erasure(self, attempts):
        self.dut.dram_erase_attempts.value = attempts
        self.dut.dram_erase_kick.value = 1 - int(self.dut.dram_erase_kick.value)

    @property
    def errors_sent(self):
        return int(self.dut.dram_write_errors.value)

    @property
    def read_errors_sent(self):
        return int(self.dut.dram_read_errors.value)

    @property
    def erasures(self):
        """Count of erased bursts and the core cycle of the last one"""
        return int(self.dut.dram_erasures.value), int(self.dut.dram_erased_cycle.value)


def random_pauses(probability, seed):
    """Pause generator of cocotbext-axi: paused in each cycle with the given
    probability, drawn independently."""
    rng = random.Random(seed)
    while True:
        yield rng.random() < probability


class AxiRamDram:
    """cocotbext-axi's AxiRam as the DRAM, on the harness's ram_axi ports. Each
    of the five channels pauses at random from its own pause generator. The
    RAM is reset with rst_n, the AXI port's reset."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.seed = seed
        self.stalls = None
        dut.dram_external.value = 1
        dut.dram_stall_level.value = 0
        dut.dram_hold.value = 0
        dut.dram_write_error_every.value = 0
        dut.dram_read_error_every.value = 0
        dut.dram_erase_attempts.value = 0
        self.ram = AxiRam(AxiBus.from_prefix(dut, "ram_axi"), dut.clk, dut.rst_n,
                          reset_active_level=False, size=DRAM_BYTES)

    def channels(self):
        write, read = self.ram.write_if, self.ram.read_if
        return [write.aw_channel, write.w_channel, write.b_channel, read.ar_channel,
                read.r_channel]

    def set_stalls(self, probability):
        if self.stalls is not None:
            self.stalls.cancel()
            self.stalls = None
        for channel in self.channels():
            channel.pause = False
        if probability:
            pauses = [random_pauses(probability, self.seed * 8 + n) for n in range(5)]
            self.stalls = start_soon(self._stall(pauses))

    async def _stall(self, pauses):
        # The bus model's own pause generators wake Python at every edge of
        # the run. These stalls are drawn only while ram_axi_busy is high, and
        # every channel is released while it is low, so nothing waits on them.
        channels = self.channels()
        while True:
            if not int(self.dut.ram_axi_busy.value):
                for channel in channels:
                    channel.pause = False
                await RisingEdge(self.dut.ram_axi_busy)
            for channel, pause in zip(channels, pauses):
                channel.pause = next(pause)
            await RisingEdge(self.dut.clk)


# ============================================================================
# APB master
# ============================================================================
class QuietApbMaster(ApbMaster):
    """The bus loop of cocotbext-apb's master waits on every rising edge while
    idle, which costs a stream test more CPU time than the design. This one
    stops the loop three edges after a transfer that left the queue empty, by
    when the bus is idle again, and starts it with the next transfer."""

    def __init__(self, bus, clock):
        super().__init__(bus, clock)
        self._generation = 0
        self._park(self._generation)

    def _wake(self):
        self._generation += 1
        if self._run_coroutine_obj is None:
            self._run_coroutine_obj = start_soon(self._resume())

    async def _resume(self):
        await RisingEdge(self.clock)
        await self._run()

    def _park(self, generation):
        if generation == self._generation and not self.queue_tx and \
                self._run_coroutine_obj is not None:
            self._run_coroutine_obj.cancel()
            self._run_coroutine_obj = None

    async def _park_later(self, generation):
        for _ in range(3):
            await RisingEdge(self.clock)
        self._park(generation)

    def write_nowait(self, *args, **kwargs):
        self._wake()
        return super().write_nowait(*args, **kwargs)

    def read_nowait(self, *args, **kwargs):
        self._wake()
        return super().read_nowait(*args, **kwargs)

    async def write(self, *args, **kwargs):
        await super().write(*args, **kwargs)
        start_soon(self._park_later(self._generation))

    async def read(self, *args, **kwargs):
        value = await super().read(*args, **kwargs)
        start_soon(self._park_later(self._generation))
        return value


# ============================================================================
# Long waits
# ============================================================================
class CycleAlarm:
    """Waits of many core cycles that end at the same rising edge as
    ClockCycles, without waking Python at every edge. The harness's
    alarm_hit rises after the edge before the last, and the wait then takes
    the last edge itself, so that the test resumes where ClockCycles would
    have resumed it. The alarm is set to the earliest pending wait."""

    def __init__(self, dut):
        self.dut = dut
        self.pending = []
        self.order = itertools.count()
        self.runner = None
        dut.alarm_cycle.value = 0

    async def wait(self, cycles):
        clock = self.dut.clk
        if cycles <= 4:
            await ClockCycles(clock, cycles)
            return

        # core_cycles reads the count before this edge, which brings it to now + 1
        await RisingEdge(clock)
        now = int(self.dut.core_cycles.value)
        done = Event()
        # Waits of an earlier test, whose tasks were ended with it
        self.pending = [entry for entry in self.pending if entry[0] > now]
        heapq.heapify(self.pending)
        heapq.heappush(self.pending, (now + cycles - 1, next(self.order), done))
        self.dut.alarm_cycle.value = self.pending[0][0]
        if self.runner is None or self.runner.done():
            self.runner = start_soon(self._run())
        await done.wait()
        await RisingEdge(clock)

    async def _run(self):
        while self.pending:
            await RisingEdge(self.dut.alarm_hit)
            now = int(self.dut.core_cycles.value)
            while self.pending and self.pending[0][0] <= now:
                heapq.heappop(self.pending)[2].set()
            if self.pending:
                self.dut.alarm_cycle.value = self.pending[0][0]
        self.runner = None


_alarm = []


class Cycles(Waitable):
    """Cycles(dut, cycles) of the top-level harness, through the
    alarm. It can be passed to First."""

    def __init__(self, dut, cycles):
        self.dut = dut
        self.cycles = cycles

    async def _wait(self):
        # One alarm serves every wait, because the harness has one
        if not _alarm:
            _alarm.append(CycleAlarm(self.dut))
        await _alarm[0].wait(self.cycles)
        return self


# Quiet core cycles that end a stream's drain. The harness counts the units'
# idle flags as well as the boundaries, so the count need not span a decode.
DRAIN_QUIET_CYCLES = 16_384


async def wait_drained(dut, quiet_cycles, limit_cycles):
    """Once the player is done: until no boundary from the front end to the
    TS port and no AXI channel has offered a transfer, and every unit that
    works between its boundaries has reported idle, for quiet_cycles, or at most
    limit_cycles. Nothing reaches a monitor or a record after that, because
    no sample is left to move the chain on."""
    dut.drain_quiet_cycles.value = quiet_cycles
    dut.drain_kick.value = 1 - int(dut.drain_kick.value)
    await RisingEdge(dut.clk)
    await First(RisingEdge(dut.drain_done), Cycles(dut, limit_cycles - 1))


# ============================================================================
# Bench
# ============================================================================
class Bench:

    def __init__(self, dut, axi_stall=0.2, seed=1, ram=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.apb = QuietApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk)
        self.apb.return_int = True
        dut.dram_seed.value = seed & 0xFFFF_FFFF
        self.ram = ram if ram is not None else SvDram(dut)
        if axi_stall:
            self.set_axi_stalls(axi_stall)
        self.started = time.monotonic()
        self.start_cycles = 0

        dut.rst_n.value = 0
        dut.adc_rst_n.value = 0
        dut.player_open.value = 0
        dut.player_file.value = 0
        dut.player_run.value = 0
        dut.ts_stall_level.value = 0
        dut.ts_stop_cycles.value = 0
        dut.ts_stop_kick.value = 0
        dut.watchdog_limit.value = 0
        dut.watchdog_kick.value = 0
        dut.drain_quiet_cycles.value = 0xFFFF_FFFF
        dut.drain_kick.value = 0
        dut.adc_ppm_milli.value = 0

    def set_axi_stalls(self, probability):
        self.ram.set_stalls(probability)

    def hold_axi_responses(self):
        """B and R are never offered again: a DRAM that never answers. The
        model takes addresses until its queues of 32 bursts are full, and
        then stops taking them too. set_axi_stalls ends the hold."""
        self.ram.hold_responses()

    def stop_ts(self, cycles):
        """ts_ready held low for the given number of core cycles from the next
        one, whatever the stall level."""
        self.dut.ts_stop_cycles.value = cycles
        self.dut.ts_stop_kick.value = 1 - int(self.dut.ts_stop_kick.value)

    def arm_watchdog(self, cycles):
        self.dut.watchdog_limit.value = cycles
        self.dut.watchdog_kick.value = 1 - int(self.dut.watchdog_kick.value)

    async def reset(self, cycles=20):
        self.dut.rst_n.value = 0
        self.dut.adc_rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.dut.adc_rst_n.value = 1
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        self.started = time.monotonic()
        self.start_cycles = int(self.dut.core_cycles.value)

    # ------------------------------------------------------------------------
    async def table_write(self, region, words):
        for address, word in enumerate(words):
            await self.apb.write(table_address(region, address), int(word))

    async def table_read(self, region, count):
        return [await self.apb.read(table_address(region, address)) for address in range(count)]

    async def wait_tables_open(self, regs, limit=100):
        """Polls STATUS until the tables can be accessed, as software does."""
        for _ in range(limit):
            status = await self.apb.read(regs["DLD_REG_STATUS"])
            if status & regs["DLD_STATUS_TBL_OPEN_MASK"]:
                return status
            await ClockCycles(self.dut.clk, 10)
        raise AssertionError(f"tables not open, STATUS {status:#010x}")

    async def load_tables(self, bch_t=1, dense_08=False, test_m=(1, 2), bus_model=False,
                          skip=()):
        """Every table the large build holds, as the transmitter uses them,
        once STATUS reports that the tables are open, less the regions in
        skip. The harness's table loader writes them unless bus_model is set,
        and then the APB model."""
        await self.wait_tables_open(Registers())
        images = [(region, words) for region, words in table_images(bch_t, dense_08, test_m)
                  if region not in skip]
        if bus_model:
            for region, words in images:
                await self.table_write(region, words)
            return

        # The loader writes exactly what table_write would, word by word in
        # the same order, in a fraction of the bus model's CPU time
        lines = []
        for region, words in images:
            for address, word in enumerate(words):
                word = int(word)
                assert 0 <= word < 1 << 32, f"table word {word:#x} of region {region} is not 32 bits"
                lines.append(f"{table_address(region, address):04x} {word:08x}\n")
        (build_dir() / "apb_writes.hex").write_text("".join(lines))

        # loader_kick is toggled, never reset, because a write of its old
        # value by the next test would be an edge and replay the last file
        dut = self.dut
        dut.loader_kick.value = 1 - int(dut.loader_kick.value)
        await RisingEdge(dut.loader_busy)
        await FallingEdge(dut.loader_busy)
        written, errors = int(dut.loader_words.value), int(dut.loader_errors.value)
        assert written == len(lines) and not errors, \
            f"table loader wrote {written} of {len(lines)} words, {errors} with PSLVERR"

    # ------------------------------------------------------------------------
    async def play(self, index):
        self.dut.player_file.value = index
        self.dut.player_open.value = 1
        await ClockCycles(self.dut.adc_clk, 2)
        self.dut.player_open.value = 0
        self.dut.player_run.value = 1

    async def wait_played(self):
        # One signal to wait on, because each pending edge costs the simulator
        # a value check in every step of the run
        if int(self.dut.player_done.value):
            await RisingEdge(self.dut.watchdog_expired)
        else:
            await RisingEdge(self.dut.player_stopped)
        assert not int(self.dut.watchdog_expired.value), "watchdog expired while playing"

    def throughput(self):
        cycles = int(self.dut.core_cycles.value) - self.start_cycles
        seconds = max(time.monotonic() - self.started, 1e-9)
        return cycles, cycles / seconds


# ============================================================================
# TS monitor
# ============================================================================
class TsMonitor:
    """Checks each packet against the transmitted stream and keeps the core
    cycle at which it completed. The first packet that matches fixes the
    alignment. From then on every packet must be the
    next one sent and its error flag must equal the expected flag. With
    allow_gaps, whole packets may be missing after a loss, but an unflagged
    packet must still be a later sent packet. An unflagged packet that was
    never sent is an error at any time."""

    def __init__(self, dut, packets, expected_error=None, allow_gaps=False):
        self.dut = dut
        self.allow_gaps = allow_gaps
        self.packets = np.asarray(packets)
        self.lookup = {bytes(p): n for n, p in enumerate(self.packets)}
        self.expected_error = expected_error
        self.next_index = None
        self.received = 0
        self.good = 0
        self.flagged = 0
        self.before_lock = 0
        self.errors = []
        self.seen = []
        self.cycles = []

    async def run(self):
        while True:
            await RisingEdge(self.dut.ts_pkt_done)
            value = int(self.dut.ts_pkt_data.value)
            data = value.to_bytes(TS_LEN, "big")
            self.check(data, int(self.dut.ts_pkt_error.value))

    def check(self, data, error):
        self.received += 1
        self.seen.append((data, error))
        self.cycles.append(int(self.dut.core_cycles.value))
        if error:
            self.flagged += 1
        if self.next_index is None:
            if error:
                self.before_lock += 1
            elif data in self.lookup:
                self.next_index = self.lookup[data] + 1
                self.good += 1
            else:
                self.errors.append(f"packet {self.received}: unflagged and never sent")
            return

        index = self.next_index
        if self.allow_gaps and not error and data in self.lookup and self.lookup[data] >= index:
            index = self.lookup[data]
        self.next_index = index + 1
        if index >= len(self.packets):
            self.errors.append(f"packet {self.received} beyond the transmitted stream")
            return
        expected_error = 0 if self.expected_error is None else int(self.expected_error[index])
        if not self.allow_gaps and error != expected_error:
            self.errors.append(f"packet {index}: error flag {error}, expected {expected_error}")
        if not error:
            if data == bytes(self.packets[index]):
                self.good += 1
            else:
                self.errors.append(f"packet {index}: unflagged packet differs from the sent one")


class TimedMonitor(TsMonitor):
    """TsMonitor that lists every instance, so that a test can reach the
    monitor of a stream run."""

    instances = []

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        TimedMonitor.instances.append(self)

    def after(self, cycle):
        """(data, error) of the packets that completed after a core cycle."""
        return [seen for seen, at in zip(self.seen, self.cycles) if at > cycle]

    def correct_after(self, cycle):
        """Unflagged packets after a core cycle that were sent."""
        return sum(1 for data, error in self.after(cycle) if not error and data in self.lookup)

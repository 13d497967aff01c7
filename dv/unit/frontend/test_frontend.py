# ============================================================================
# test_frontend.py : front end against its reference model
# ============================================================================

import math
import pathlib
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer, ValueChange
from cocotb.utils import get_sim_time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
from dld_model import frontend  # noqa: E402
from dld_model.frontend import rrc_coefs  # noqa: E402

CLK_PS = 1654
TBL_RRC = 2
TARGET = 1200
AGC_SHIFT = 6
RRC_TAPS = 65


def qpsk_stream(rng, count, amplitude):
    """Random 4QAM at 4 samples per symbol through a short smoothing filter,
    with a little noise, as 12-bit I and Q."""
    out = []
    prev = (0.0, 0.0)
    sym = (1.0, 1.0)
    for k in range(count):
        if k % 4 == 0:
            sym = (rng.choice((-1.0, 1.0)), rng.choice((-1.0, 1.0)))
        cur = (0.6 * sym[0] + 0.4 * prev[0], 0.6 * sym[1] + 0.4 * prev[1])
        prev = cur
        i = int(round(amplitude * cur[0] + rng.gauss(0, amplitude * 0.05)))
        q = int(round(amplitude * cur[1] + rng.gauss(0, amplitude * 0.05)))
        out.append((max(-2048, min(2047, i)), max(-2048, min(2047, q))))
    return out


def signed(value, bits):
    return value - (1 << bits) if value & (1 << (bits - 1)) else value


class Bench:
    def __init__(self, dut, adc_ps):
        self.dut = dut
        self.adc_ps = adc_ps
        self.outputs = []
        self.overflows = 0
        self.gaps = 0
        self.sent = []          # (sample, written) for every sample presented
        self.stop_driver = False

    async def start(self, target=TARGET, shift=AGC_SHIFT, taps=RRC_TAPS, step=0, freq=0):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLK_PS, unit="ps", impl="gpi").start())
        cocotb.start_soon(Clock(dut.adc_clk, self.adc_ps, unit="ps", impl="gpi").start())
        dut.rst_n.value = 0
        dut.adc_rst_n.value = 0
        dut.adc_valid.value = 0
        dut.adc_i.value = 0
        dut.adc_q.value = 0
        dut.cfg_rx.value = 0
        dut.cfg_fe.value = (target << 12) | (shift << 8) | taps
        dut.tbl_req.value = 0
        self.set_control(step=step, freq=freq)
        await ClockCycles(dut.adc_clk, 3)
        dut.rst_n.value = 1
        dut.adc_rst_n.value = 1
        await ClockCycles(dut.clk, 10)
        cocotb.start_soon(self.output_monitor())
        cocotb.start_soon(self.event_monitor())

    def set_control(self, step=0, freq=0, freeze=0):
        value = ((freq & 0xFFFFFF) << 50) | ((step & 0xFFFFFF) << 1) | freeze
        self.dut.acq_fe_ctl.value = value

    def set_enable(self, enable):
        self.dut.cfg_rx.value = enable << (len(self.dut.cfg_rx) - 1)

    async def table(self, write, addr, data=0):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.tbl_req.value = (1 << 47) | (write << 46) | (TBL_RRC << 42) | (addr << 32) | data
        await FallingEdge(dut.clk)
        dut.tbl_req.value = 0
        rdata = []
        for _ in range(3):
            rdata.append(int(dut.fe_ctrl_tbl_rdata.value))
            await FallingEdge(dut.clk)
        return rdata

    async def load_coefs(self, coefs):
        for n, c in enumerate(coefs):
            await self.table(1, n, c & 0xFFFF)

    async def output_monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.fe_acq_valid)
            await FallingEdge(dut.clk)
            value = int(dut.fe_acq_data.value)
            self.outputs.append(((signed(value >> 13, 12), signed((value >> 1) & 0xFFF, 12)), value & 1))

    async def event_monitor(self):
        dut = self.dut
        while True:
            await ValueChange(dut.fe_ctrl_evt)
            await FallingEdge(dut.clk)
            value = int(dut.fe_ctrl_evt.value)
            self.overflows += (value >> 1) & 1
            self.gaps += value & 1
            await RisingEdge(dut.clk)

    async def drive(self, samples):
        """One sample per tuner clock. A sample is recorded as written when
        the write side is out of reset and the FIFO is not full before the
        edge that takes it."""
        dut = self.dut
        for s in samples:
            await FallingEdge(dut.adc_clk)
            dut.adc_valid.value = 1
            dut.adc_i.value = s[0] & 0xFFF
            dut.adc_q.value = s[1] & 0xFFF
            in_reset = int(dut.u_cdc.wr_rst_n.value) == 0
            self.sent.append((s, not in_reset))
        await FallingEdge(dut.adc_clk)
        dut.adc_valid.value = 0


def checker_clean(dut):
    failures = int(dut.u_frontend_checker.failures.value) + int(dut.u_cdc.u_cdc_checker.failures.value)
    assert failures == 0, f"{failures} bound assertion failures"


def compare(outputs, expected, label):
    assert len(outputs) > 50, f"{label}: only {len(outputs)} outputs"
    n = min(len(outputs), len(expected))
    assert len(expected) - n <= 2, f"{label}: {len(outputs)} outputs, model {len(expected)}"
    for k in range(n):
        assert outputs[k] == expected[k], f"{label}: output {k} is {outputs[k]}, model {expected[k]}"


@cocotb.test()
async def table_readback(dut):
    """Coefficient writes and reads: data exactly two cycles after the
    request, zero in the other cycles and for words past 64."""
    bench = Bench(dut, 20 * CLK_PS)
    await bench.start()
    rng = random.Random(3)
    coefs = [rng.randrange(-32768, 32768) for _ in range(65)]
    await bench.load_coefs(coefs)
    for n in rng.sample(range(65), 20) + [0, 64]:
        rdata = await bench.table(0, n)
        assert rdata == [0, coefs[n] & 0xFFFF, 0], f"word {n}: {rdata}"
    for n in (65, 100, 1023):
        await bench.table(1, n, 0x1234)
        rdata = await bench.table(0, n)
        assert rdata == [0, 0, 0], f"word {n}: {rdata}"
    checker_clean(dut)


async def run_datapath(dut, seed, step, freq, taps, count, adc_ps=20 * CLK_PS):
    bench = Bench(dut, adc_ps)
    await bench.start(taps=taps, step=step, freq=freq)
    coefs = rrc_coefs(taps)
    await bench.load_coefs(coefs)
    bench.set_enable(1)
    await ClockCycles(dut.clk, 4)
    samples = qpsk_stream(random.Random(seed), count, 700)
    await bench.drive(samples)
    await ClockCycles(dut.clk, 400)
    expected = frontend.chain_outputs(samples, TARGET, AGC_SHIFT, step, freq, coefs, taps)
    return bench, expected


@cocotb.test()
async def datapath_bit_exact(dut):
    """Shaped 4QAM through AGC, resampler, derotator and a 65-tap filter,
    with a timing step and carrier offset, bit-exact with the model."""
    bench, expected = await run_datapath(dut, 1, step=1234567, freq=-345678, taps=65, count=1500)
    compare(bench.outputs, expected, "65 taps")
    assert bench.overflows == 0 and bench.gaps == 0
    checker_clean(dut)


@cocotb.test()
async def datapath_129_taps_slow_step(dut):
    """Full 129-tap filter, the slowest resampler step (2.5) and a large
    negative offset."""
    bench, expected = await run_datapath(dut, 2, step=(1 << 23) - 1, freq=5000000, taps=129, count=1200)
    compare(bench.outputs, expected, "129 taps")
    checker_clean(dut)


@cocotb.test()
async def sustained_rate_16_cycles(dut):
    """One input every 16 core cycles with the fastest resampler step (1.5),
    the most outputs per input: no overflow and bit-exact output."""
    bench, expected = await run_datapath(dut, 4, step=-(1 << 23), freq=0, taps=129, count=2500,
                                         adc_ps=16 * CLK_PS)
    assert bench.overflows == 0, f"{bench.overflows} overflows at 16 cycles per sample"
    compare(bench.outputs, expected, "16 cycles")
    checker_clean(dut)


async def run_ppm(dut, ppm, seed):
    period = 2 * int(round(10 * CLK_PS * (1 - ppm * 1e-6)))
    bench, expected = await run_datapath(dut, seed, step=0, freq=0, taps=65, count=1000, adc_ps=period)
    assert bench.overflows == 0
    compare(bench.outputs, expected, f"{ppm} ppm")
    checker_clean(dut)


@cocotb.test()
async def tuner_100ppm_fast(dut):
    """Tuner clock 100 ppm fast against 20 core cycles per sample: no
    overflow, bit-exact output."""
    await run_ppm(dut, 100, 5)


@cocotb.test()
async def tuner_100ppm_slow(dut):
    """Tuner clock 100 ppm slow: no overflow, bit-exact output."""
    await run_ppm(dut, -100, 6)


@cocotb.test()
async def overflow_flagged(dut):
    """A tuner at 8 core cycles per sample overruns the FIFO: every dropped
    sample gives one overflow pulse and the rest leave in order."""
    bench = Bench(dut, 8 * CLK_PS)
    await bench.start(step=-(1 << 23), taps=129)
    await bench.load_coefs(rrc_coefs(129))
    bench.set_enable(1)
    popped = []

    async def pop_monitor():
        while True:
            await FallingEdge(dut.clk)
            if int(dut.u_cdc.out_valid.value) and int(dut.u_cdc.out_ready.value):
                popped.append((signed(int(dut.u_cdc.out_sample.value) >> 12, 12),
                               signed(int(dut.u_cdc.out_sample.value) & 0xFFF, 12)))

    cocotb.start_soon(pop_monitor())
    samples = [((k * 7) % 4096 - 2048, (k * 13) % 4096 - 2048) for k in range(1500)]
    await bench.drive(samples)
    await ClockCycles(dut.clk, 600)
    assert bench.overflows > 0, "no overflow at 8 cycles per sample"
    assert len(popped) + bench.overflows == len(samples), (len(popped), bench.overflows)
    it = iter(samples)
    assert all(p in it for p in popped), "popped samples out of order"
    checker_clean(dut)


@cocotb.test()
async def tuner_reset_alone(dut):
    """adc_rst_n alone in mid-traffic with samples presented in every tuner
    cycle: one sample gap, no overflow, and the datapath restarts bit-exact
    from the sample of the first cycle after the write side leaves reset."""
    bench = Bench(dut, 20 * CLK_PS)
    coefs = rrc_coefs(65)
    await bench.start(step=777777, freq=123456)
    await bench.load_coefs(coefs)
    bench.set_enable(1)
    samples = qpsk_stream(random.Random(7), 1800, 700)
    driver = cocotb.start_soon(bench.drive(samples))
    await ClockCycles(dut.adc_clk, 600)

    await RisingEdge(dut.adc_clk)
    await Timer(1, "ns")
    reset_index = len(bench.sent)
    dut.adc_rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    bench.outputs = []
    await ClockCycles(dut.adc_clk, 2)
    await Timer(1, "ns")
    dut.adc_rst_n.value = 1
    await driver
    await ClockCycles(dut.clk, 400)

    after = bench.sent[reset_index:]
    first_ok = next(k for k, (_, ok) in enumerate(after) if ok)
    assert first_ok >= 1, "no sample was discarded during the tuner reset"
    assert all(ok for _, ok in after[first_ok:]), "a sample after the reset was not taken"
    written = [smp for smp, ok in after[first_ok:]]
    expected = frontend.chain_outputs(written, TARGET, AGC_SHIFT, 777777, 123456, coefs, 65)
    compare(bench.outputs, expected, "after tuner reset")
    assert bench.gaps == 1, f"{bench.gaps} sample gaps"
    assert bench.overflows == 0
    checker_clean(dut)


@cocotb.test()
async def agc_freeze_holds_gain(dut):
    """agc_freeze high: the gain stays at unity and the output is the model
    with the AGC left out."""
    bench = Bench(dut, 20 * CLK_PS)
    coefs = rrc_coefs(65)
    await bench.start(step=-300000, freq=2000000)
    bench.set_control(step=-300000, freq=2000000, freeze=1)
    await bench.load_coefs(coefs)
    bench.set_enable(1)
    samples = qpsk_stream(random.Random(11), 800, 400)
    await bench.drive(samples)
    await ClockCycles(dut.clk, 400)
    assert int(dut.fe_ctrl_agc_gain.value) == 256
    expected = frontend.rrc(frontend.nco(frontend.farrow(frontend.half_band(samples), -300000),
                                         2000000), coefs, 65)
    compare(bench.outputs, expected, "frozen AGC")
    checker_clean(dut)


@cocotb.test()
async def core_reset_alone(dut):
    """rst_n alone in mid-traffic: samples during the reset are discarded at
    the write side, no sample gap or overflow, and the FIFO delivers every
    sample from the first one after the reset, in order."""
    bench = Bench(dut, 20 * CLK_PS)
    await bench.start()
    await bench.load_coefs(rrc_coefs(65))
    bench.set_enable(1)
    popped = []

    async def pop_monitor():
        while True:
            await FallingEdge(dut.clk)
            if int(dut.u_cdc.out_valid.value) and int(dut.u_cdc.out_ready.value):
                popped.append((signed(int(dut.u_cdc.out_sample.value) >> 12, 12),
                               signed(int(dut.u_cdc.out_sample.value) & 0xFFF, 12)))

    samples = [((k * 5) % 4096 - 2048, (k * 11) % 4096 - 2048) for k in range(900)]
    driver = cocotb.start_soon(bench.drive(samples))
    await ClockCycles(dut.adc_clk, 300)
    await RisingEdge(dut.adc_clk)
    await Timer(1, "ns")
    reset_index = len(bench.sent)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 50)
    cocotb.start_soon(pop_monitor())
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await driver
    await ClockCycles(dut.clk, 400)

    after = [s for s, ok in bench.sent[reset_index:] if ok]
    skipped = [s for s, ok in bench.sent[reset_index:] if not ok]
    assert skipped, "no sample was discarded during the core reset"
    assert popped == after, f"{len(popped)} popped, {len(after)} written after the reset"
    assert bench.gaps == 0 and bench.overflows == 0
    checker_clean(dut)


@cocotb.test()
async def stop_drains_and_idles(dut):
    """rx_enable cleared in mid-traffic: idle follows, no output, no
    overflow while samples keep coming, and output resumes after enable."""
    bench = Bench(dut, 20 * CLK_PS)
    await bench.start()
    await bench.load_coefs(rrc_coefs(65))
    bench.set_enable(1)
    samples = qpsk_stream(random.Random(9), 1500, 700)
    driver = cocotb.start_soon(bench.drive(samples))
    await ClockCycles(dut.adc_clk, 400)
    bench.set_enable(0)
    await ClockCycles(dut.clk, 2)
    await FallingEdge(dut.clk)
    busy = [int(getattr(dut, f"{n}_busy").value) for n in ("agc", "farrow", "nco", "rrc")]
    assert int(dut.fe_ctrl_idle.value) == 1, f"not idle after a stop, busy {busy}"
    count = len(bench.outputs)
    await ClockCycles(dut.adc_clk, 300)
    assert len(bench.outputs) == count, "output while stopped"
    bench.set_enable(1)
    await driver
    await ClockCycles(dut.clk, 400)
    assert len(bench.outputs) > count + 100
    assert bench.overflows == 0
    checker_clean(dut)


@cocotb.test()
async def nco_phase_correction(dut):
    """Two phase corrections before the stream starts add to the NCO phase,
    and the output matches the model started at their sum."""
    bench = Bench(dut, 20 * CLK_PS)
    coefs = rrc_coefs(65)
    freq = 1500000
    await bench.start(freq=freq)
    await bench.load_coefs(coefs)
    bench.set_enable(1)
    await ClockCycles(dut.clk, 4)
    corrections = (0x345678, 0x6ABCDE)
    for phase in corrections:
        await FallingEdge(dut.clk)
        dut.acq_fe_ctl.value = ((freq & 0xFFFFFF) << 50) | (phase << 26) | (1 << 25)
        await FallingEdge(dut.clk)
        bench.set_control(freq=freq)
    samples = qpsk_stream(random.Random(13), 800, 700)
    await bench.drive(samples)
    await ClockCycles(dut.clk, 400)
    start = sum(corrections) & 0xFFFFFF
    shaped = frontend.farrow(frontend.half_band(frontend.agc(samples, TARGET, AGC_SHIFT)), 0)
    expected = frontend.rrc(frontend.nco(shaped, freq, start), coefs, 65)
    compare(bench.outputs, expected, "phase correction")
    checker_clean(dut)



# Cycles per FIFO read of the specification, by resampler step
def read_cycles(step):
    s = 2 + step / (1 << 24)
    return max(17 / s, 6 + 4 / s)


READ_STEPS = (-(1 << 23), 0, (1 << 23) - 1)
READ_TOLERANCE = 0.02
READ_MIN_GAP = 7


@cocotb.test()
async def fifo_read_rate(dut):
    """With the tuner at 4 core cycles per sample the FIFO stays full, and
    it is read at the average rate that the specification gives, within 2%,
    at the fastest, nominal and slowest resampler steps. No two reads come
    closer than 7 cycles, and none of the rates is below the sustained one
    sample per 16 cycles."""
    bench = Bench(dut, 4 * CLK_PS)
    await bench.start(taps=129)
    await bench.load_coefs(rrc_coefs(129))
    rates = {}
    gaps = {}
    for step in READ_STEPS:
        bench.set_control(step=step)
        bench.set_enable(1)
        driver = cocotb.start_soon(bench.drive(qpsk_stream(random.Random(7), 4000, 700)))
        await ClockCycles(dut.clk, 2000)
        pops = 0
        window = 10000
        last = None
        shortest = window
        for cycle in range(window):
            await FallingEdge(dut.clk)
            if int(dut.u_cdc.out_valid.value) and int(dut.u_cdc.out_ready.value):
                pops += 1
                if last is not None:
                    shortest = min(shortest, cycle - last)
                last = cycle
        driver.cancel()
        dut.adc_valid.value = 0
        bench.set_enable(0)
        await ClockCycles(dut.clk, 200)
        assert pops > 1, f"step {step}: no reads in the window"
        rates[step] = window / pops
        gaps[step] = shortest
        dut._log.info(f"step {step}: one read per {rates[step]:.2f} cycles, "
                      f"{read_cycles(step):.2f} specified, shortest gap {shortest}")
    for step in READ_STEPS:
        want = read_cycles(step)
        assert abs(rates[step] - want) <= READ_TOLERANCE * want, rates
        assert gaps[step] >= READ_MIN_GAP, gaps
        assert rates[step] <= 16, rates
    assert bench.overflows > 0
    checker_clean(dut)

def tone(cycles_per_sample, count):
    return [(int(round(1000 * math.cos(2 * math.pi * cycles_per_sample * n))),
             int(round(1000 * math.sin(2 * math.pi * cycles_per_sample * n)))) for n in range(count)]


def rms(outputs):
    values = [complex(*sample) for sample, on_time in outputs if on_time]
    return math.sqrt(sum(abs(v) ** 2 for v in values) / len(values))


@cocotb.test()
async def noise_band_folds_out(dut):
    """A tone at 1.6 symbol rates, which the resampler folds onto -0.4, must
    leave at least 35 dB below a tone of the same level at 0.4 symbol rates.
    The AGC is frozen at unity and the filters fill before each measurement."""
    bench = Bench(dut, 20 * CLK_PS)
    coefs = rrc_coefs(129)
    await bench.start(taps=129)
    bench.set_control(freeze=1)
    await bench.load_coefs(coefs)
    bench.set_enable(1)
    samples = tone(0.1, 1400) + tone(0.4, 1400)
    await bench.drive(samples)
    await ClockCycles(dut.clk, 400)
    expected = frontend.rrc(frontend.nco(frontend.farrow(frontend.half_band(samples), 0), 0),
                            coefs, 129)
    compare(bench.outputs, expected, "tones")
    checker_clean(dut)

    wanted = rms(bench.outputs[200:650])
    folded = rms(bench.outputs[900:1350])
    rejection = 20 * math.log10(wanted / max(folded, 1e-3))
    dut._log.info(f"in-band tone {wanted:.1f} LSB rms, folded tone {folded:.1f} LSB rms, "
                  f"rejection {rejection:.1f} dB")
    assert rejection >= 35, f"folded tone only {rejection:.1f} dB down"


# ============================================================================
# Step changes around the resampler outputs
# ============================================================================
# Offsets in core cycles of each step change from the cycle in which the
# resampler takes the input of a mid output, one change per symbol in turn.
# A negative offset that would fall while the on-time input before it is
# held is replaced by the next positive one.
STEP_OFFSETS = (-12, -8, -5, -3, -2, -1, 2, 4, 6, 9)
STEP_SAMPLES = 1600
STEP_FREQ = -456789
# Cycles around an on-time input in which the step is never changed: from two
# before the resampler takes it to one after it takes the next input
GUARD_BEFORE = 2
GUARD_AFTER = 1


class StepSchedule:
    """Changes timing_step at chosen cycles around the resampler's mid
    outputs, and records the cycles in which the resampler takes each input
    and gives each output. A copy of the model resampler, fed the same steps,
    says ahead of time which input gives the next mid output."""

    def __init__(self, bench, rng, count):
        self.bench = bench
        self.rng = rng
        self.count = count
        self.taken = []          # cycle of every input taken
        self.steps = []          # timing_step present in that cycle
        self.outputs = []        # cycle of every resampler output
        self.changes = []        # (cycle, offset from the mid input, spacing)
        self.step = 0
        self.turn = 0

    def new_step(self):
        return self.rng.randrange(-(1 << 23) + 1, 1 << 23)

    async def run(self):
        dut = self.bench.dut
        predictor = frontend.Farrow()
        held_from = None         # input index of the last on-time output
        pending = None           # (cycle, offset, spacing) of the next change
        cycle = 0
        while len(self.taken) < self.count:
            await FallingEdge(dut.clk)
            cycle += 1
            if int(dut.farrow_valid.value) and int(dut.nco_in_ready.value):
                self.outputs.append(cycle)
            if pending is not None and cycle == pending[0]:
                self.step = self.new_step()
                self.bench.set_control(step=self.step, freq=STEP_FREQ)
                self.changes.append(pending)
                pending = None
            if not (int(dut.halfband_valid.value) and int(dut.farrow_in_ready.value)):
                continue

            index = len(self.taken)
            self.taken.append(cycle)
            self.steps.append(self.step)
            made = predictor.step((0, 0), self.step)
            if made is not None and made[2]:
                held_from = index
            period = cycle - self.taken[-2] if index else 20

            # Input index + 1 gives a mid output when the offset left after
            # this input falls below one input sample at the next
            if predictor.offset - (1 << 24) >= 1 << 24 or predictor.on_time:
                continue
            spacing = index + 1 - held_from
            offset = STEP_OFFSETS[self.turn % len(STEP_OFFSETS)]
            self.turn += 1
            if offset < 0 and spacing == 1:
                offset = next(value for value in STEP_OFFSETS if value > GUARD_AFTER)
            pending = (cycle + period + offset, offset, spacing)
        self.bench.set_control(step=self.step, freq=STEP_FREQ)

    def guard_violations(self, on_time_inputs):
        """Step changes that fall in the guard of an on-time input."""
        bad = []
        for index in on_time_inputs:
            if index + 1 >= len(self.taken):
                continue
            first = self.taken[index] - GUARD_BEFORE
            last = self.taken[index + 1] + GUARD_AFTER
            bad += [change for change in self.changes if first <= change[0] <= last]
        return bad


def chain_with_steps(samples, steps, coefs, taps, freq):
    """Model outputs ((I, Q), on_time) with the timing step given per input
    sample, and the indices of the inputs that gave on-time outputs."""
    agc = frontend.Agc(TARGET, AGC_SHIFT)
    half_band = frontend.HalfBand()
    farrow = frontend.Farrow()
    derotator = frontend.Derotator()
    matched = frontend.MatchedFilter(coefs, taps)
    out = []
    on_time_inputs = []
    for index, ((i, q), step) in enumerate(zip(samples, steps)):
        made = farrow.step(half_band.step(*agc.step(i, q)), step)
        if made is None:
            continue
        if made[2]:
            on_time_inputs.append(index)
        out.append((matched.step(*derotator.step(made[0], made[1], freq)), made[2]))
    return out, on_time_inputs


@cocotb.test()
async def step_held_for_mid_output(dut):
    """timing_step changes once per symbol, at 12 to 1 cycles before the
    resampler takes the input of a mid output or 2 to 9 cycles after, with
    steps drawn over the whole range so that the input spacing of outputs
    often moves from 2 to 1 or 3. The outputs must match the model fed, at
    every on-time output, the step present in its cycle, which the mid
    output after it holds."""
    bench = Bench(dut, 20 * CLK_PS)
    coefs = rrc_coefs(RRC_TAPS)
    await bench.start(freq=STEP_FREQ)
    await bench.load_coefs(coefs)
    bench.set_enable(1)
    samples = qpsk_stream(random.Random(19), STEP_SAMPLES, 700)
    schedule = StepSchedule(bench, random.Random(23), STEP_SAMPLES)
    steering = cocotb.start_soon(schedule.run())
    await bench.drive(samples)
    await steering
    await ClockCycles(dut.clk, 400)

    expected, on_time_inputs = chain_with_steps(samples, schedule.steps, coefs, RRC_TAPS, STEP_FREQ)
    assert not schedule.guard_violations(on_time_inputs), "a step change fell beside an on-time input"
    before = [c for c in schedule.changes if c[1] < 0]
    after = [c for c in schedule.changes if c[1] > 0]
    slips = [c for c in schedule.changes if c[2] != 2]
    dut._log.info(f"{len(schedule.changes)} step changes, {len(before)} before and {len(after)} "
                  f"after the input of a mid output, {len(slips)} with that input 1 or 3 inputs "
                  f"after the on-time one; {len(schedule.outputs)} resampler outputs, "
                  f"{len(bench.outputs)} front end outputs")
    compare(bench.outputs, expected, "steps around mid outputs")
    assert len(before) >= 150 and len(after) >= 120 and len(slips) >= 60, \
        "too few step changes of a kind"
    checker_clean(dut)


# ============================================================================
# Stop in the cycle of an output
# ============================================================================
# At the nominal resampler step the outputs come exactly two tuner samples
# apart, so the cycle of the next one is known. These tests stay last in the
# module, because the checkers' failure counts carry over to later tests.
STOP_CYCLES = 120
STOP_SAMPLES = 1600


async def output_times(dut, count):
    """Simulation times in ps and on_time flags of the next count outputs,
    each taken at the rise of fe_acq_valid."""
    outputs = []
    while len(outputs) < count:
        await RisingEdge(dut.fe_acq_valid)
        outputs.append((get_sim_time("ps"), int(dut.fe_acq_data.value) & 1))
    return outputs


async def stop_at_output(bench, shift, on_time, period):
    """Waits for outputs a period apart, the last with the other on_time
    flag, and clears rx_enable at the rising edge that begins the cycle of
    the next one, moved by shift cycles. Every cycle while stopped must be
    free of outputs and idle must never be high with one, and a stop after
    the predicted output must see it come. Returns the failures."""
    dut = bench.dut
    outputs = []
    while True:
        outputs += await output_times(dut, 1)
        gaps = {round((later[0] - earlier[0]) / CLK_PS)
                for earlier, later in zip(outputs[-4:], outputs[-3:])}
        if len(outputs) >= 4 and gaps == {period} and outputs[-1][1] != on_time:
            break
        assert len(outputs) < 100, f"no four outputs {period} cycles apart in {len(outputs)}"

    failures = []
    seen = None
    label = f"shift {shift}, on_time {on_time}"
    for edge in range(period + shift):
        await RisingEdge(dut.clk)
        if edge == period - 1 and shift > 0:
            await FallingEdge(dut.clk)
            seen = bool(int(dut.fe_acq_valid.value))
    bench.set_enable(0)
    for cycle in range(STOP_CYCLES):
        await FallingEdge(dut.clk)
        valid = int(dut.fe_acq_valid.value)
        if valid:
            failures.append(f"{label}: output in stopped cycle {cycle}")
        if valid and int(dut.fe_ctrl_idle.value):
            failures.append(f"{label}: idle with an output in stopped cycle {cycle}")
        await RisingEdge(dut.clk)
    bench.set_enable(1)
    if seen is False:
        failures.append(f"{label}: the predicted output did not come")
    return failures


async def stop_in_output_cycle_at(dut, adc_cycles):
    """Six stops: at the rising edge that begins the cycle of an on-time and
    of an off-time output, one cycle later and one cycle earlier."""
    bench = Bench(dut, adc_cycles * CLK_PS)
    await bench.start(step=0)
    await bench.load_coefs(rrc_coefs(RRC_TAPS))
    bench.set_enable(1)
    samples = qpsk_stream(random.Random(17), STOP_SAMPLES * 20 // adc_cycles, 700)
    driver = cocotb.start_soon(bench.drive(samples))
    failures = []
    for on_time in (1, 0):
        for shift in (1, 0, -1):
            failures += await stop_at_output(bench, shift, on_time, 2 * adc_cycles)
    driver.cancel()
    checker = int(dut.u_frontend_checker.failures.value)
    cocotb.log.info(f"{adc_cycles} cycles per sample: {len(failures)} failures, checker {checker}")
    assert not failures, failures
    checker_clean(dut)


@cocotb.test()
async def stop_in_output_cycle(dut):
    """rx_enable cleared in the cycle of an output at the nominal tuner rate.
    No output may be offered in any cycle with rx_enable low,
    including the first, idle must never be high with an output, and the
    bound checkers must stay clean."""
    await stop_in_output_cycle_at(dut, 20)


@cocotb.test()
async def stop_in_output_cycle_slow_tuner(dut):
    """The same with the tuner at half its nominal rate, where no stage
    holds a sample beside the one that leaves, so idle is due in the first
    stopped cycle."""
    await stop_in_output_cycle_at(dut, 40)

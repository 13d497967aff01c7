# ============================================================================
# test_top_newuser.py : decode with the registers at their reset values
# ============================================================================

import contextlib
import functools

import cocotb
from cocotb.triggers import RisingEdge

import counters
import replay
import stream
from harness import tables, tx

# Reset values of the fields that the replays take as arguments
RESET_RRC_TAPS   = 129
RESET_BCH_T      = 1
RESET_MAX_ITERS  = 15
RESET_OFFSET     = 1
RESET_FLYWHEEL   = 3

LOW_LEVEL_DB = 12.0


benches = []


async def configure_reset_values(bench, regs, mode, two_iter=0):
    """Software places the deinterleaver buffer, sets the interleaver depth
    and sets the enable bit. Every other register keeps its reset value.
    MODE.TDI_M resets to the standard's depth of 240, which a simulation
    cannot fill, so the test writes the stream's small M."""
    benches.append(bench)
    await bench.apb.write(regs["DLD_REG_TDI_BASE"], stream.TDI_BASE)
    mode_reg = await bench.apb.read(regs["DLD_REG_MODE"])
    mode_reg &= ~regs["DLD_MODE_TDI_M_MASK"]
    mode_reg |= mode.tdi_m << regs["DLD_MODE_TDI_M_SHIFT"]
    await bench.apb.write(regs["DLD_REG_MODE"], mode_reg)
    ctrl = await bench.apb.read(regs["DLD_REG_CTRL"])
    await bench.apb.write(regs["DLD_REG_CTRL"], ctrl | regs["DLD_CTRL_RX_ENABLE_MASK"])


@contextlib.contextmanager
def new_user(level_db=0.0):
    """run_stream with the configuration step above, and the replays given
    the reset values of the matched filter length and BCH t. The tuner level
    is level_db below the one of the other stream tests."""
    saved = (stream.configure, replay.check_frontend, replay.check_ts, tx.quantize)
    check_frontend, check_ts, quantize = saved[1:]

    def frontend_at_reset(path, first, last, target, shift, taps):
        return check_frontend(path, first, last, target, shift, RESET_RRC_TAPS)

    def ts_at_reset(seen, first, last, bch_t, flywheel):
        return check_ts(seen, first, last, RESET_BCH_T, flywheel)

    stream.configure = configure_reset_values
    replay.check_frontend = frontend_at_reset
    replay.check_ts = ts_at_reset
    tx.quantize = functools.partial(quantize, rms=tx.ADC_RMS * 10 ** (-level_db / 20))
    try:
        yield
    finally:
        stream.configure, replay.check_frontend, replay.check_ts, tx.quantize = saved


async def watch_lock(dut, record):
    while True:
        await RisingEdge(dut.lock)
        record.append(int(dut.core_cycles.value))


async def decode_as_new_user(dut, name, level_db):
    """The stream of decode_mc_16qam_pn420. The receiver must lock, hold lock
    at the end and deliver the same packets."""
    mode = tx.TxMode(hdr_mode=0, qam=tables.QAM_16, rate=tables.RATE_06, tdi_m=1)
    locks = []
    benches.clear()
    watcher = cocotb.start_soon(watch_lock(dut, locks))
    failures = []
    with new_user(level_db):
        try:
            await stream.run_stream(dut, name, mode, frames=8, seed=11, min_good=12)
        except AssertionError as error:
            failures.append(str(error))
    watcher.cancel()

    # Counters, also after a failed stream
    if benches:
        bench = benches[-1]
        compared, errors = await counters.check_counters(
            dut, bench.apb, bench.regs, bench.start_cycles, RESET_MAX_ITERS, RESET_OFFSET,
            RESET_BCH_T, RESET_FLYWHEEL)
        dut._log.info(f"counters: {compared} compared, {len(errors)} errors")
        failures += [f"counters: {error}" for error in errors]
    else:
        failures.append("counters: the stream stopped before the configuration")

    dut._log.info(f"lock rose at core cycles {locks}")
    if not locks:
        failures.append("lock never rose")
    elif not int(dut.lock.value):
        failures.append("lock low at the end of the stream")
    assert not failures, failures


# ============================================================================
# Stream tests
# ============================================================================
@cocotb.test()
async def decode_reset_values(dut):
    """Tables loaded, buffer placed, M set and the receiver enabled, nothing
    else written: lock and every packet after the first correct one in
    order."""
    await decode_as_new_user(dut, "decode_reset_values", 0.0)


@cocotb.test()
async def decode_reset_values_low_level(dut):
    """The same at a tuner level 12 dB lower, so the header search must not
    depend on the input level."""
    await decode_as_new_user(dut, "decode_reset_values_low_level", LOW_LEVEL_DB)

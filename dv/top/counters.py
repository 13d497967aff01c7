# ============================================================================
# counters.py : measurement and counter registers after a stream
# ============================================================================

from cocotb.triggers import ClockCycles

import replay
from replay import SYM, fields, read_record
from dld_model import ctrl, eq, ldpc, ldpc_code, outer

COUNTED = ("CNT_CW", "CNT_CW_FAIL", "CNT_PKT", "CNT_PKT_ERR", "CNT_RT_ABORT", "CNT_BCH_FAIL",
           "CNT_PKT_DISCARD", "CNT_TS_DROP", "LDPC_ITER", "LDPC_ITER_ACC", "SNR", "NOISE", "MER")


async def read_registers(apb, regs):
    return {name: await apb.read(regs[f"DLD_REG_{name}"]) for name in COUNTED}


def last_frame_symbols(first_cycle, last_cycle):
    """Data symbols and constellation of the last whole frame that the
    equalizer delivered."""
    frames = []
    for _, value in read_record("fdi_tdi", first_cycle, last_cycle):
        item = fields(value, replay.EQ_TDI)
        if item["frame_start"]:
            frames.append((fields(item["mode"], replay.MODE)["qam"], []))
        if frames:
            sym = fields(item["sym"], SYM)
            frames[-1][1].append((replay._signed(sym["re"], 14), replay._signed(sym["im"], 14)))
    whole = [frame for frame in frames if len(frame[1]) == 3744]
    return whole[-1] if whole else None


def last_tap_list(first_cycle, last_cycle):
    groups = replay._groups("chest_hdrrm_tap", replay.TAP, first_cycle, last_cycle)
    if not groups:
        return None
    return [(t["pos"], replay._signed(t["re"], 16), replay._signed(t["im"], 16))
            for t in groups[-1]]


async def check_counters(dut, apb, regs, first_cycle, max_iters, offset, bch_t, flywheel):
    """Reads the counters that a decoding stream moves, then compares them with
    the models fed with the unit inputs recorded up to the read. Returns the
    number of registers compared and a list of mismatches."""
    got = await read_registers(apb, regs)
    last_cycle = int(dut.core_cycles.value)
    errors = []
    compared = 0

    def expect(name, value, want):
        nonlocal compared
        compared += 1
        if value != want:
            errors.append(f"{name} reads {value}, expected {want}")

    # LDPC codewords that left the decoder, with the model's iterations
    codes = {code.rate: code for code in ldpc_code.standard_codes()}
    decoded = replay.ldpc_outputs(first_cycle, last_cycle)
    inputs = replay.ldpc_inputs(first_cycle, last_cycle)[:len(decoded)]
    if len(inputs) < len(decoded):
        errors.append(f"{len(decoded)} codewords decoded, {len(inputs)} recorded whole")
    results = [ldpc.decode(codes[rate], llr, max_iters, offset)[1:] for rate, _, llr in inputs]
    expect("CNT_RT_ABORT", got["CNT_RT_ABORT"], 0)
    expect("CNT_CW", got["CNT_CW"], len(decoded))
    expect("CNT_CW_FAIL", got["CNT_CW_FAIL"], sum(1 for converged, _ in results if not converged))
    expect("LDPC_ITER_ACC", got["LDPC_ITER_ACC"], sum(iters for _, iters in results))
    if results:
        expect("LDPC_ITER", got["LDPC_ITER"] & regs["DLD_LDPC_ITER_ITERS_MASK"], results[-1][1])

    # Packets of the outer decoder model, whose consumer never lets the FIFO
    # fill, so that it drops only the packets freed at a loss of TS sync and
    # those that the search after it passes over
    model = outer.outer_stream(decoded, bch_t, flywheel)
    expect("CNT_TS_DROP", got["CNT_TS_DROP"], model.drops)
    expect("CNT_PKT", got["CNT_PKT"], len(model.packets))
    expect("CNT_PKT_ERR", got["CNT_PKT_ERR"], sum(1 for _, flag in model.packets if flag))
    expect("CNT_BCH_FAIL", got["CNT_BCH_FAIL"], model.bch_fail)
    expect("CNT_PKT_DISCARD", got["CNT_PKT_DISCARD"], model.discards)

    # SNR from the last tap list and the noise variance read with it
    taps = last_tap_list(first_cycle, last_cycle)
    if taps is None:
        errors.append("no tap list recorded for the SNR")
    else:
        noise = got["NOISE"] & regs["DLD_NOISE_NOISE_VAR_MASK"]
        snr = got["SNR"]
        expect("SNR.SNR_DB", snr & regs["DLD_SNR_SNR_DB_MASK"], ctrl.snr_db_q8(taps, noise))
        expect("SNR.TAPS", (snr & regs["DLD_SNR_TAPS_MASK"]) >> regs["DLD_SNR_TAPS_SHIFT"],
               len(taps))

    # MER of the last whole frame delivered by the equalizer
    frame = last_frame_symbols(first_cycle, last_cycle)
    if frame is None:
        errors.append("no whole frame recorded for the MER")
    else:
        qam, symbols = frame
        want = eq.mer_db_q8(symbols, qam)
        if want is not None:
            expect("MER", got["MER"] & regs["DLD_MER_MER_DB_MASK"], want)

    dut._log.info("counters: " + ", ".join(f"{name} {value:#x}" for name, value in got.items()))
    return compared, errors


# ============================================================================
# Every counter and the interrupt causes
# ============================================================================
async def read_all_counters(apb):
    return {name: await apb.read(ctrl.counter_offset(name)) for name in ctrl.COUNTERS}


def irq_follows_counters(irq_status, counts):
    """With nothing cleared since reset, a cause that shares its event with a
    counter is pending exactly when that counter is not zero."""
    errors = []
    for name in ctrl.COUNTED_CAUSES:
        pending = bool(irq_status & ctrl.irq_bit(name))
        if pending != (counts[name] > 0):
            errors.append(f"IRQ_STATUS.{name} is {int(pending)} with CNT_{name} {counts[name]}")
    return errors


async def irq_settled(dut, cycles=4):
    await ClockCycles(dut.clk, cycles)
    return int(dut.irq.value)


async def check_irq_mask(dut, apb, regs, cause):
    """For a pending cause on a quiet receiver: irq stays low while the cause
    is masked, rises when it is enabled, and falls when a one written to its
    status bit clears it. A zero written to it changes nothing. Returns a
    list of mismatches."""
    errors = []
    bit = ctrl.irq_bit(cause)
    model = ctrl.Interrupts()
    model.status = await apb.read(regs["DLD_REG_IRQ_STATUS"])
    if not model.status & bit:
        return [f"{cause} is not pending"]

    def expect(step, got, want):
        if got != want:
            errors.append(f"{cause}, {step}: {got:#x}, expected {want:#x}")

    steps = [("masked", 0), ("enabled alone", bit), ("every other cause enabled",
                                                      regs["DLD_IRQ_ALL_MASK"] & ~bit)]
    for step, enable in steps:
        await apb.write(regs["DLD_REG_IRQ_ENABLE"], enable)
        model.enable = enable
        expect(f"irq {step}", await irq_settled(dut), model.settled_irq())

    await apb.write(regs["DLD_REG_IRQ_ENABLE"], bit)
    model.enable = bit
    await apb.write(regs["DLD_REG_IRQ_STATUS"], 0)
    expect("IRQ_STATUS after zero written to the bit",
           await apb.read(regs["DLD_REG_IRQ_STATUS"]) & bit, bit)
    await apb.write(regs["DLD_REG_IRQ_STATUS"], bit)
    model.status &= ~bit
    expect("IRQ_STATUS after W1C", await apb.read(regs["DLD_REG_IRQ_STATUS"]) & bit, 0)
    expect("irq after W1C", await irq_settled(dut), model.settled_irq())
    await apb.write(regs["DLD_REG_IRQ_ENABLE"], 0)
    return errors


async def check_counter_clears(dut, apb, regs):
    """On a quiet receiver: a write of any data and strobes clears one
    counter alone, CTRL.CNT_CLEAR with pstrb[1] low clears nothing, and with
    pstrb[1] set clears every counter and LDPC_ITER_ACC. Returns the number
    of registers compared and a list of mismatches."""
    errors = []
    compared = 0
    before = await read_all_counters(apb)
    nonzero = [name for name in ctrl.COUNTERS if before[name] and name != "APB_ERR"]
    if not nonzero:
        return 0, ["no counter moved, so no clear can be seen"]

    def expect(what, got, want):
        nonlocal compared
        compared += 1
        if got != want:
            errors.append(f"{what} reads {got:#x}, expected {want:#x}")

    target = nonzero[0]
    await apb.write(ctrl.counter_offset(target), 0x5A5A_0001, strb=0x0)
    after = await read_all_counters(apb)
    for name in ctrl.COUNTERS:
        expect(f"CNT_{name} after a write to CNT_{target}", after[name],
               0 if name == target else before[name])

    acc = await apb.read(regs["DLD_REG_LDPC_ITER_ACC"])
    ctrl_value = await apb.read(regs["DLD_REG_CTRL"])
    await apb.write(regs["DLD_REG_CTRL"], ctrl_value | regs["DLD_CTRL_CNT_CLEAR_MASK"], strb=0x1)
    kept = await read_all_counters(apb)
    for name in ctrl.COUNTERS:
        expect(f"CNT_{name} after CNT_CLEAR with pstrb[1] low", kept[name], after[name])
    expect("LDPC_ITER_ACC after CNT_CLEAR with pstrb[1] low",
           await apb.read(regs["DLD_REG_LDPC_ITER_ACC"]), acc)

    await apb.write(regs["DLD_REG_CTRL"], ctrl_value | regs["DLD_CTRL_CNT_CLEAR_MASK"], strb=0x3)
    cleared = await read_all_counters(apb)
    for name in ctrl.COUNTERS:
        expect(f"CNT_{name} after CNT_CLEAR", cleared[name], 0)
    expect("LDPC_ITER_ACC after CNT_CLEAR", await apb.read(regs["DLD_REG_LDPC_ITER_ACC"]), 0)
    expect("CTRL after CNT_CLEAR", await apb.read(regs["DLD_REG_CTRL"]), ctrl_value)
    return compared, errors


async def check_iteration_sum_clear(apb, regs):
    """LDPC_ITER_ACC is cleared by a write of any data."""
    if not await apb.read(regs["DLD_REG_LDPC_ITER_ACC"]):
        return ["LDPC_ITER_ACC is zero, so no clear can be seen"]
    await apb.write(regs["DLD_REG_LDPC_ITER_ACC"], 0xFFFF_FFFF)
    value = await apb.read(regs["DLD_REG_LDPC_ITER_ACC"])
    return [f"LDPC_ITER_ACC reads {value:#x} after a write"] if value else []

# ============================================================================
# counters.py : measurement and counter registers after a stream
# ============================================================================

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

    # Packets of the outer decoder model. Dropped packets are not known to it.
    model = outer.outer_stream(decoded, bch_t, flywheel)
    expect("CNT_TS_DROP", got["CNT_TS_DROP"], 0)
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

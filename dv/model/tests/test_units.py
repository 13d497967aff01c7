#!/usr/bin/env python3
# ============================================================================
# test_units.py : self-checks of the unit models
# ============================================================================

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from dld_model import acq, channel, chest, demap, eq, fring, frontend, ldpc, ldpc_code, outer, tables, tdi, tx, xform  # noqa: E402


def test_xform_order():
    rng = np.random.default_rng(1)
    x = rng.standard_normal(3780) + 1j * rng.standard_normal(3780)
    assert xform.sqnr_db(xform.forward_order(x), xform.forward_passes(x)) > 200
    assert np.allclose(xform.inverse_from_order(xform.forward_order(x)) / 3780, x)


def test_tdi_round_trip():
    m = 2
    data = np.arange(1, 52 * 51 * m * 3 + 1).astype(complex)
    interleaved = tx.TimeInterleaver(m).push(data)
    out, valid = tdi.TimeDeinterleaver(m).push(interleaved)
    delay = tdi.delay(m)
    assert np.array_equal(out[delay:], data[:data.size - delay])
    assert valid[delay:].all()


def test_bch_corrects():
    rng = np.random.default_rng(2)
    for t in (1, 2):
        message = rng.integers(0, 2, tables.bch_k(t))
        word = tx.bch_encode(message, t)
        for errors in range(t + 2):
            received = word.copy()
            received[rng.choice(762, errors, replace=False)] ^= 1
            decoded, failed = outer.bch_decode(received, t)
            if errors <= t:
                assert not failed and np.array_equal(decoded, word), (t, errors)
            elif not failed:
                # A miscorrection must still land on a codeword within t bits
                value = int("".join(str(b) for b in decoded), 2)
                assert tables.gf2.poly_mod(value, tables.bch_generator(t)) == 0
                assert np.count_nonzero(decoded != received) <= t


def test_outer_round_trip():
    mode = tx.TxMode(bch_t=2, rate=tables.RATE_04)
    rng = np.random.default_rng(3)
    bits = rng.integers(0, 2, tx.ts_bits_per_codeword(mode.rate, mode.bch_t)).astype(np.uint8)
    code = tx.ldpc_code.LdpcCode(mode.rate)
    coded = tx.encode_codeword(bits, mode, code)
    info = code.depuncture(coded)[:code.info_bits]
    info[[5, 900]] ^= 1
    ts_bits, failures = outer.decode_codeword(info, mode.rate, mode.bch_t)
    assert not any(failures)
    assert np.array_equal(ts_bits, bits)


def test_packet_flags():
    flags = outer.packet_errors(tables.RATE_08, 1, [False, True, False],
                                [[False] * 8, [False] * 8, [False, True] + [False] * 6])
    # At t = 1 four packets fill one codeword
    assert list(flags[:12]) == [False] * 4 + [True] * 4 + [True, False, False, False]


def test_tdi_fill_model():
    m = 1
    offset = 3 * 3744
    data = np.arange(1, offset + 4 * 3744 + 1)
    interleaved = tx.TimeInterleaver(m).push(data.astype(complex)).real.astype(np.int64)
    mode_a = {"tdi_m": m, "qam": 2}
    mode_b = {"tdi_m": m, "qam": 4}
    model = tdi.TdiModel(mode_a)
    outputs = []
    for n, word in enumerate(interleaved[offset:]):
        frame = n // 3744
        out = model.push(int(word), mode_a if frame < 2 else mode_b)
        if out is not None:
            outputs.append(out)
    words = [o[0] for o in outputs]
    assert words == list(data[offset:offset + len(words)])
    assert len(words) == 4 * 3744 - tdi.delay(m)
    assert outputs[0][3] and not any(o[3] for o in outputs[1:])
    assert [j for j, o in enumerate(outputs) if o[1]] == list(range(0, len(outputs), 3744))
    assert outputs[3744][2] == mode_a and outputs[2 * 3744][2] == mode_b


def test_tdi_fills_at_new_depth():
    # Frames of M 1, 1, 2 (with a new constellation), 2 clamped from 0 to 1,
    # then a new carrier: a new fill at each frame start of another M or
    # carrier, and none at a change of constellation alone
    modes = [{"tdi_m": 1, "carrier": 0, "qam": 2}, {"tdi_m": 1, "carrier": 0, "qam": 4},
             {"tdi_m": 2, "carrier": 0, "qam": 1}, {"tdi_m": 0, "carrier": 0, "qam": 1},
             {"tdi_m": 1, "carrier": 1, "qam": 1}]
    items = [{"frame_start": 0, "mode": modes[0]}]
    for mode in modes:
        items += [{"frame_start": int(n == 0), "mode": mode} for n in range(3)]
    parts = tdi.split_at_depth(items, lambda item: item["mode"])
    assert [len(part) for part in parts] == [7, 3, 3, 3]
    assert [part[0]["mode"] for part in parts[1:]] == modes[2:]


def _frame_writes(ring, frame_num, length, lost_at=None, hdr_mode=0):
    for n in range(length):
        tag = {"hdr_start": n == 0, "hdr_mode": hdr_mode, "frame_num": frame_num,
               "lost": n == lost_at}
        ring.write((frame_num << 16) | n, tag)


def test_fring_records():
    ring = fring.FrameRing()
    frame = 4200
    for k in range(3):
        _frame_writes(ring, k, frame)
    # Frames 0 and 1 are announced once frame k+1 holds 945 samples
    assert ring.announcements == [(0, 4200, 0, 0, False, (0, 0)), (4200, 8400, 0, 1, False, (0, 0))]
    assert ring.read(4200) == 1 << 16 and ring.read(12288 + 5) == 5

    # Without releases frame 2 is stopped where the ring wraps onto frame 0,
    # and the refused header of frame 3 closes it as lost
    _frame_writes(ring, 3, frame)
    assert ring.overruns == [12288, 12600]
    assert ring.announcements[2:] == [(8400, 0, 0, 2, True, (0, 0))]
    assert ring.release() and ring.release() and ring.release() and not ring.release()

    # A gap after frame 7 announces frame 7 as lost
    _frame_writes(ring, 7, 1000)
    assert len(ring.announcements) == 3
    _frame_writes(ring, 9, 1000)
    assert ring.announcements[-1] == (0, 1000, 0, 7, True, (0, 0))


def test_fring_frame_mode_from_header():
    # Each frame keeps the mode tagged on its header symbol, and the tag on
    # body symbols is not looked at
    ring = fring.FrameRing()
    for k, frame_mode in enumerate([(0, 0x2401), (1, 0xA401), (0, 0x2401)]):
        for n in range(4200):
            tag = {"hdr_start": n == 0, "hdr_mode": 0, "frame_num": k, "lost": 0,
                   "two_iter": frame_mode[0] if n == 0 else 1 - frame_mode[0],
                   "mode": frame_mode[1] if n == 0 else 0x7FFF}
            ring.write(n, tag)
        ring.release()
    assert [a[5] for a in ring.announcements] == [(0, 0x2401), (1, 0xA401)]


def test_frontend_against_symbols():
    sender = tx.Transmitter(tx.TxMode(tdi_m=1))
    symbols = sender.symbols(1)[:3000]
    # One sample of lead-in puts the on-time outputs on symbol instants
    i, q = tx.quantize(np.concatenate([np.zeros(1), tx.shape(symbols)]))
    out = frontend.run(list(zip(i, q)), tx.rrc_table(), agc_target=800, agc_shift=12,
                       agc_freeze=True)
    assert len(out) == (len(i) + 1) // 2
    # Every second output is at the symbol instant, 34 symbols late: 32 in
    # the matched filter and the rest in the half-band prefilter
    y = np.array([a + 1j * b for a, b, _ in out])[0::2][534:2534]
    s = symbols[500:2500]
    gain = np.vdot(s, y) / np.vdot(s, s)
    error = np.mean(np.abs(y - gain * s) ** 2) / np.mean(np.abs(gain * s) ** 2)
    assert 10 * np.log10(error) < -40


def test_frontend_nco():
    # A quarter turn per sample: the table's half-step offset leaves a small
    # residue, worked by hand from the specification
    derotator = frontend.Derotator()
    outputs = [derotator.step(1000, 0, 1 << 22) for _ in range(4)]
    assert outputs == [(1000, -3), (-3, -1000), (-1000, 3), (3, 1000)]


def test_ldpc_fixed_decodes():
    code = ldpc_code.LdpcCode(2)
    rng = np.random.default_rng(4)
    for _ in range(2):
        info = rng.integers(0, 2, code.info_bits)
        word = code.encode(info)
        llr = ldpc.channel_llr(word, 6.0, rng)
        assert ((llr < 0) != (word == 1)).sum() > 50
        hard, converged, iterations = ldpc.decode(code, llr, 30, 1)
        assert converged and iterations < 10
        assert np.array_equal(hard[:code.info_bits], info)
        assert not code.syndrome(hard).any()


def test_ldpc_specified_corners():
    code = ldpc_code.LdpcCode(1)
    rng = np.random.default_rng(6)

    # Noise-free: converged at iteration 1 only with five zero punctured bits
    for attempt in range(20):
        info = rng.integers(0, 2, code.info_bits)
        full = code.encode_full(info)
        llr = 31 - 63 * code.encode(info).astype(np.int64)
        _, converged, iterations = ldpc.decode(code, llr, 10, 0)
        punctured_zero = not full[code.punctured].any()
        assert converged and iterations == (1 if punctured_zero else 2)

    # All-zero LLRs are never reported converged
    hard, converged, iterations = ldpc.decode(code, np.zeros(7488, dtype=int), 5, 0)
    assert not converged and iterations == 5

    # A limit of 0 is read as 1
    llr = ldpc.channel_llr(code.encode(info), 0.0, rng)
    _, converged, iterations = ldpc.decode(code, llr, 0, 1)
    assert iterations == 1 and not converged

    beats = ldpc.output_beats(code, hard)
    assert len(beats) == 143 and beats[-1][1] == 28


def test_eq_against_float():
    """Section 5.2: within 2^-7 of round(4,096 Y H* / (sqrt(3,780) (|H|^2 + N)))."""
    rng = np.random.default_rng(1)
    worst = 0.0
    compared = 0
    for _ in range(5000):
        h = (int(rng.integers(-2048, 2048)), int(rng.integers(-2048, 2048)))
        x = (rng.choice([-1, 1]) + 1j * rng.choice([-1, 1])) / np.sqrt(2)
        e_h = int(rng.integers(-2, 6))
        e_y = e_h + int(rng.integers(3, 9))
        h_value = (h[0] + 1j * h[1]) * 2.0 ** e_h
        y_value = np.sqrt(3780) * h_value * x * 2.0 ** -e_y
        if max(abs(y_value.real), abs(y_value.imag)) > 32767:
            continue
        y = (int(round(y_value.real)), int(round(y_value.imag)))
        n_m = int(rng.integers(0, 2000))
        re, im, _ = eq.equalize(y, h, n_m, e_y, e_h)
        ref = eq.float_equalize((y[0] + 1j * y[1]) * 2.0 ** e_y, h_value, n_m * 2.0 ** (2 * e_h))
        if 64 < abs(ref) < 8000:
            worst = max(worst, abs(re + 1j * im - ref) / abs(ref))
            compared += 1
    assert compared > 1000 and worst < 2 ** -7, (compared, worst)


def test_eq_csi_and_mer():
    assert eq.equalize((100, 0), (0, 0), 0, 0, 0) == (0, 0, 0)
    assert eq.equalize((100, 0), (1000, 0), 0, 0, 0)[2] == 15
    assert eq.equalize((100, 0), (16, 0), 1 << 12, 0, 0)[2] == 0
    # An error of 1/32 of the 4QAM level on every axis gives 30.1 dB
    symbols = [(2896 + 91, -2896 - 91)] * 3744
    assert abs(eq.mer_db_q8(symbols, 1) / 256 - 30.07) < 0.1
    assert eq.mer_db_q8(symbols, 3) is None
    assert xform.location_carrier(60 * 5 + 7) == 5 + 63 * 7


def test_eq_frame_mode_of_lost_and_failed_frames():
    """Section 6: a lost frame takes its own tag before the first decision
    since reset and with auto_mode low, and the last decided mode otherwise.
    A frame whose SI is not found takes the last decided mode, or its tag
    before any decision. Neither changes the active mode, and a lost frame
    breaks a run of a new M."""
    tag = (tables.QAM_16, tables.RATE_06, 2)
    other = (tables.QAM_64, tables.RATE_04, 720)
    decided = (tables.QAM_4, tables.RATE_08, 5)

    rule = eq.FrameMode(confirm=2)
    assert rule.lost(True, tag) == tag and rule.lost(True, other) == other
    assert rule.lost(False, tag) == tag and rule.active is None
    assert rule.decide(decided, True, tag) == decided
    assert rule.lost(True, other) == decided and rule.lost(False, other) == other
    assert rule.active == decided
    assert rule.decide(None, True, other) == decided

    # A failed SI before any decision
    rule = eq.FrameMode(confirm=2)
    assert rule.decide(None, True, tag) == tag

    # A run of a new M restarts after a lost frame
    rule = eq.FrameMode(confirm=2)
    rule.decide(decided, True, tag)
    changed = decided[:2] + (7,)
    assert rule.decide(changed, True, tag) == decided
    rule.lost(True, tag)
    assert rule.decide(changed, True, tag) == decided
    assert rule.decide(changed, True, tag) == changed


def _flat_channel(gain, rng_words=None):
    """H store of a flat channel of the given complex gain in ring LSB, and
    its exponent, as H_READ leaves them for CFR words near 2^10."""
    cfr_exp = int(np.ceil(np.log2(abs(gain) / 1024)))
    word = (int(round(gain.real / 2.0 ** cfr_exp)), int(round(gain.imag / 2.0 ** cfr_exp)))
    h, store_shift = eq.h_store([word] * 3780)
    return h, cfr_exp + store_shift


def _engine_words(values):
    """Spectrum in carrier order to engine words in output order, with the
    smallest block exponent that fits 16 bits."""
    exponent = int(np.ceil(np.log2(np.max(np.abs(np.concatenate([values.real, values.imag])))
                                   / 32767)))
    words = [None] * 3780
    for k, value in enumerate(values):
        words[int(xform.output_location(k))] = (int(round(value.real / 2.0 ** exponent)),
                                                int(round(value.imag / 2.0 ** exponent)))
    return words, exponent


def test_eq_rmw_slice():
    """A noiseless frame slices to its own SI and data symbols."""
    mode = tx.TxMode(tdi_m=1)
    sender = tx.Transmitter(mode, seed=2)
    sender.symbols(1)
    gain = 440 * np.exp(0.3j)
    spectrum = np.fft.fft(gain * sender.bodies[0])
    h, e_h = _flat_channel(gain)
    words, e_y = _engine_words(spectrum)
    perm = tables.permutation()
    out, exponent = eq.rmw_slice(words, e_y, h, e_h, 0, perm, mode.qam)
    assert exponent == -12
    carriers = np.fft.fft(sender.bodies[0]) / np.sqrt(3780)
    for location, (re, im) in enumerate(out):
        want = carriers[int(xform.location_carrier(location))] * 4096
        assert abs(re - want.real) < 2 and abs(im - want.imag) < 2, (location, re, im, want)


def test_eq_rmw_slice_cross_and_nr():
    """Noiseless 32QAM and 4QAM-NR frames slice to their own symbols."""
    for qam in (tables.QAM_32, tables.QAM_4NR):
        mode = tx.TxMode(tdi_m=1, qam=qam, rate=tables.RATE_08)
        sender = tx.Transmitter(mode, seed=3)
        sender.symbols(2)
        gain = 440 * np.exp(-0.7j)
        spectrum = np.fft.fft(gain * sender.bodies[0])
        h, e_h = _flat_channel(gain)
        words, e_y = _engine_words(spectrum)
        perm = tables.permutation()
        out, _ = eq.rmw_slice(words, e_y, h, e_h, 0, perm, qam)
        carriers = np.fft.fft(sender.bodies[0]) / np.sqrt(3780)
        for location, (re, im) in enumerate(out):
            want = carriers[int(xform.location_carrier(location))] * 4096
            assert abs(re - want.real) < 2 and abs(im - want.imag) < 2, (qam, location, re, im)


def test_eq_rmw_mul_h_exponent_limits():
    """The result exponent saturates at 31 and -32, and the words keep the
    value of the product where it fits."""
    rng = np.random.default_rng(8)
    h = [(int(a), int(b)) for a, b in rng.integers(-2048, 2048, (3780, 2))]
    words = [(int(a), int(b)) for a, b in rng.integers(-64, 64, (3780, 2))]
    for e_in, e_h, want_exp in ((25, 10, 31), (-30, -20, -32)):
        out, exponent = eq.rmw_mul_h(words, e_in, h, e_h)
        assert exponent == want_exp
        scale = 2.0 ** (exponent - e_in - e_h)
        for location in range(3780):
            k = int(xform.location_carrier(location))
            want = complex(*words[location]) * complex(*h[k]) / scale
            if max(abs(want.real), abs(want.imag)) < 32767:
                assert abs(complex(*out[location]) - want) < 1.5, (e_in, location)


def test_eq_rmw_mul_h():
    """Each word times H of its carrier, within one output LSB."""
    rng = np.random.default_rng(6)
    h = [(int(a), int(b)) for a, b in rng.integers(-2048, 2048, (3780, 2))]
    words = [(int(a), int(b)) for a, b in rng.integers(-32768, 32768, (3780, 2))]
    out, exponent = eq.rmw_mul_h(words, 3, h, -2)
    assert exponent == 3 - 2 + 12
    for location in range(3780):
        k = int(xform.location_carrier(location))
        want = complex(*words[location]) * complex(*h[k]) / 4096
        want = complex(np.clip(want.real, -32768, 32767), np.clip(want.imag, -32768, 32767))
        assert abs(complex(*out[location]) - want) < 1.5, location


def test_eq_rmw_mul_w_single_carrier():
    """A noiseless single-carrier body through the weight and the inverse
    transform gives its symbols back at 40 dB or better."""
    rng = np.random.default_rng(7)
    points = np.array([-3, -1, 1, 3]) / np.sqrt(10)
    symbols = rng.choice(points, 3780) + 1j * rng.choice(points, 3780)
    gain = 440 * np.exp(-1.1j)
    h, e_h = _flat_channel(gain)
    words, e_y = _engine_words(np.fft.fft(gain * symbols))
    out, exponent = eq.rmw_mul_w(words, e_y, h, e_h, 0)
    spectrum = np.array([complex(*out[int(xform.output_location(k))]) for k in range(3780)])
    recovered = np.fft.ifft(spectrum * 2.0 ** exponent) * np.sqrt(3780)
    mer = 10 * np.log10(np.mean(np.abs(symbols) ** 2) / np.mean(np.abs(recovered - symbols) ** 2))
    assert mer > 40, mer


def test_eq_sc_output_and_csi():
    """Single-carrier output words within one LSB of round(4,096 w 2^e /
    sqrt(3,780)) below saturation, and the frame CSI against log2 of the
    post-MMSE SNR, with its limits."""
    rng = np.random.default_rng(8)
    for e_t in (-9, -6, -3):
        for _ in range(200):
            word = tuple(int(v) for v in rng.integers(-32768, 32768, 2))
            re, im, csi = eq.sc_output(word, e_t, 5)
            want = np.array(word) * 2.0 ** e_t * 4096 / np.sqrt(3780)
            want = np.clip(want, -8192, 8191)
            assert csi == 5 and abs(re - want[0]) <= 1 and abs(im - want[1]) <= 1, (word, e_t)

    h, e_h = _flat_channel(440)
    h_re, h_im = h[0]
    power = h_re ** 2 + h_im ** 2
    for snr_db in (3.0, 12.0, 25.0, 40.0):
        noise = power / 10 ** (snr_db / 10)
        noise_var = int(round(noise * 4.0 ** e_h))
        n_m = eq.noise_mantissa(noise_var, e_h)
        want = int(np.floor(np.log2(power / n_m)))
        got = eq.sc_csi(h, e_h, noise_var)
        assert abs(got - want) <= 1, (snr_db, got, want)
    assert eq.sc_csi(h, e_h, 0) == 15
    assert eq.sc_csi([(0, 0)] * 3780, 0, 1000) == 0


def test_demap_round_trip():
    for qam in (tables.QAM_4, tables.QAM_16, tables.QAM_64):
        mode = tx.TxMode(qam=qam, rate=tables.RATE_08, tdi_m=1)
        sender = tx.Transmitter(mode, seed=qam)
        symbols = sender.data_symbols(1)
        coded = np.concatenate([tx.encode_codeword(
            tx.bytes_to_bits(sender.packets.reshape(-1))[i * 6016:(i + 1) * 6016], mode,
            sender.code(mode.rate)) for i in range(sender.codewords)])
        demapper = demap.Demapper()
        for n, symbol in enumerate(symbols):
            demapper.push(int(round(symbol.real * 4096)), int(round(symbol.imag * 4096)), 15,
                          n == 0, qam, mode.rate, 0)
        assert len(demapper.codewords) == {1: 1, 2: 2, 4: 3}[qam]
        rate, disc, llr = demapper.codewords[0]
        assert rate == mode.rate and disc == 1
        assert all(word[1] == 0 for word in demapper.codewords[1:])
        assert np.array_equal(np.array(llr) < 0, coded[:7488] == 1)
        assert min(abs(v) for v in llr) > 0


def test_demap_framing():
    demapper = demap.Demapper()
    for n in range(100):
        demapper.push(3000, -3000, 8, n == 0, tables.QAM_16, 1, 0)
    demapper.push(3000, -3000, 8, 0, tables.QAM_64, 1, 0)
    assert demapper.dropped == 1 and demapper.open[2]
    assert demap.llrs(-2896, 2896, 0, tables.QAM_4) == [0, 0]
    assert demap.llrs(8191, -8192, 15, tables.QAM_4) == [31, -31]
    # 1,295 x 15 / 512 rounds to 38 and saturates
    assert demap.llrs(1295, 0, 15, tables.QAM_16) == [31, -31, 0, -31]
    assert demap.llrs(100, 0, 15, tables.QAM_16) == [3, -31, 0, -31]
    assert demap.llrs(-3000, 200, 4, tables.QAM_64) == [-31, 7, -12, 3, -31, 17]


def test_chest_two_path():
    for hdr_mode in (0, 2):
        mode = tx.TxMode(hdr_mode=hdr_mode, tdi_m=1)
        symbols = tx.Transmitter(mode).symbols(2)
        rng = np.random.default_rng(1)
        received = channel.awgn(channel.multipath(symbols, "two_path", sps=1), 25.0, rng,
                                sps=1, symbol_power=1.0)
        scale = 300.0
        samples = np.round(received * scale)
        frame = tx.header_symbols(hdr_mode).size + 3780

        def ring(m):
            return int(samples[frame + m].real), int(samples[frame + m].imag)

        step = chest.ChannelEstimator().correlate(ring, hdr_mode, 1, 64, 2, 1)
        # Taps in 1/8 LSB per unit header component; no ghost at the PN period
        paths = channel.PROFILES["two_path"]
        total = sum(10 ** (p / 10) for _, p, _ in paths)
        assert [lag for lag, _, _ in step.taps] == [0, 23]
        for (lag, re, im), (_, power, phase) in zip(step.taps, paths):
            want = 8 * scale * 10 ** ((power - 10 * np.log10(total)) / 20) * np.exp(2j * np.pi * phase)
            assert abs(re + 1j * im - want) < 0.03 * abs(want)
        # Complex noise variance per sample is 10^-2.5 scale^2, about 285
        assert 200 < step.noise_var < 380


def _flat_ring(hdr_mode, scale=300.0, profile="awgn", snr_db=25.0, seed=1):
    mode = tx.TxMode(hdr_mode=hdr_mode, tdi_m=1)
    symbols = tx.Transmitter(mode).symbols(2)
    rng = np.random.default_rng(seed)
    received = channel.awgn(channel.multipath(symbols, profile, sps=1), snr_db, rng, sps=1,
                            symbol_power=1.0)
    samples = np.round(received * scale)
    frame = tx.header_symbols(hdr_mode).size + 3780

    def ring(m):
        return int(samples[frame + m].real), int(samples[frame + m].imag)
    return ring


def test_chest_noise_start():
    # PN595 has no noise window: the first step takes the start value from
    # the tap power, and so does every step until a window sets the flag
    estimator = chest.ChannelEstimator()
    step = estimator.correlate(_flat_ring(1), 1, 1, 56, 2, 0)
    power = sum(re * re + im * im for _, re, im in step.taps)
    assert step.noise_var == min(65535, max(1, power >> 12)) > 0
    assert estimator.noise_var == step.noise_var
    # An SNR of about 21 dB
    assert abs(estimator.snr / 256 - 21.1) < 0.5, estimator.snr / 256

    # A PN420 window sets the flag, and a later PN595 step keeps the estimate
    step = estimator.correlate(_flat_ring(0), 0, 2, 56, 2, 0)
    estimated = step.noise_var
    assert estimator.noise_estimated and 200 < estimated < 380
    assert estimator.correlate(_flat_ring(1, scale=150.0), 1, 3, 56, 2, 0).noise_var == estimated

    # A stop (low rx_enable) clears the flag, so the start value returns
    estimator.stop()
    step = estimator.correlate(_flat_ring(1, scale=150.0), 1, 4, 56, 2, 0)
    power = sum(re * re + im * im for _, re, im in step.taps)
    assert step.noise_var == max(1, power >> 12) != estimated

    # A step that finds no tap sends the null tap, whose power of zero gives 1
    assert chest.noise_start([(0, 0, 0)]) == 1
    assert chest.noise_start([(0, 32767, 32767)]) == 65535


def test_packetizer_flywheel():
    rng = np.random.default_rng(8)
    packets = tx.ts_packets(30, rng)
    sent = [bytes(p) for p in packets]
    stream = tx.bytes_to_bits(packets.reshape(-1)).copy()
    # One bad sync byte of a failed word is bridged at a flywheel of 2 and
    # leaves as 0x47, two in a row lose sync
    failed = np.zeros(stream.size, dtype=bool)
    for index in (4, 8, 9):
        stream[index * 1504] ^= 1
        failed[index * 1504:index * 1504 + 8] = True
    packetizer = outer.Packetizer(2)
    for bit, bad in zip(stream, failed):
        packetizer.push(int(bit), bool(bad))
    got = [data for data, _ in packetizer.packets]
    assert got[:4] == sent[:4]
    assert got[4] == sent[4]
    assert got[5:8] == sent[5:8] and got[8] == sent[8]
    assert packetizer.sync_lost == 1
    # Sync is found again and the rest leave in order
    resumed = sent.index(got[9])
    assert resumed > 9 and got[9:] == sent[resumed:resumed + len(got) - 9]

    # Nothing is held at the limit, and the search counts every packet from
    # the wrong sync byte to the new lock, false starts in the payload
    # notwithstanding
    assert packetizer.freed == 0
    assert packetizer.passed_over == packetizer.dropped == resumed - 9


def test_packetizer_confirm():
    rng = np.random.default_rng(9)
    packets = tx.ts_packets(24, rng)
    sent = [bytes(p) for p in packets]
    stream = tx.bytes_to_bits(packets.reshape(-1)).copy()
    # A wrong sync byte of decoded words in a codeword that converged loses
    # sync at the end of that codeword, of three packets here, and the
    # packets held since the byte are freed
    stream[6 * 1504] ^= 1
    packetizer = outer.Packetizer(3, confirm=3)
    for n, bit in enumerate(stream):
        packetizer.push(int(bit), False)
        if n % (3 * 1504) == 3 * 1504 - 1:
            packetizer.codeword_end(True)
    got = [data for data, _ in packetizer.packets]
    assert got[:6] == sent[:6] and packetizer.sync_lost == 1
    resumed = sent.index(got[6])
    assert resumed >= 9 and got[6:] == sent[resumed:resumed + len(got) - 6]

    # The three packets freed there are counted as dropped, and they are
    # exactly the packets missing before the new lock
    assert packetizer.dropped == 3 and resumed - 6 == packetizer.dropped

    # In a codeword that did not converge the same byte is bridged
    bridged = outer.Packetizer(3, confirm=3)
    for n, bit in enumerate(stream):
        bridged.push(int(bit), 6 * 1504 <= n < 9 * 1504, False)
        if n % (3 * 1504) == 3 * 1504 - 1:
            bridged.codeword_end(not 6 * 1504 <= n < 9 * 1504)
    got = [(data, flag) for data, flag in bridged.packets]
    assert bridged.sync_lost == 0 and bridged.dropped == 0
    assert [data for data, _ in got] == sent
    assert [flag for _, flag in got] == [0] * 6 + [1] * 3 + [0] * 15

    # One byte slipped in at a codeword boundary is bridged provisionally,
    # and the two wrong sync bytes after it reach the flywheel's limit
    # inside the codeword. The two packets held are freed and counted as
    # dropped, one for each packet of the new grid that the hunt passes.
    clean = tx.bytes_to_bits(packets.reshape(-1))
    cut = 9 * 1504
    slipped = np.concatenate([clean[:cut], tx.bytes_to_bits([0xB8]), clean[cut:]])
    limit = outer.Packetizer(3, confirm=3)
    for n, bit in enumerate(slipped):
        limit.push(int(bit), False)
        if n % (3 * 1504) == 3 * 1504 - 1:
            limit.codeword_end(True)
    got = [data for data, _ in limit.packets]
    resumed = sent.index(got[9])
    assert got[:9] == sent[:9] and limit.sync_lost == 1
    assert limit.dropped == 2 and resumed - 9 == limit.dropped

    # Nothing leaves from a stream shorter than the confirmation window
    short = outer.Packetizer(3, confirm=4)
    for bit in tx.bytes_to_bits(packets[:3].reshape(-1)):
        short.push(int(bit), False)
    assert short.packets == [] and len(short.held) == 3


def quiet_packets(count, planted=()):
    """Packets of zero payload, in which only the planted bytes (packet,
    byte) hold 0x47 besides the sync bytes, as a byte array."""
    packets = np.zeros((count, tx.TS_LEN), dtype=np.uint8)
    packets[:, 0] = outer.SYNC
    for packet, byte in planted:
        packets[packet, byte] = outer.SYNC
    return packets.reshape(-1)


def push_bytes(packetizer, data, failed=(), codeword_ends=(), restart_at=None):
    """Pushes a byte stream. failed lists the bytes that come from failed
    words, received with their last bit inverted, codeword_ends the bits
    after which a converged codeword ends and restart_at the bit before
    which a discontinuity falls."""
    data = np.array(data, dtype=np.uint8)
    data[list(failed)] ^= 0x01
    for n, bit in enumerate(tx.bytes_to_bits(data)):
        if n == restart_at:
            packetizer.restart()
        packetizer.push(int(bit), n // 8 in failed)
        if n + 1 in codeword_ends:
            packetizer.codeword_end(True)


def rounded_packets(bits):
    """The specification's count for a distance in bits, halves rounded up."""
    return (bits + outer.PACKET_BITS // 2) // outer.PACKET_BITS


def test_packetizer_search_count():
    P = tx.TS_LEN

    # Flywheel limit on a grid that does not move: the next sync byte ends
    # one packet after the mark, and the packet at the wrong byte is lost
    limit = outer.Packetizer(2)
    push_bytes(limit, quiet_packets(20), failed=(8 * P, 9 * P))
    assert limit.sync_lost == 1 and limit.freed == 0 and limit.passed_over == 1
    assert len(limit.packets) == 9 + 20 - 10

    # s bytes inserted ahead of packet 10 put the old grid positions 10 to
    # 12 in payload. The flywheel of three frees the two packets held and
    # loses sync at position 12, whose last bit is the mark. The search
    # counts 8s bits rounded, so the two counts give the packets lost,
    # 10 and 11, for s < 94 and one more from 94 on.
    for inserted in (1, 50, 93, 94, 120, 187):
        data = quiet_packets(24)
        data = np.concatenate([data[:10 * P], np.zeros(inserted, dtype=np.uint8), data[10 * P:]])
        slipped = outer.Packetizer(3)
        push_bytes(slipped, data)
        assert slipped.sync_lost == 1 and slipped.freed == 2
        assert slipped.passed_over == rounded_packets(8 * inserted)
        assert slipped.dropped == 2 + (inserted >= 94), inserted
        assert len(slipped.packets) == 10 + 24 - 12

    # b bytes lost at the end of packet 9: the mark at position 12 lies 188 - b
    # bytes ahead of the sync byte of packet 13, and packets 10 to 12 are
    # lost, so the count is one less when more than 94 were lost
    for removed in (1, 94, 95, 187):
        data = quiet_packets(24)
        data = np.concatenate([data[:10 * P - removed], data[10 * P:]])
        short = outer.Packetizer(3)
        push_bytes(short, data)
        assert short.sync_lost == 1 and short.freed == 2
        assert short.passed_over == rounded_packets(8 * (P - removed))
        assert short.dropped == 3 - (removed > 94), removed
        assert len(short.packets) == 10 + 24 - 13

    # A wrong sync byte of decoded words at packet 6, settled at the end of a
    # codeword in the middle of packet 7. Packets 6 and 7 are freed, the mark
    # is the end of the sync byte of packet 8, which locks with d = 0.
    data = quiet_packets(20)
    data[6 * P] ^= 0x01
    settle = (7 * P + P // 2) * 8
    cut = outer.Packetizer(3)
    push_bytes(cut, data, codeword_ends=(settle,))
    assert cut.sync_lost == 1 and cut.freed == 2 and cut.passed_over == 0
    assert len(cut.packets) == 6 + 20 - 8

    # The same with a false start in packet 7 after the settling point. It
    # waits over the sync byte of packet 8, so the lock moves to packet 9,
    # and the point in packet 8 is kept and given when the start is rejected.
    planted = quiet_packets(20, planted=((7, 150),))
    planted[6 * P] ^= 0x01
    false_start = outer.Packetizer(3)
    push_bytes(false_start, planted, codeword_ends=(settle,))
    assert false_start.sync_lost == 1 and false_start.freed == 2
    assert false_start.passed_over == rounded_packets(outer.PACKET_BITS) == 1
    assert len(false_start.packets) == 6 + 20 - 9

    # A false start after the mark whose points are kept and then forgotten
    # at a discontinuity, and points passed before a discontinuity, which
    # are not given either because no lock ends the search
    planted = quiet_packets(20, planted=((9, 20),))
    mark = 9 * P * 8 + 8
    forgotten = outer.Packetizer(2)
    push_bytes(forgotten, planted, failed=(8 * P, 9 * P), restart_at=mark + 1000)
    assert forgotten.sync_lost == 1 and forgotten.passed_over == 0
    rejected = outer.Packetizer(2)
    push_bytes(rejected, planted, failed=(8 * P, 9 * P))
    assert rejected.passed_over == rounded_packets(2 * outer.PACKET_BITS) == 2
    # The 200 zero bytes after that discontinuity keep the hunt going over
    # the next point, which is not counted because the search has ended
    data = quiet_packets(20)
    data = np.concatenate([data[:(mark + 904) // 8], np.zeros(200, dtype=np.uint8),
                           data[(mark + 904) // 8:]])
    given = outer.Packetizer(2)
    push_bytes(given, data, failed=(8 * P, 9 * P), restart_at=mark + 900)
    assert given.sync_lost == 1 and given.passed_over == 0 and given.discarded == 0

    # 40 bytes inserted ahead of packet 10 and a converged codeword that ends
    # 20 bytes into the packet at the old position 10. The packet freed holds
    # fewer bytes than were inserted, and packet 10 locks ahead of the mark,
    # so nothing is passed over and the one packet counted was never lost.
    data = quiet_packets(20)
    data = np.concatenate([data[:10 * P], np.zeros(40, dtype=np.uint8), data[10 * P:]])
    early = outer.Packetizer(3)
    push_bytes(early, data, codeword_ends=((10 * P + 20) * 8,))
    assert early.sync_lost == 1 and early.freed == 1 and early.passed_over == 0
    assert len(early.packets) == 20


def test_packetizer_search_end():
    P = tx.TS_LEN
    mark = 9 * P * 8 + 8

    # Nothing is counted while no lock follows the loss, though six points
    # have been reached
    data = np.concatenate([quiet_packets(10), np.zeros(5 * P, dtype=np.uint8)])
    unlocked = outer.Packetizer(2)
    push_bytes(unlocked, data, failed=(8 * P, 9 * P))
    assert unlocked.sync_lost == 1 and unlocked.search == 6 * outer.PACKET_BITS - 8
    assert unlocked.pending == 6 and unlocked.passed_over == 0

    # A discontinuity ends the search without a count, and the 200 zero
    # bytes after it would reach another point before the lock if it did not
    data = quiet_packets(20)
    data = np.concatenate([data[:(mark + 904) // 8], np.zeros(200, dtype=np.uint8),
                           data[(mark + 904) // 8:]])
    ended = outer.Packetizer(2)
    push_bytes(ended, data, failed=(8 * P, 9 * P), restart_at=mark + 900)
    assert ended.passed_over == 0 and len(ended.packets) > 9 and ended.search is None

    # The count of one search saturates at 255
    data = np.concatenate([quiet_packets(10), np.zeros(300 * P, dtype=np.uint8),
                           quiet_packets(4)])
    long_search = outer.Packetizer(2)
    push_bytes(long_search, data, failed=(8 * P, 9 * P))
    assert long_search.passed_over == 255 and long_search.search is None
    assert len(long_search.packets) == 9 + 4

    # The two packets freed at a loss at the end of a codeword are counted
    # at the next lock, and not at all when a discontinuity comes first.
    # With them the limit holds for the sum.
    data = quiet_packets(20)
    data[6 * P] ^= 0x01
    settle = (7 * P + P // 2) * 8
    locked = outer.Packetizer(3)
    push_bytes(locked, data, codeword_ends=(settle,))
    assert locked.freed == locked.dropped == 2
    cut = outer.Packetizer(3)
    push_bytes(cut, data, codeword_ends=(settle,), restart_at=settle + 8)
    assert cut.sync_lost == 1 and cut.freed == cut.dropped == 0
    data = np.concatenate([data[:8 * P], np.zeros(300 * P, dtype=np.uint8), data[8 * P:]])
    both = outer.Packetizer(3)
    push_bytes(both, data, codeword_ends=(settle,))
    assert both.freed == 2 and both.passed_over == 253 and both.dropped == 255


def test_xform_engine_fixed():
    rng = np.random.default_rng(1)
    words = rng.integers(-32768, 32768, (3780, 2))
    values = words[:, 0] + 1j * words[:, 1]
    out, exponent = xform.engine_job(words, 0)
    result = (out[:, 0] + 1j * out[:, 1]) * 2.0 ** exponent
    assert xform.sqnr_db(xform.forward_order(values), result) >= 50
    back, exponent_back = xform.engine_job(out, exponent, inverse=True)
    restored = (back[:, 0] + 1j * back[:, 1]) * 2.0 ** exponent_back
    assert xform.sqnr_db(3780 * values, restored) >= 50
    assert np.abs(out).max() < 23200 and np.abs(back).max() < 23200
    # Twiddle of zero is exactly one
    assert xform.twiddle(0) == (16384, 0)



def test_channel_carrier_steps():
    signal = np.ones(4000, dtype=complex)
    out = channel.carrier_steps(signal, [(1000, np.pi / 3, 0.0), (2000, 0.0, 100.0)])
    assert np.allclose(out[:1000], 1)
    assert np.allclose(np.angle(out[1000:2000]), np.pi / 3)
    turn = 2 * np.pi * 100.0 / channel.SAMPLE_RATE
    assert np.allclose(np.angle(out[2001] / out[2000]), turn)
    assert np.allclose(np.angle(out[3999] / out[2000]), 1999 * turn)


# ============================================================================
# Acquisition first path
# ============================================================================
FIRST_MODE = 0
FIRST_PEAK = 600


def _first_path_case(paths, cores=None, quiet=40):
    """Results (mag, above) and symbols of a forced PN420 run whose only
    results above threshold are the given {index: magnitude} ones. Each
    index of cores (every path by default) ends a clean copy of the PN core
    in the symbols, so its coherent check passes, and the rest is noise."""
    rng = np.random.default_rng(7)
    bits = [int(b) for b in rng.integers(0, 2, 420)]
    core, length, frame = acq.CORES[FIRST_MODE]
    total = max(paths) + 40
    noise = rng.integers(-300, 301, (total, 2))
    symbols = [(int(re), int(im)) for re, im in noise]
    for end in paths if cores is None else cores:
        for n in range(end - length + 1, end + 1):
            level = -600 if bits[core + n - (end - length + 1)] else 600
            symbols[n] = (level, level)
    results = [(quiet, False)] * total
    for index, mag in paths.items():
        results[index] = (mag, True)
    return results, symbols, bits


def test_acq_partial_peak_dropped():
    """A search peak at half the next frame's peak lets the partial peak one
    PN period early pass the 5/8 floor and the coherent check, and the
    window's own peak drops it, so P stays on the true peak."""
    _, length, frame = acq.CORES[FIRST_MODE]
    true_peak = FIRST_PEAK + frame
    partial = true_peak - length
    paths = {FIRST_PEAK: 1000, partial: 900, true_peak: 2000}
    results, symbols, bits = _first_path_case(paths)

    # The old rules alone would keep the partial peak
    assert acq.HDR_SPAN[FIRST_MODE] - 1 >= length + 3
    assert paths[partial] >= acq.path_floor(paths[FIRST_PEAK])
    assert acq.coherent_check(symbols, partial, bits, FIRST_MODE)[2]
    assert not acq.coherent_check(symbols, partial - 40, bits, FIRST_MODE)[2]
    assert 8 * paths[partial] < 5 * paths[true_peak]

    search, first = acq.search_peaks(results, symbols, bits, FIRST_MODE)
    assert (search, first) == (FIRST_PEAK, true_peak), (search, first)

    # Without the larger peak the partial one is kept
    results[true_peak] = (1400, True)
    assert 8 * paths[partial] >= 5 * 1400
    search, first = acq.search_peaks(results, symbols, bits, FIRST_MODE)
    assert (search, first) == (FIRST_PEAK, partial), (search, first)


def test_acq_drop_starts_new_candidate():
    """A result in the look-back span that drops the kept path is itself a
    candidate, also when it drops the path during its check. The search
    crosses 1,000 results before its peak, so the whole look-back span lies
    after the search."""
    _, length, frame = acq.CORES[FIRST_MODE]
    peak = FIRST_PEAK + 1000
    window = peak + frame
    early = window - 400
    later = window - 60
    paths = {FIRST_PEAK: 700, peak: 1000, early: 700, later: 1200, window: 1100}
    results, symbols, bits = _first_path_case(paths, cores=(early, later))
    assert acq.coherent_check(symbols, early, bits, FIRST_MODE)[2]
    assert 8 * paths[early] < 5 * paths[later]
    search, first = acq.search_peaks(results, symbols, bits, FIRST_MODE)
    assert (search, first) == (peak, later), (search, first)

    # Without the drop the early path is kept
    assert 8 * paths[early] >= 5 * paths[window]
    results[later] = (1000, True)
    search, first = acq.search_peaks(results, symbols, bits, FIRST_MODE)
    assert (search, first) == (peak, early), (search, first)

    # A drop at the fourth result from the candidate, inside its check
    del paths[later]
    paths[early + 3] = 1200
    results, symbols, bits = _first_path_case(paths, cores=(early, early + 3))
    search, first = acq.search_peaks(results, symbols, bits, FIRST_MODE)
    assert (search, first) == (peak, early + 3), (search, first)

    # A drop at the verdict by a candidate that fails its own check
    del paths[early + 3]
    results, symbols, bits = _first_path_case(paths, cores=(early,))
    results[early + 4] = (1200, True)
    assert acq.coherent_check(symbols, early, bits, FIRST_MODE)[2]
    assert not acq.coherent_check(symbols, early + 4, bits, FIRST_MODE)[2]
    search, first = acq.search_peaks(results, symbols, bits, FIRST_MODE)
    assert (search, first) == (peak, window), (search, first)


def test_acq_equal_echo_keeps_direct_path():
    """A 0 dB echo 302 symbols after the direct path holds the search peak.
    The echo in the first window is not above 8/5 of the direct path, so P
    moves to the direct path."""
    _, length, frame = acq.CORES[FIRST_MODE]
    echo = FIRST_PEAK + frame
    direct = echo - 302
    paths = {FIRST_PEAK: 1000, direct: 960, echo: 1010}
    results, symbols, bits = _first_path_case(paths)
    assert 8 * paths[direct] >= 5 * paths[echo]
    assert acq.coherent_check(symbols, direct, bits, FIRST_MODE)[2]
    search, first = acq.search_peaks(results, symbols, bits, FIRST_MODE)
    assert (search, first) == (FIRST_PEAK, direct), (search, first)


def _with_gains(results, steps):
    """Results with the AGC gain of each, unity until the first (index, gain)
    step and each step's gain from its index on."""
    gains = [acq.UNITY_GAIN] * len(results)
    for index, gain in steps:
        gains[index:] = [gain] * (len(results) - index)
    return [(mag, above, gain) for (mag, above), gain in zip(results, gains)]


def test_acq_floor_follows_falling_gain():
    """The search peak on the echo is taken at unity gain and the next header
    at 0x0A8, where both paths come in at about 0.43 of it. The direct path
    lies below 5/8 of the search peak and above the floor taken to the
    gain, so only the gain rule moves P to it."""
    _, length, frame = acq.CORES[FIRST_MODE]
    echo = FIRST_PEAK + frame
    direct = echo - 302
    gain = 0x0A8
    paths = {FIRST_PEAK: 1000, direct: 430, echo: 450}
    results, symbols, bits = _first_path_case(paths)
    assert acq.path_floor(1000, acq.UNITY_GAIN, gain) == 270
    assert acq.path_floor(1000) > paths[direct] >= acq.path_floor(1000, acq.UNITY_GAIN, gain)
    assert 8 * paths[direct] >= 5 * paths[echo]

    falling = _with_gains(results, [(FIRST_PEAK + 1000, gain)])
    search, first = acq.search_peaks(falling, symbols, bits, FIRST_MODE)
    assert (search, first) == (FIRST_PEAK, direct), (search, first)

    # At one gain throughout, as the floor was before, P stays on the echo
    search, first = acq.search_peaks(results, symbols, bits, FIRST_MODE)
    assert (search, first) == (FIRST_PEAK, echo), (search, first)
    steady = _with_gains(results, [(0, gain)])
    search, first = acq.search_peaks(steady, symbols, bits, FIRST_MODE)
    assert (search, first) == (FIRST_PEAK, echo), (search, first)


def test_acq_floor_follows_rising_gain():
    """The search peak is taken at unity gain and the next header at 0x140,
    where the floor rises to 977. A partial peak of 900 that passes the
    coherent check, and which the window's own peak of 1,400 does not drop,
    is a candidate against the unscaled floor only, so the gain rule keeps
    P on the window's peak."""
    _, length, frame = acq.CORES[FIRST_MODE]
    true_peak = FIRST_PEAK + frame
    partial = true_peak - length
    gain = 0x140
    paths = {FIRST_PEAK: 1000, partial: 900, true_peak: 1400}
    results, symbols, bits = _first_path_case(paths)
    assert acq.path_floor(1000, acq.UNITY_GAIN, gain) == 977
    assert acq.path_floor(1000) <= paths[partial] < acq.path_floor(1000, acq.UNITY_GAIN, gain)
    assert 8 * paths[partial] >= 5 * paths[true_peak]
    assert acq.coherent_check(symbols, partial, bits, FIRST_MODE)[2]

    rising = _with_gains(results, [(FIRST_PEAK + 1000, gain)])
    search, first = acq.search_peaks(rising, symbols, bits, FIRST_MODE)
    assert (search, first) == (FIRST_PEAK, true_peak), (search, first)

    # At one gain the partial peak is kept
    search, first = acq.search_peaks(results, symbols, bits, FIRST_MODE)
    assert (search, first) == (FIRST_PEAK, partial), (search, first)


def test_acq_floor_limits():
    """The floor rounds up, scales with the square of the gain ratio, and
    from 2^22 on admits no candidate."""
    assert acq.path_floor(1000) == 625
    assert acq.path_floor(1001) == 626
    assert acq.path_floor(1000, 0x200, 0x100) == 157
    assert acq.path_floor(1000, 0x080, 0x100) == 2500
    assert acq.path_floor(1 << 21, 0x010, 0xFFF) == acq.FLOOR_LIMIT
    assert acq.path_floor(1000, 0, 0x100) == acq.FLOOR_LIMIT

    # A result of the largest magnitude is no candidate against a floor at
    # the limit, and is one at unity gain
    _, length, frame = acq.CORES[FIRST_MODE]
    results, symbols, bits = _first_path_case({FIRST_PEAK: 1000})
    largest = (1 << 21) - 1
    for ref_gain, gain, candidate in ((0x010, 0xFFF, False), (0x100, 0x100, True)):
        path = acq.FirstPath(symbols, bits)
        path.step(FIRST_PEAK, largest, True, frame - 100, 1 << 21, FIRST_MODE, ref_gain, gain)
        assert bool(path.refine) == candidate, (ref_gain, gain, path.refine)


if __name__ == "__main__":
    failed = 0
    for name, func in sorted(globals().items()):
        if name.startswith("test_") and callable(func):
            try:
                func()
                print(f"PASS {name}")
            except AssertionError as error:
                failed += 1
                print(f"FAIL {name} {error!r}")
    sys.exit(1 if failed else 0)

#!/usr/bin/env python3
# ============================================================================
# test_unit_models.py : self-checks of the unit test references
# ============================================================================

import pathlib
import random
import re
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from dld_model import ctrl, demap, fring, ldpc, ldpc_code, outer, tables, tdi, tx  # noqa: E402


# ============================================================================
# Demapper
# ============================================================================
def nr_symbols(book, info, csi=15):
    level = round(4096 / 2 ** 0.5)
    symbols = []
    for byte in info:
        word = book[byte]
        for s in range(8):
            re_ = -level if (word >> (2 * s)) & 1 else level
            im = -level if (word >> (2 * s + 1)) & 1 else level
            symbols.append((re_, im, csi))
    return symbols


def test_nr_llrs_clean():
    rng = random.Random(1)
    book = [rng.getrandbits(16) for _ in range(256)]
    info = [rng.getrandbits(8) for _ in range(40)]
    symbols = nr_symbols(book, info)
    for g, byte in enumerate(info):
        out = demap.nr_llrs(symbols[8 * g:8 * g + 8], book)
        for b, value in enumerate(out):
            assert (value < 0) == bool((byte >> b) & 1), (g, b, value)
    # Zero CSI gives zero metrics, so every LLR is zero
    assert demap.nr_llrs([(2896, 2896, 0)] * 8, book) == [0] * 8


def test_nr_codeword_across_frame_start():
    rng = random.Random(2)
    book = [rng.getrandbits(16) for _ in range(256)]
    symbols = nr_symbols(book, [rng.getrandbits(8) for _ in range(936)])
    framer = demap.Framer(book)
    for n, (re_, im, csi) in enumerate(symbols):
        framer.push(re_, im, csi, tables.QAM_4NR, 0, frame_start=n in (0, 3744))
    assert framer.dropped == 0 and len(framer.complete) == 1
    assert len(framer.complete[0]["llr"]) == demap.CW_BITS and framer.complete[0]["disc"]

    # A frame start away from the midpoint drops the half codeword
    framer = demap.Framer(book)
    for n, (re_, im, csi) in enumerate(symbols[:3000]):
        framer.push(re_, im, csi, tables.QAM_4NR, 0, frame_start=n in (0, 2000))
    assert framer.dropped == 1 and not framer.complete


def test_nr_phase_switch():
    rng = random.Random(3)
    book = [rng.getrandbits(16) for _ in range(256)]
    symbols = nr_symbols(book, [rng.getrandbits(8) for _ in range(3 * 468)])
    framer = demap.Framer(book)
    for n, (re_, im, csi) in enumerate(symbols):
        if n == 3744:
            framer.switch_pending = True
        framer.push(re_, im, csi, tables.QAM_4NR, 2, frame_start=n % 3744 == 0)
    # Frame 1 starts at the midpoint of the first codeword, so the switch
    # drops that half and the next codeword starts there with disc
    assert framer.phase_switches == 1 and framer.dropped == 1
    assert len(framer.complete) == 1 and framer.complete[0]["disc"]
    assert not framer.switch_pending


def test_demapper_follows_framer():
    rng = random.Random(4)
    demapper = demap.Demapper()
    framer = demap.Framer()
    for n in range(8000):
        qam = tables.QAM_16 if n < 5000 else tables.QAM_64
        args = (rng.randrange(-8192, 8192), rng.randrange(-8192, 8192), rng.randrange(16))
        demapper.push(*args, n % 3744 == 0, qam, 1, n == 6000)
        framer.push(*args, qam, 1, n % 3744 == 0, n == 6000)
    assert demapper.dropped == framer.dropped == 3
    assert demapper.codewords == [(w["rate"], int(w["disc"]), w["llr"]) for w in framer.complete]


# ============================================================================
# LDPC decoder
# ============================================================================
def test_ldpc_stop_after():
    code = ldpc_code.LdpcCode(2)
    rng = np.random.default_rng(5)
    info = rng.integers(0, 2, code.info_bits).astype(np.uint8)
    llr = ldpc.channel(code.encode(info), 1.5, rng)
    full = ldpc.decode_traced(code, llr, 20, 1)
    assert full.iters > 2
    stopped = ldpc.decode_traced(code, llr, 20, 1, stop_after=lambda k: k >= 2)
    assert stopped.iters == 2 and not stopped.converged
    assert len(stopped.trace) == 2 and stopped.trace == full.trace[:2]
    hard, converged, iters = ldpc.decode(code, llr, 20, 1)
    assert np.array_equal(hard, full.hard) and (converged, iters) == (full.converged, full.iters)
    if full.converged:
        assert full.trace[-1] == (False, False, False)
        assert np.array_equal(full.bits, info)


def test_ldpc_realtime_stop():
    # Decisions every 1,000 cycles from cycle 1,500, the word taken at 100
    decisions = [1_500 + 1_000 * k for k in range(40)]
    code = ldpc_code.LdpcCode(2)
    rng = np.random.default_rng(6)
    llr = ldpc.channel(code.encode(rng.integers(0, 2, code.info_bits).astype(np.uint8)),
                       -1.0, rng)
    cases = [(0, 3_000, 3), (0, None, 40), (4, 1_000, 4), (4, 20_000, 20), (2, 1_000, 2)]
    for budget, complete, iters in cases:
        rule = ldpc.realtime_stop(budget, 100, decisions, complete)
        assert [k for k in range(1, 41) if rule(k)][:1] in ([iters], [])
        assert ldpc.decode_traced(code, llr, 40, 1, stop_after=rule).iters == iters
    # More than the budget, so a decision exactly at the budget does not stop
    rule = ldpc.realtime_stop(1, 476, decisions, 0)
    assert not rule(1) and rule(2)


def test_ldpc_crafted_word():
    # The seed of the unit test later_layer_flip
    found = list(ldpc.search([140], offsets=(1,)))
    assert found == [(0, 140, -2.5, 1, 13, 15, (False, True, False))], found


# ============================================================================
# Outer decoder
# ============================================================================
def test_generator_check_is_remainder():
    gf = outer.Field(outer.FIELD_POLY)
    rng = random.Random(6)
    for t in (1, 2):
        g = outer.generator(gf, t)
        for _ in range(20):
            word = [rng.randrange(2) for _ in range(outer.N)]
            assert outer.generator_remainder(word, g, t) == outer.pmod(outer.bits_to_poly(word), g)


def test_specified_decoder_agrees_with_bounded():
    gf = outer.Field(outer.FIELD_POLY)
    rng = random.Random(7)
    for t in (1, 2):
        g = outer.generator(gf, t)
        bounded = outer.BoundedDecoder(g, t)
        for errors in range(t + 3):
            for _ in range(4):
                msg = [rng.randrange(2) for _ in range(outer.k_of(t))]
                word = outer.inject_errors(rng, outer.encode(msg, g, t), errors)
                out, ok, roots = outer.chien_decode(gf, word, t)
                ref, ref_ok, ref_count = bounded.decode(word)
                assert ok == ref_ok, (t, errors)
                if ok:
                    assert out == ref and roots == ref_count
                if errors <= t:
                    assert ok and out[:len(msg)] == msg


def test_t2_on_t1_code_fails():
    # A clean t = 1 word read with t = 2 and the degree-10 generator fails
    rng = np.random.default_rng(8)
    word = tx.bch_encode(rng.integers(0, 2, tables.bch_k(1)), 1)
    assert not outer.bch_decode(word, 1)[1]
    assert outer.bch_decode(word, 2, gen=tables.bch_generator(1))[1]


def test_packet_flag_after_sync_miss():
    # An unconfirmed packet is followed by a wrong sync byte whose first bit
    # failed. The next packet starts four bits later, so none of its own bits
    # failed and its flag is clear.
    rng = random.Random(9)

    def byte_bits(value):
        return [(value >> (7 - i)) & 1 for i in range(8)]

    bits = byte_bits(outer.SYNC) + [rng.randrange(2) for _ in range(187 * 8)]
    miss = len(bits)
    bits += byte_bits(0x04) + [0, 1, 1, 1]
    bits += [rng.randrange(2) for _ in range(187 * 8)] + byte_bits(outer.SYNC) + [0] * 8
    failed = [n == miss for n in range(len(bits))]
    packetizer = outer.Packetizer(3, confirm=2)
    for bit, flag in zip(bits, failed):
        packetizer.push(bit, flag)
    assert len(packetizer.packets) == 1
    packet, flag = packetizer.packets[0]
    assert packet[0] == outer.SYNC and flag == 0


def test_rx_model_counts():
    gf = outer.Field(outer.FIELD_POLY)
    rng = random.Random(10)
    t, rate, poly, seed = 2, 1, 0x006000, 0x4A80
    g = outer.generator(gf, t)
    packets = outer.make_packets(rng, 30)
    words = outer.build_codewords(outer.ts_bitstream(packets), rate, t, g, poly, seed, 3)
    model = outer.RxModel(gf, g, t, poly, seed, 3)
    errors = [[0, 1, 2, 3, 0, 0], [0] * 6, [0] * 6]
    for c, codeword in enumerate(words):
        model.codeword([outer.inject_errors(rng, w, e) for w, e in zip(codeword, errors[c])])
    assert model.bch_corrected == 2 and model.bch_fail in (0, 1)
    good = [data for data, flag in model.packets if not flag]
    assert good and all(data in packets for data in good)


# ============================================================================
# Frame ring
# ============================================================================
def test_ring_handshake():
    # Frame k is offered once frame k+1 holds 945 samples
    ring = fring.RingModel()
    for n in range(4200 + 944):
        ring.write(n, n in (0, 4200), 0, int(n >= 4200), False)
    assert ring.pending() is None
    ring.write(0, False, 0, 1, False)
    assert ring.pending() == (0, 4200, 0, 0, 0, (0, 0))
    ring.announce_taken()
    assert ring.pending() is None
    ring.release()
    assert [record.num for record in ring.records] == [1]


def test_ring_refused_header_closes_stopped_frame():
    ring = fring.FrameRing()
    for frame in range(3):
        for n in range(4200):
            ring.write(n, {"hdr_start": n == 0, "hdr_mode": 0, "frame_num": frame, "lost": 0})
    # Frame 2 stops where the ring meets frame 0. The refused header of
    # frame 3 closes it, with the write address as its end.
    ring.write(0, {"hdr_start": 1, "hdr_mode": 0, "frame_num": 3, "lost": 0})
    assert ring.overruns == [12288, 12600]
    assert ring.announcements[-1] == (8400, 0, 0, 2, True, (0, 0))
    assert ring.ram[4200] == 0 and ring.ram[12287] == 12287 - 8400


# ============================================================================
# Time deinterleaver
# ============================================================================
def test_interleaver_pair():
    for m, branches in ((1, 52), (3, 8)):
        inter = tdi.Interleaver(m, -1, branches)
        deint = tdi.Deinterleaver(m, branches)
        out = []
        count = tdi.delay(m, branches) + 500
        for n in range(count):
            out += deint.push(inter.push(n))
        assert out == list(range(count - tdi.delay(m, branches))), (m, branches)


def test_tdi_model_tags():
    mode = {"tdi_m": 1, "qam": 2}
    model = tdi.TdiModel(mode)
    outputs = [model.push(n, mode) for n in range(tdi.delay(1) + 3744)]
    outputs = [o for o in outputs if o is not None]
    assert len(outputs) == 3744 and outputs[0][3] and outputs[0][1]
    assert not any(o[1] or o[3] for o in outputs[1:])


# ============================================================================
# Register map
# ============================================================================
def spec_register_map():
    """(offset, reset) of each register row of the register map table."""
    text = (ROOT / "doc" / "registers.rst").read_text()
    table = text.split("Register map", 1)[1].split("The STATUS reset value", 1)[0]
    rows = {}
    for match in re.finditer(r"^(0x[0-9A-F]{3})\s+(\w+)\s+(\w+)\s+(0x[0-9A-F]{8})", table, re.M):
        rows[match.group(2)] = (int(match.group(1), 16), int(match.group(4), 16))
    return rows


def test_register_map_matches_spec():
    rows = spec_register_map()
    assert len(rows) >= 28, f"{len(rows)} rows read from the register map"
    for name, (offset, _, _, reset) in ctrl.RW.items():
        assert rows[name] == (offset, reset), name
    for name in ("ID", "BUILD", "MODE_ACTIVE", "STATUS", "IRQ_STATUS", "RX_MODE", "SNR",
                 "NOISE", "MER", "AGC_GAIN", "CARRIER_FREQ", "LDPC_ITER", "LDPC_ITER_ACC"):
        assert rows[name][0] == getattr(ctrl, name), name
    assert rows["ID"][1] == ctrl.ID_VALUE


def test_snr_formula():
    # One tap of 800 in 1/8 LSB and a noise variance of 100: 10 log10(20,000 / 100)
    # is 23.0 dB, and the linear mantissas give 0x170E
    assert ctrl.log2_q8(640000) == 19 * 256 + 56 and ctrl.log2_q8(100) == 6 * 256 + 144
    assert ctrl.snr_db_q8([(0, 800, 0)], 100) == 0x170E
    two_taps = (20 * 256 + 56 - 1280 - 1680) * 771 // 256
    assert ctrl.snr_db_q8([(0, 800, 0), (7, 0, -800)], 100) == two_taps
    assert ctrl.snr_db_q8([], 100) == 0 and ctrl.snr_db_q8([(0, 1, 1)], 0) == 65535
    assert ctrl.snr_db_q8([(0, 1, 0)], 65535) == 0


def test_reset_configuration():
    regs = {name: reset for name, (_, _, _, reset) in ctrl.RW.items()}
    cfg = ctrl.expected_cfg(regs, regs["MODE"], small=False)
    assert cfg["rx_enable"] == 0 and cfg["auto_mode"] == 1 and cfg["two_iter"] == 0
    assert (cfg["qam"], cfg["rate"], cfg["tdi_m"]) == (tables.QAM_16, tables.RATE_06, 240)
    assert (cfg["search_thresh"], cfg["rrc_taps"], cfg["bch_t"]) == (0x4000, 129, 1)
    assert (cfg["agc_shift"], cfg["medium_avg_frames"]) == (14, 1)
    assert (cfg["thresh_factor"], cfg["track_enable"]) == (56, 0)
    assert (cfg["max_iters"], cfg["offset"], cfg["rt_abort"]) == (15, 1, 1)
    assert cfg["rt_budget"] == 104
    packed = 0
    for name, width in ctrl.CFG_FIELDS:
        packed = (packed << width) | cfg[name]
    assert ctrl.decode_cfg(packed) == cfg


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

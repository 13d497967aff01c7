#!/usr/bin/env python3
# ============================================================================
# test_tables.py : self-checks of the team-made tables and codes
# ============================================================================

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from dld_model import ldpc_code, tables  # noqa: E402


def test_headers():
    for mode, length in ((0, 420), (1, 595), (2, 945)):
        bits = tables.header_bits(mode)
        pre, degree, post = tables.HEADERS[mode]
        period = (1 << degree) - 1
        assert bits.size == length
        assert np.array_equal(bits[:pre], bits[period:period + pre])
        assert np.array_equal(bits[pre + period:], bits[pre:pre + post])

        # m-sequence: two-level cyclic autocorrelation
        core = 1 - 2.0 * tables.pn_core(degree)
        corr = np.array([np.dot(core, np.roll(core, k)) for k in range(period)])
        assert corr[0] == period and np.all(corr[1:] == -1)

        words = tables.header_table()[mode * 64:mode * 64 + 64]
        back = [(int(words[i // 32]) >> (i % 32)) & 1 for i in range(length)]
        assert np.array_equal(back, bits)


def test_permutation():
    perm = tables.permutation()
    assert sorted(perm) == list(range(3780))
    image = tables.permutation_table()
    assert image.shape == (4, 1024) and int(image[3, 3780 - 3072 - 1]) == perm[-1]


def test_si_and_nr():
    assert tables.si_distance() >= 28
    patterns = tables.si_patterns()
    words = tables.si_table()
    for p in (0, 17, 63):
        value = sum(int(words[4 * p + i]) << (32 * i) for i in range(3))
        assert [(value >> i) & 1 for i in range(72)] == list(patterns[p])
    assert words[256 + tables.mode_pattern(2, 1, 240)] == (2 | 1 << 4 | 240 << 16 | 1 << 31)
    assert len(set(tables.nr_codebook().tolist())) == 256
    assert tables.nr_distance() >= 4


def test_bch():
    for t in (1, 2):
        gen = tables.bch_generator(t)
        assert gen.bit_length() - 1 == 10 * t
        # x^1023 + 1 is a multiple of the generator
        full = (1 << 1023) | 1
        assert tables.gf2.poly_mod(full, gen) == 0
    assert tables.gf2.is_primitive(tables.field_polynomial())
    poly, seed = tables.scrambler()
    assert tables.gf2.is_primitive(poly) and 0 < seed < 1 << 15


def test_ldpc_codes():
    rng = np.random.default_rng(5)
    for code in ldpc_code.standard_codes(dense_08=False) + [ldpc_code.LdpcCode(2, dense=True)]:
        assert code.circulants <= 440
        assert max(len(row) for row in code.layers) <= 40
        info = rng.integers(0, 2, code.info_bits)
        full = code.encode_full(info)
        assert not code.syndrome(full).any()
        assert np.array_equal(full[:code.info_bits], info)
        h = code.parity_check_matrix().astype(np.int64)
        assert not (h @ full % 2).any()
        assert code.encode(info).size == 7488
        assert ldpc_code.LdpcCode.parse_entries(code.table_entries()) == code.layers
    dense = ldpc_code.LdpcCode(2, dense=True)
    assert dense.circulants == 440 and all(len(row) == 40 for row in dense.layers)


def test_ldpc_decodes():
    code = ldpc_code.LdpcCode(1)
    rng = np.random.default_rng(9)
    info = rng.integers(0, 2, code.info_bits)
    symbols = 1 - 2.0 * code.encode(info)
    sigma = 10 ** (-4.0 / 20)
    llr = 2 * (symbols + sigma * rng.standard_normal(symbols.size)) / sigma**2
    hard, converged, _ = ldpc_code.decode_minsum(code, llr, 30)
    assert converged and np.array_equal(hard[:code.info_bits], info)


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

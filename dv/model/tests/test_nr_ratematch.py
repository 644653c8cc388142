import random

import numpy as np
import pytest
from py3gpp import nrRateMatchPolar, nrRateRecoverPolar

from fslmodel import nr, ratematch
from fslmodel.encoder import encode_steps
from fslmodel.nr import construct
from fslmodel.scramble import gold, pdcch_c_init

REPETITION_CASES = [("DCI", 40, 512), ("DCI", 100, 600), ("DCI", 140, 1728),
                    ("BCH", 32, 864), ("DCI", 12, 1024), ("DCI", 60, 2000)]

ROUND_TRIP_CASES = [
    ("DCI", 12, 36), ("DCI", 20, 108), ("DCI", 39, 108), ("DCI", 57, 216),
    ("DCI", 99, 432), ("DCI", 140, 164), ("DCI", 140, 200), ("DCI", 40, 8192),
    ("BCH", 32, 864), ("BCH", 32, 100),
    ("UCI", 12, 40), ("UCI", 15, 300), ("UCI", 19, 8192), ("UCI", 20, 100),
    ("UCI", 20, 90), ("UCI", 64, 1024), ("UCI", 100, 700), ("UCI", 189, 200),
    ("UCI", 150, 8192), ("UCI", 30, 8128), ("UCI", 30, 8129),
]


def test_repetition_rate_match_matches_py3gpp():
    rng = random.Random(21)
    for mode, A, E in REPETITION_CASES:
        code = construct(mode, A, E)
        assert code.rate == nr.RATE_REPETITION and not code.interleave_coded
        x = [rng.randint(0, 1) for _ in range(code.N)]
        expected = nrRateMatchPolar(np.array(x), code.K, E).tolist()
        assert ratematch.rate_match(code, x) == expected


def test_repetition_recovery_matches_py3gpp():
    rng = random.Random(22)
    for mode, A, E in REPETITION_CASES:
        code = construct(mode, A, E)
        # at most four copies of a 6-bit LLR, so no saturation
        assert E <= 4 * code.N
        llr = [rng.randint(-31, 31) for _ in range(E)]
        expected = nrRateRecoverPolar(np.array(llr, dtype=float), code.K, code.N,
                                      discardRepetition=False)
        assert ratematch.rate_recover(code, llr) == [int(v) for v in expected]


def test_triangle_interleaver_small():
    assert ratematch.triangle_size(5) == 3
    assert ratematch.coded_interleaver_pattern(5) == (0, 3, 1, 4, 2)
    assert ratematch.coded_interleaver_pattern(6) == (0, 3, 5, 1, 4, 2)
    assert ratematch.coded_interleaver_pattern(1) == (0,)


@pytest.mark.parametrize("E", [3, 10, 11, 12, 8127, 8128, 8129, 8192])
def test_triangle_interleaver_is_a_permutation(E):
    pattern = ratematch.coded_interleaver_pattern(E)
    assert sorted(pattern) == list(range(E))
    T = ratematch.triangle_size(E)
    assert T * (T + 1) // 2 >= E > (T - 1) * T // 2
    e = list(range(E))
    assert ratematch.coded_deinterleave(ratematch.coded_interleave(e)) == e


def test_triangle_first_column():
    E = 8192
    T = ratematch.triangle_size(E)
    assert T == 128
    pattern = ratematch.coded_interleaver_pattern(E)
    # column 0 holds the first element of every row that starts below E
    starts = [sum(T - i for i in range(r)) for r in range(T)]
    starts = [s for s in starts if s < E]
    assert len(starts) < T
    assert list(pattern[:len(starts)]) == starts
    assert pattern[len(starts)] == 1


def test_bit_selection_kinds():
    y = list(range(64))
    assert ratematch.select_bits(y, 70, nr.RATE_REPETITION) == y + y[:6]
    assert ratematch.select_bits(y, 50, nr.RATE_PUNCTURING) == y[14:]
    assert ratematch.select_bits(y, 50, nr.RATE_SHORTENING) == y[:50]


def test_repetition_saturates_in_index_order():
    code = construct("DCI", 12, 3100)
    N = code.N
    assert code.rate == nr.RATE_REPETITION and 6 * N <= code.E
    llr = [0] * code.E
    # position 0 of y: +31 five times then -31, so 127 - 31 where a wide sum gives 124
    for copy, value in enumerate([31, 31, 31, 31, 31, -31]):
        llr[copy * N] = value
    # position 1 of y: -32 five times
    for copy in range(5):
        llr[copy * N + 1] = -32
    channel = ratematch.rate_recover(code, llr)
    y = [channel[j] for j in code.subblock]
    assert y[0] == 127 - 31
    assert y[1] == -127


def test_punctured_and_shortened_values():
    code = construct("UCI", 20, 100)
    assert code.rate == nr.RATE_PUNCTURING
    channel = ratematch.rate_recover(code, [5] * code.E)
    for n in range(code.N - code.E):
        assert channel[code.subblock[n]] == 0
    code = construct("DCI", 140, 200)
    assert code.rate == nr.RATE_SHORTENING
    channel = ratematch.rate_recover(code, [-5] * code.E)
    for n in range(code.E, code.N):
        assert channel[code.subblock[n]] == 127


def test_input_range_checked():
    code = construct("DCI", 40, 200)
    with pytest.raises(ValueError):
        ratematch.rate_recover(code, [32] + [0] * 199)
    with pytest.raises(ValueError):
        ratematch.rate_recover(code, [-33] + [0] * 199)
    with pytest.raises(ValueError):
        ratematch.rate_recover(code, [0] * 199)


def test_descrambled_minus_32_is_kept():
    code = construct("DCI", 40, 512)
    c_init = pdcch_c_init(0x1111, 5)
    sequence = gold(c_init, 512)
    first_flip = sequence.index(1)
    llr = [0] * 512
    llr[first_flip] = -32
    channel = ratematch.rate_recover(code, llr, c_init=c_init)
    y = [channel[j] for j in code.subblock]
    assert y[first_flip] == 32


@pytest.mark.parametrize("case", ROUND_TRIP_CASES)
def test_noiseless_round_trip(case):
    mode, A, E = case
    code = construct(mode, A, E)
    rng = random.Random(f"{mode}-{A}-{E}")
    a = [rng.randint(0, 1) for _ in range(A)]
    rnti = rng.randrange(1 << 16) if mode == "DCI" else None
    steps = encode_steps(code, a, rnti)
    bits = steps["bits"]
    assert len(bits) == E
    c_init = pdcch_c_init(rng.randrange(1 << 16), rng.randrange(1 << 16)) if mode == "DCI" else None
    sent = bits
    if c_init is not None:
        sent = [b ^ s for b, s in zip(bits, gold(c_init, E))]
    llr = [rng.randint(1, 31) if b == 0 else -rng.randint(1, 32) for b in sent]
    channel = ratematch.rate_recover(code, llr, c_init=c_init)
    assert len(channel) == code.N
    punctured = set(code.subblock[:code.N - E]) if code.rate == nr.RATE_PUNCTURING else set()
    shortened = set(code.subblock[E:]) if code.rate == nr.RATE_SHORTENING else set()
    for i, value in enumerate(channel):
        assert -127 <= value <= 127
        if i in punctured:
            assert value == 0
        elif i in shortened:
            assert value == 127 and steps["x"][i] == 0
        else:
            assert value != 0 and (value < 0) == (steps["x"][i] == 1), i

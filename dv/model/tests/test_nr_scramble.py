import random

import pytest
from py3gpp import nrPRBS

from fslmodel import scramble


@pytest.mark.parametrize("c_init", [0, 1, 0x1234_5678 & 0x7FFFFFFF, 0x7FFFFFFF, 65535 * 65536 + 1000])
def test_gold_matches_py3gpp(c_init):
    c_init %= 1 << 31
    expected = [int(v) for v in nrPRBS(c_init, 3000)]
    assert scramble.gold(c_init, 3000) == expected
    assert scramble.gold_direct(c_init, 3000) == expected


def test_gold_offset():
    full = scramble.gold(0x2AAA_5555, 1200)
    assert scramble.gold(0x2AAA_5555, 200, offset=1000) == full[1000:]
    assert scramble.gold(0x2AAA_5555, 100, offset=432) == full[432:532]


def test_advance_matrix():
    rng = random.Random(9)
    for steps in (1, 31, 1600):
        columns = scramble.advance_matrix(steps)
        for _ in range(5):
            state = rng.randrange(1 << 31)
            assert scramble.apply_matrix(columns, state) == scramble.advance(state, steps, scramble.X2_TAPS)
    assert scramble.X1_AFTER_NC == scramble.advance(1, 1600, scramble.X1_TAPS)


def test_pdcch_c_init():
    assert scramble.pdcch_c_init(0, 0) == 0
    assert scramble.pdcch_c_init(0, 500) == 500
    assert scramble.pdcch_c_init(0x1234, 0x0056) == 0x1234_0056
    assert scramble.pdcch_c_init(0xFFFF, 0xFFFF) == 0x7FFF_FFFF
    assert scramble.pdcch_c_init(0x8000, 7) == 7
    with pytest.raises(ValueError):
        scramble.pdcch_c_init(1 << 16, 0)


def test_descramble_flips_where_sequence_is_one():
    rng = random.Random(4)
    llr = [rng.randint(-32, 31) for _ in range(500)]
    c_init = scramble.pdcch_c_init(0x4601, 321)
    sequence = scramble.gold(c_init, 500)
    out = scramble.descramble(llr, c_init)
    assert any(sequence) and not all(sequence)
    for v, s, o in zip(llr, sequence, out):
        assert o == (-v if s else v)
    assert scramble.descramble(out, c_init) == llr


def test_scramble_bits_then_descramble_llrs():
    rng = random.Random(8)
    bits = [rng.randint(0, 1) for _ in range(432)]
    c_init = scramble.pdcch_c_init(0xBEEF, 17)
    sent = scramble.scramble_bits(bits, c_init)
    llr = [10 if b == 0 else -10 for b in sent]
    recovered = scramble.descramble(llr, c_init)
    assert [0 if v > 0 else 1 for v in recovered] == bits

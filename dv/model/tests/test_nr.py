import math
import random

import numpy as np
import pytest
from py3gpp.helper import generate_5g_ranking

from fslmodel import crc as crcmod
from fslmodel import nr
from fslmodel.nr import ConstructionError, Leaf, Mode, construct, construct_raw

# spread of (mode, A, E) covering repetition, puncturing and shortening
SPREAD = [
    ("DCI", 12, 36), ("DCI", 12, 54), ("DCI", 20, 108), ("DCI", 39, 108),
    ("DCI", 40, 216), ("DCI", 57, 216), ("DCI", 64, 432), ("DCI", 99, 432),
    ("DCI", 120, 864), ("DCI", 140, 164), ("DCI", 140, 1728), ("DCI", 25, 8192),
    ("BCH", 32, 864), ("BCH", 32, 56), ("BCH", 32, 200),
    ("UCI", 12, 24), ("UCI", 12, 200), ("UCI", 15, 300), ("UCI", 19, 1000),
    ("UCI", 19, 8192), ("UCI", 20, 40), ("UCI", 30, 80), ("UCI", 64, 1024),
    ("UCI", 100, 1100), ("UCI", 150, 400), ("UCI", 189, 200), ("UCI", 189, 8192),
    ("UCI", 60, 180), ("UCI", 90, 520),
]


def spread_codes():
    return [construct(mode, A, E) for mode, A, E in SPREAD]


def test_reliability_sequence_is_a_permutation():
    assert sorted(nr.Q_MAX) == list(range(1024))
    assert nr.Q_MAX[:16] == [0, 1, 2, 4, 8, 16, 32, 3, 5, 64, 9, 6, 17, 10, 18, 128]
    assert nr.Q_MAX[-4:] == [1019, 1021, 1022, 1023]
    for rank, index in enumerate(nr.Q_MAX):
        assert nr.RELIABILITY[index] == rank


def test_input_interleaver_pattern():
    assert sorted(nr.PI_MAX) == list(range(164))
    assert nr.PI_MAX[:12] == [0, 2, 4, 7, 9, 14, 19, 20, 24, 25, 26, 28]
    assert nr.PI_MAX[-4:] == [160, 161, 162, 163]
    for K in (1, 36, 56, 100, 164):
        pattern = nr.interleaver_pattern(K)
        assert sorted(pattern) == list(range(K))
    with pytest.raises(ConstructionError):
        nr.interleaver_pattern(165)


def select_n_float(K, E, n_max):
    if E <= (9 / 8) * 2 ** (math.ceil(math.log2(E)) - 1) and K / E < 9 / 16:
        n1 = math.ceil(math.log2(E)) - 1
    else:
        n1 = math.ceil(math.log2(E))
    n2 = math.ceil(math.log2(K / (1 / 8)))
    return max(min(n1, n2, n_max), 5)


def test_select_n_matches_formula():
    for K in range(18, 201, 7):
        for E in list(range(K, 1200, 13)) + [2047, 2048, 2049, 4608, 8192]:
            for n_max in (9, 10):
                assert nr.select_n(K, E, n_max) == select_n_float(K, E, n_max), (K, E, n_max)


def test_select_n_examples():
    assert nr.select_n(56, 864, 9) == 9
    assert nr.select_n(64, 108, 9) == 7
    assert nr.select_n(18, 18, 10) == 5
    assert nr.select_n(164, 8192, 9) == 9
    assert nr.select_n(200, 8192, 10) == 10
    # 576 = 9/8 * 512 stays at n1 = 9 when K/E < 9/16
    assert nr.select_n(100, 576, 10) == 9
    assert nr.select_n(100, 577, 10) == 10


def test_subblock_pattern_matches_py3gpp():
    from py3gpp.nrRateMatchPolar import subblock_interleaving
    for n in range(5, 11):
        N = 1 << n
        expected = subblock_interleaving(np.arange(N)).tolist()
        assert nr.subblock_pattern(N) == expected


def test_info_set_matches_py3gpp_without_prefreezing():
    checked = 0
    for mode, A, E in SPREAD:
        code = construct(mode, A, E)
        if code.rate != nr.RATE_REPETITION:
            continue
        _, info = generate_5g_ranking(code.K + code.n_pc, code.N)
        assert code.info_and_pc == info.tolist(), (mode, A, E)
        checked += 1
    assert checked >= 10


def test_prefreezing_puncturing():
    code = construct("UCI", 20, 100)
    assert code.N == 128 and code.rate == nr.RATE_PUNCTURING
    J = nr.subblock_pattern(128)
    # E >= 3N/4: extra set is 0 .. ceil(3N/4 - E/2) - 1
    expected = set(J[:28]) | set(range(46))
    assert set(code.prefrozen) == expected
    assert not set(code.info_and_pc) & expected

    code = construct("UCI", 20, 90)
    assert code.N == 128 and code.rate == nr.RATE_PUNCTURING
    # E < 3N/4: extra set is 0 .. ceil(9N/16 - E/4) - 1
    expected = set(J[:38]) | set(range(50))
    assert set(code.prefrozen) == expected


def test_prefreezing_shortening():
    code = construct("DCI", 140, 200)
    assert code.N == 256 and code.rate == nr.RATE_SHORTENING
    J = nr.subblock_pattern(256)
    assert set(code.prefrozen) == set(J[200:])
    assert not set(code.info_and_pc) & set(J[200:])


def test_info_set_is_most_reliable_outside_prefrozen():
    for code in spread_codes():
        pre = set(code.prefrozen)
        order = [q for q in nr.Q_MAX if q < code.N and q not in pre]
        assert code.info_and_pc == sorted(order[len(order) - code.K - code.n_pc:])


def row_weights(N):
    generator = np.array([[1]])
    while generator.shape[0] < N:
        generator = np.kron(generator, np.array([[1, 0], [1, 1]]))
    return generator.sum(axis=1)


def test_pc_positions():
    seen_wm = 0
    for A in range(12, 20):
        for E in (A + 9, 40, 100, 195 + A + 6 - 3, 196 + A + 6 - 3, 400, 1500):
            code = construct("UCI", A, E)
            assert code.n_pc == 3
            assert code.n_pc_wm == (1 if E - code.K + 3 > 192 else 0)
            ranked = sorted(code.info_and_pc, key=lambda i: nr.RELIABILITY[i])
            low = ranked[:3 - code.n_pc_wm]
            assert set(low) <= set(code.pc)
            if code.n_pc_wm:
                seen_wm += 1
                top = ranked[3:]
                weights = row_weights(code.N)
                least = min(weights[i] for i in top)
                ties = [i for i in top if weights[i] == least]
                best = max(ties, key=lambda i: nr.RELIABILITY[i])
                assert set(code.pc) == set(low) | {best}
            assert len(code.pc) == 3
    assert seen_wm > 10


def test_pc_weight_threshold_boundary():
    A = 15
    K = A + 6
    assert construct("UCI", A, 192 + K - 3).n_pc_wm == 0
    assert construct("UCI", A, 193 + K - 3).n_pc_wm == 1


def check_leafmap(code):
    kinds = [kind for kind, _ in code.leafmap]
    info_leaves = [t for t, kind in enumerate(kinds)
                   if kind in (Leaf.PAYLOAD, Leaf.CRC, Leaf.CRC_MASKED)]
    assert info_leaves == code.info
    assert len(info_leaves) == code.K
    assert sorted(code.leafmap[t][1] for t in info_leaves) == list(range(code.K))
    for t, (kind, cidx) in enumerate(code.leafmap):
        assert code.frozen[t] == (kind == Leaf.FROZEN)
        if kind == Leaf.PAYLOAD:
            assert cidx < code.A
        elif kind in (Leaf.CRC, Leaf.CRC_MASKED):
            assert code.A <= cidx < code.K
        else:
            assert cidx == 0
    assert [t for t in range(code.N) if kinds[t] == Leaf.PC] == code.pc
    masked = sorted(cidx - code.A for kind, cidx in code.leafmap if kind == Leaf.CRC_MASKED)
    if code.mode == Mode.DCI:
        assert masked == list(range(8, 24))
    else:
        assert masked == []
    assert all(w >> 8 == kind and w & 0xFF == cidx
               for w, (kind, cidx) in zip(code.leafmap_words(), code.leafmap))


def test_leafmap_consistency_spread():
    for code in spread_codes():
        check_leafmap(code)


def test_leafmap_interleaved_order():
    for code in spread_codes():
        ordinals = [code.leafmap[t][1] for t in code.info]
        if code.interleave_input:
            assert ordinals == nr.interleaver_pattern(code.K)
        else:
            assert ordinals == list(range(code.K))


def test_every_dci_and_bch_size_constructs():
    for A in range(12, 141):
        for E in (A + 24, 108, 216, 432, 864):
            if E >= A + 24:
                check_leafmap(construct("DCI", A, E))
    check_leafmap(construct("BCH", 32, 864))


def test_crc_rows_against_lfsr():
    rng = random.Random(7)
    for code in spread_codes():
        for _ in range(4):
            j = rng.randrange(code.A)
            bits = [0] * code.A
            bits[j] = 1
            assert code.crc_row(j) == crcmod.lfsr_parity(bits, code.crc_len)


def test_crc_init():
    for A in (12, 57, 140):
        code = construct("DCI", A, 432)
        assert code.crc_init == crcmod.lfsr_parity([0] * A, 24, leading_ones=24)
        assert code.crc_init != 0
    assert construct("BCH", 32, 864).crc_init == 0
    assert construct("UCI", 40, 200).crc_init == 0


def state_after(code, c):
    """Contract state {crc, z} after every info leaf of c, from leaf_row()."""
    crc_state = code.crc_init
    z_state = 0
    for t in range(code.N):
        row = code.leaf_row(t)
        if row is None:
            continue
        if c[code.leafmap[t][1]]:
            crc_state ^= row[0]
            z_state ^= row[1]
    return crc_state, z_state


def test_residual_is_rnti_mask_or_zero():
    from fslmodel.encoder import attach_crc
    rng = random.Random(11)
    for code in spread_codes():
        for _ in range(3):
            a = [rng.randint(0, 1) for _ in range(code.A)]
            rnti = rng.randrange(1 << 16) if code.mode == Mode.DCI else None
            c = attach_crc(code, a, rnti)
            residual, _ = state_after(code, c)
            if code.mode == Mode.DCI:
                assert residual == crcmod.rnti_mask(rnti)
                assert crcmod.mask_to_rnti(residual) == rnti
            else:
                assert residual == 0
            c[rng.randrange(code.A)] ^= 1
            assert state_after(code, c)[0] != (crcmod.rnti_mask(rnti) if rnti is not None else 0)


def test_distributed_crc_violation_is_refused():
    code = construct("UCI", 40, 200)
    leafmap = list(code.leafmap)
    last_payload = max(t for t, (kind, cidx) in enumerate(leafmap)
                       if kind == Leaf.PAYLOAD and cidx == code.A - 1)
    first_crc = min(t for t, (kind, cidx) in enumerate(leafmap)
                    if kind == Leaf.CRC and cidx == code.A)
    assert last_payload < first_crc
    leafmap[last_payload], leafmap[first_crc] = leafmap[first_crc], leafmap[last_payload]
    code.leafmap = leafmap
    with pytest.raises(ConstructionError):
        nr._check_distributed_crc(code)


def test_raw_worked_example():
    code = construct_raw(8, {0, 1, 2, 4})
    assert code.mode == Mode.RAW and code.K == 4 and code.crc_len == 0
    assert code.leafmap == [(0, 0), (0, 0), (0, 0), (1, 0), (0, 0), (1, 1), (1, 2), (1, 3)]
    assert code.info == [3, 5, 6, 7]


@pytest.mark.parametrize("args", [
    ("DCI", 11, 200), ("DCI", 141, 400), ("BCH", 31, 864), ("UCI", 11, 100),
    ("UCI", 190, 8192), ("DCI", 40, 63), ("DCI", 40, 8193), ("UCI", 12, 18),
    ("FOO", 40, 200), ("RAW", 40, 200),
])
def test_limits_refused(args):
    with pytest.raises(ConstructionError):
        construct(*args)


def test_limits_accepted_at_edges():
    construct("DCI", 12, 36)
    construct("DCI", 140, 164)
    construct("DCI", 140, 8192)
    construct("UCI", 189, 200)
    construct("UCI", 20, 31)
    construct(0, 40, 100)
    construct(Mode.UCI, 40, 100)


def test_rnti_only_for_dci():
    construct("DCI", 40, 200, rnti=0xFFFF)
    with pytest.raises(ConstructionError):
        construct("UCI", 40, 200, rnti=1)
    with pytest.raises(ValueError):
        construct("DCI", 40, 200, rnti=1 << 16)


def test_raw_limits_refused():
    with pytest.raises(ConstructionError):
        construct_raw(12, {0})
    with pytest.raises(ConstructionError):
        construct_raw(8, {8})
    with pytest.raises(ConstructionError):
        construct_raw(1024, set(range(100)))

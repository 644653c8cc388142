import random

import numpy as np
import pytest
from py3gpp import nrPolarEncode, nrRateMatchPolar

from fslmodel import nr
from fslmodel.encoder import encode, encode_steps, pdcch_llr_offsets, polar_transform
from fslmodel.nr import Leaf, construct, construct_raw

SPREAD = [("DCI", 12, 36), ("DCI", 39, 108), ("DCI", 99, 432), ("DCI", 140, 200),
          ("BCH", 32, 864), ("UCI", 12, 40), ("UCI", 15, 300), ("UCI", 19, 2000),
          ("UCI", 20, 90), ("UCI", 100, 700), ("UCI", 189, 8192)]


def generator(N):
    g = np.array([[1]])
    while g.shape[0] < N:
        g = np.kron(g, np.array([[1, 0], [1, 1]]))
    return g


@pytest.mark.parametrize("N", [1, 2, 8, 32, 256])
def test_polar_transform_matches_matrix(N):
    rng = np.random.default_rng(N)
    for _ in range(4):
        u = rng.integers(0, 2, N)
        assert polar_transform(u) == ((u @ generator(N)) % 2).tolist()


# payload sizes where N = 2^n_max and no pre-freezing, the only cases py3gpp encodes
PY3GPP_CASES = [("DCI", 12, 512), ("DCI", 40, 600), ("DCI", 64, 864), ("DCI", 100, 1728),
                ("DCI", 140, 8192), ("BCH", 32, 864),
                ("UCI", 54, 1024), ("UCI", 100, 1500), ("UCI", 189, 8192)]


@pytest.mark.parametrize("case", PY3GPP_CASES)
def test_encode_matches_py3gpp(case):
    mode, A, E = case
    code = construct(mode, A, E)
    n_max = nr.N_MAX_BY_MODE[code.mode]
    assert code.N == 1 << n_max and code.rate == nr.RATE_REPETITION and code.n_pc == 0
    rng = random.Random(A * 10007 + E)
    for _ in range(3):
        a = [rng.randint(0, 1) for _ in range(A)]
        rnti = rng.randrange(1 << 16) if mode == "DCI" else None
        steps = encode_steps(code, a, rnti)
        x_ref = nrPolarEncode(np.array(steps["c"]), E, nmax=n_max, iil=code.interleave_input)
        assert steps["x"] == x_ref.tolist()
        if not code.interleave_coded:
            assert steps["bits"] == nrRateMatchPolar(x_ref, code.K, E).tolist()


def test_u_follows_leafmap():
    rng = random.Random(31)
    for mode, A, E in SPREAD:
        code = construct(mode, A, E)
        a = [rng.randint(0, 1) for _ in range(A)]
        steps = encode_steps(code, a)
        c, u = steps["c"], steps["u"]
        for t, (kind, cidx) in enumerate(code.leafmap):
            if kind == Leaf.FROZEN:
                assert u[t] == 0
            elif kind in (Leaf.PAYLOAD, Leaf.CRC, Leaf.CRC_MASKED):
                assert u[t] == c[cidx]
        if mode == "DCI" or mode == "BCH":
            assert steps["c_prime"] == [c[p] for p in nr.interleaver_pattern(code.K)]


def test_pc_bits_follow_register_and_contract_state():
    rng = random.Random(32)
    checked = 0
    for A in range(12, 20):
        for E in (40, 150, 300, 900):
            code = construct("UCI", A, E)
            a = [rng.randint(0, 1) for _ in range(A)]
            u = encode_steps(code, a)["u"]
            pc = set(code.pc)
            info = set(code.info)
            z = 0
            for t in range(code.N):
                if t in pc:
                    # u_t is the XOR of the non-PC info bits before t in the same residue class
                    expected = 0
                    for m in range(t):
                        if m in info and m % 5 == t % 5:
                            expected ^= u[m]
                    assert u[t] == expected
                    assert u[t] == (z >> (t % 5)) & 1
                    checked += 1
                elif t in info and u[t]:
                    z ^= code.leaf_row(t)[1]
    assert checked == 8 * 4 * 3


def test_shortened_coded_bits_are_zero():
    rng = random.Random(33)
    for mode, A, E in [("DCI", 140, 200), ("UCI", 189, 200), ("UCI", 20, 40), ("DCI", 99, 140)]:
        code = construct(mode, A, E)
        assert code.rate == nr.RATE_SHORTENING
        for _ in range(5):
            x = encode_steps(code, [rng.randint(0, 1) for _ in range(A)])["x"]
            assert all(x[code.subblock[n]] == 0 for n in range(E, code.N))


def test_raw_encode():
    code = construct_raw(8, {0, 1, 2, 4})
    steps = encode_steps(code, [1, 0, 1, 1])
    assert steps["u"] == [0, 0, 0, 1, 0, 0, 1, 1]
    assert steps["bits"] == polar_transform(steps["u"])


def test_uci_bits_are_coded_interleaved():
    code = construct("UCI", 100, 700)
    a = [1, 0] * 50
    steps = encode_steps(code, a)
    y = [steps["x"][j] for j in code.subblock]
    e = y[:700] if code.rate != nr.RATE_PUNCTURING else y[code.N - 700:]
    from fslmodel.ratematch import coded_interleave
    assert steps["bits"] == coded_interleave(e)


def test_payload_length_checked():
    code = construct("DCI", 40, 200)
    with pytest.raises(ValueError):
        encode(code, [0] * 39)
    code = construct("UCI", 40, 200)
    with pytest.raises(ValueError):
        encode(code, [0] * 40, rnti=5)


def test_pdcch_offsets_one_symbol():
    assert pdcch_llr_offsets(1, [2]) == list(range(216, 324))
    assert pdcch_llr_offsets(1, [0, 1]) == list(range(216))


def test_pdcch_offsets_two_symbols():
    offsets = pdcch_llr_offsets(2, [1])
    # CCE 1 is REGs 6..11: RBs 3..5 on symbols 0 and 1, REG r = 2 rb + symbol
    regs = [6, 8, 10, 7, 9, 11]
    assert offsets == [18 * r + m for r in regs for m in range(18)]


def test_pdcch_offsets_three_symbols():
    offsets = pdcch_llr_offsets(3, [0, 1])
    regs = [0, 3, 6, 9, 1, 4, 7, 10, 2, 5, 8, 11]
    assert offsets == [18 * r + m for r in regs for m in range(18)]


def test_pdcch_overlapping_candidates_share_llrs():
    for duration in (1, 2, 3):
        wide = pdcch_llr_offsets(duration, range(0, 8))
        narrow = pdcch_llr_offsets(duration, range(4, 8))
        assert len(wide) == 864 and len(narrow) == 432
        assert sorted(wide) == list(range(864))
        assert set(narrow) == set(range(432, 864))


def test_pdcch_offsets_refused():
    with pytest.raises(ValueError):
        pdcch_llr_offsets(4, [0])
    with pytest.raises(ValueError):
        pdcch_llr_offsets(1, [0, 0])


@pytest.mark.parametrize("case", [("DCI", 40, 600), ("BCH", 32, 864), ("UCI", 100, 1500)])
def test_py3gpp_sc_decoder_recovers_noiseless_codeword(case):
    from py3gpp import nrPolarDecode
    mode, A, E = case
    code = construct(mode, A, E)
    n_max = nr.N_MAX_BY_MODE[code.mode]
    rng = random.Random(f"sc-{mode}-{A}")
    steps = encode_steps(code, [rng.randint(0, 1) for _ in range(A)])
    llr = 1.0 - 2.0 * np.array(steps["x"], dtype=float)
    decoded = nrPolarDecode(llr, code.K, E, 8, nmax=n_max, iil=code.interleave_input,
                            CRClen=code.crc_len)
    assert decoded.tolist() == steps["c"]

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


# repetition at N below 2^n_max: py3gpp encodes any N through its nmax argument
BELOW_NMAX_CASES = [("DCI", 12, 128), ("DCI", 12, 129), ("DCI", 40, 256), ("DCI", 64, 288),
                    ("BCH", 32, 256), ("UCI", 20, 257), ("UCI", 40, 129), ("UCI", 100, 513),
                    ("UCI", 30, 64)]


@pytest.mark.parametrize("case", BELOW_NMAX_CASES)
def test_encode_below_n_max_matches_py3gpp(case):
    from fslmodel.ratematch import coded_interleave
    mode, A, E = case
    code = construct(mode, A, E)
    assert code.N < 1 << nr.N_MAX_BY_MODE[code.mode]
    assert code.rate == nr.RATE_REPETITION and code.n_pc == 0
    rng = random.Random(f"below-{mode}-{A}-{E}")
    for _ in range(3):
        a = [rng.randint(0, 1) for _ in range(A)]
        rnti = rng.randrange(1 << 16) if mode == "DCI" else None
        steps = encode_steps(code, a, rnti)
        x_ref = nrPolarEncode(np.array(steps["c"]), E, nmax=code.n, iil=code.interleave_input)
        assert steps["x"] == x_ref.tolist()
        e_ref = nrRateMatchPolar(x_ref, code.K, E).tolist()
        if code.interleave_coded:
            assert steps["bits"] == coded_interleave(e_ref)
        else:
            assert steps["bits"] == e_ref


# the chain once more, as 38.212 writes it, for what py3gpp does not cover

def text_n(K, E, n_max):
    log_e = int(np.ceil(np.log2(E)))
    n1 = log_e - 1 if E <= (9 / 8) * 2 ** (log_e - 1) and K / E < 9 / 16 else log_e
    n2 = int(np.ceil(np.log2(8 * K)))
    return max(min(n1, n2, n_max), 5)


def text_coded_interleave(e):
    E = len(e)
    T = 0
    while T * (T + 1) / 2 < E:
        T += 1
    v = [[None] * T for _ in range(T)]
    k = 0
    for i in range(T):
        for j in range(T - i):
            if k < E:
                v[i][j] = e[k]
            k += 1
    f = []
    for j in range(T):
        for i in range(T - j):
            if v[i][j] is not None:
                f.append(v[i][j])
    return f


def text_chain(mode, A, E, a, rnti):
    from py3gpp import nrCRCEncode
    from py3gpp.helper import frozen_pos_table, polar_precode_interleave
    from py3gpp.nrRateMatchPolar import subblock_interleaving
    if mode == "DCI":
        full = nrCRCEncode(np.array([1] * 24 + a), "24C", rnti)[:, 0].tolist()[24:]
        L, n_pc, n_max = 24, 0, 9
    elif mode == "BCH":
        full = nrCRCEncode(np.array(a), "24C")[:, 0].tolist()
        L, n_pc, n_max = 24, 0, 9
    else:
        L = 6 if A <= 19 else 11
        n_pc = 3 if A <= 19 else 0
        full = nrCRCEncode(np.array(a), str(L))[:, 0].tolist()
        n_max = 10
    K = A + L
    assert len(full) == K
    N = 1 << text_n(K, E, n_max)
    J = subblock_interleaving(np.arange(N)).tolist()
    frozen_tmp = set()
    if E < N:
        if 16 * K <= 7 * E:
            frozen_tmp.update(J[:N - E])
            bound = int(np.ceil(3 * N / 4 - E / 2)) if E >= 3 * N / 4 else int(np.ceil(9 * N / 16 - E / 4))
            frozen_tmp.update(range(bound))
        else:
            frozen_tmp.update(J[E:])
    order = [int(q) for q in frozen_pos_table if q < N and q not in frozen_tmp]
    info = order[-(K + n_pc):]
    pc = []
    if n_pc:
        n_wm = 1 if E - K + 3 > 192 else 0
        pc = info[:n_pc - n_wm]
        if n_wm:
            best = info[n_pc:]
            weight = {i: bin(i).count("1") for i in best}
            lightest = min(weight.values())
            pc.append([i for i in best if weight[i] == lightest][-1])
    c_prime = [full[p] for p in polar_precode_interleave(K)] if mode != "UCI" else full
    info_set, pc_set = set(info), set(pc)
    u = [0] * N
    k = 0
    if n_pc:
        y = [0] * 5
        for n in range(N):
            y = y[1:] + y[:1]
            if n in info_set:
                if n in pc_set:
                    u[n] = y[0]
                else:
                    u[n] = c_prime[k]
                    k += 1
                    y[0] ^= u[n]
    else:
        for n in range(N):
            if n in info_set:
                u[n] = c_prime[k]
                k += 1
    x = (np.array(u) @ generator(N)) % 2
    y = x[J].tolist()
    if E >= N:
        e = [y[k % N] for k in range(E)]
    elif 16 * K <= 7 * E:
        e = [y[k + N - E] for k in range(E)]
    else:
        e = y[:E]
    return text_coded_interleave(e) if mode == "UCI" else e


TEXT_CASES = [
    ("UCI", 12, 31), ("UCI", 12, 32), ("UCI", 12, 33), ("UCI", 12, 63), ("UCI", 15, 65),
    ("UCI", 19, 255), ("UCI", 19, 256), ("UCI", 12, 300), ("UCI", 17, 1000), ("UCI", 12, 21),
    ("UCI", 20, 31), ("UCI", 20, 40), ("UCI", 40, 63), ("UCI", 110, 255), ("UCI", 110, 257),
    ("UCI", 40, 300), ("UCI", 189, 1023), ("UCI", 189, 1025), ("UCI", 100, 8127),
    ("UCI", 100, 8128), ("UCI", 100, 8129), ("UCI", 150, 200),
    ("DCI", 12, 36), ("DCI", 40, 108), ("DCI", 99, 140), ("DCI", 140, 200), ("DCI", 64, 255),
    ("DCI", 64, 256), ("DCI", 64, 257), ("DCI", 110, 255), ("DCI", 12, 1728), ("BCH", 32, 100),
    ("BCH", 32, 500),
]


@pytest.mark.parametrize("case", TEXT_CASES)
def test_encode_matches_38212_text(case):
    mode, A, E = case
    code = construct(mode, A, E)
    rng = random.Random(f"text-{mode}-{A}-{E}")
    for _ in range(2):
        a = [rng.randint(0, 1) for _ in range(A)]
        rnti = rng.randrange(1 << 16) if mode == "DCI" else None
        assert encode(code, a, rnti) == text_chain(mode, A, E, a, rnti or 0)


def test_text_cases_cover_every_kind():
    kinds = set()
    for mode, A, E in TEXT_CASES:
        code = construct(mode, A, E)
        kinds.add((mode, code.rate, code.n_pc, code.n_pc_wm, abs(E - code.N) <= 1))
    for wanted in [("UCI", nr.RATE_SHORTENING, 3, 0, True), ("UCI", nr.RATE_PUNCTURING, 3, 1, True),
                   ("UCI", nr.RATE_REPETITION, 3, 1, True), ("UCI", nr.RATE_SHORTENING, 0, 0, True),
                   ("UCI", nr.RATE_PUNCTURING, 0, 0, True), ("UCI", nr.RATE_REPETITION, 0, 0, True),
                   ("UCI", nr.RATE_PUNCTURING, 0, 0, False), ("UCI", nr.RATE_SHORTENING, 0, 0, False),
                   ("UCI", nr.RATE_REPETITION, 3, 1, False), ("DCI", nr.RATE_SHORTENING, 0, 0, False),
                   ("DCI", nr.RATE_PUNCTURING, 0, 0, True), ("DCI", nr.RATE_SHORTENING, 0, 0, True),
                   ("BCH", nr.RATE_PUNCTURING, 0, 0, False)]:
        assert wanted in kinds, wanted


@pytest.mark.parametrize("E", list(range(1, 80)) + [8127, 8128, 8129, 8192])
def test_coded_interleaver_matches_38212_text(E):
    from fslmodel.ratematch import coded_interleave
    e = list(range(E))
    assert coded_interleave(e) == text_coded_interleave(e)

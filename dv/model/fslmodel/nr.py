"""Polar code construction of 38.212 5.3.1, 5.4.1 and 6.3.1.

Checked bit for bit against py3gpp 0.6.0 by the tests in dv/model/tests:
the reliability sequence and the input interleaver pattern (taken from
py3gpp at import time), CRC6, CRC11 and CRC24C with the RNTI mask, the
sub-block interleaver, repetition rate matching and recovery, the Gold
sequence, and encoding where N = 2^n_max with no pre-freezing.

Written from 38.212 directly, because py3gpp 0.6.0 has none of them: the
choice of N below 2^n_max, pre-freezing for puncturing and shortening
(including the extra puncturing set), parity-check bits and the
minimum-row-weight position, the 24 leading ones of the DCI CRC,
puncturing and shortening in bit selection, the coded-bit interleaver,
fixed-point rate recovery and the list decoder.
"""

from dataclasses import dataclass, field
from enum import IntEnum
from typing import List, Optional, Tuple

import numpy as np
from py3gpp import helper as _py3gpp_helper

from . import crc as crcmod


class Mode(IntEnum):
    DCI = 0
    BCH = 1
    UCI = 2
    RAW = 3


class Leaf(IntEnum):
    FROZEN = 0
    PAYLOAD = 1
    CRC = 2
    CRC_MASKED = 3
    PC = 4


class ConstructionError(ValueError):
    pass


# reliability sequence Q_0 .. Q_1023, least reliable first
Q_MAX = [int(q) for q in _py3gpp_helper.frozen_pos_table]
RELIABILITY = [0] * 1024
for _rank, _index in enumerate(Q_MAX):
    RELIABILITY[_index] = _rank

# input interleaver pattern for K_IL_max = 164
K_IL_MAX = 164
PI_MAX = [int(p) for p in _py3gpp_helper.polar_precode_interleave(K_IL_MAX)]

# sub-block interleaver pattern P(i) of 38.212 5.4.1.1
SUBBLOCK_P = [0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17, 10, 18, 11, 19,
              12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30, 31]

N_MIN_LOG = 5
N_MAX_LOG = 10
E_MAX = 8192
K_MAX = 200
PC_BITS = 3
PC_REGISTER = 5
PC_WM_THRESHOLD = 192

N_MAX_BY_MODE = {Mode.DCI: 9, Mode.BCH: 9, Mode.UCI: 10}

RATE_REPETITION = "repetition"
RATE_PUNCTURING = "puncturing"
RATE_SHORTENING = "shortening"
RATE_NONE = "none"


def _as_mode(mode):
    if isinstance(mode, str):
        try:
            return Mode[mode.upper()]
        except KeyError:
            raise ConstructionError(f"unknown mode {mode!r}") from None
    try:
        return Mode(int(mode))
    except ValueError:
        raise ConstructionError(f"unknown mode {mode!r}") from None


def select_n(K, E, n_max):
    """n of 38.212 5.3.1 for K bits (CRC included, PC excluded) into E."""
    log_e = (E - 1).bit_length()
    if 8 * E <= 9 * (1 << (log_e - 1)) and 16 * K < 9 * E:
        n1 = log_e - 1
    else:
        n1 = log_e
    n2 = (8 * K - 1).bit_length()
    return max(min(n1, n2, n_max), N_MIN_LOG)


def reliability_order(N):
    """Q_0^(N-1): indices below N, least reliable first."""
    return [q for q in Q_MAX if q < N]


def subblock_pattern(N):
    """J(n) of 38.212 5.4.1.1, so that y_n = d_J(n)."""
    if N < 32 or N % 32:
        raise ConstructionError(f"sub-block interleaver needs N a multiple of 32, got {N}")
    block = N // 32
    return [SUBBLOCK_P[n // block] * block + n % block for n in range(N)]


def interleaver_pattern(K):
    """Pi(k) of 38.212 5.3.1.1 for K <= 164, so that c'_k = c_Pi(k)."""
    if not 0 < K <= K_IL_MAX:
        raise ConstructionError(f"input interleaver needs 1 <= K <= {K_IL_MAX}, got {K}")
    pattern = [p - (K_IL_MAX - K) for p in PI_MAX if p >= K_IL_MAX - K]
    assert len(pattern) == K
    return pattern


def rate_matching_kind(K, E, N):
    if E >= N:
        return RATE_REPETITION
    if 16 * K <= 7 * E:
        return RATE_PUNCTURING
    return RATE_SHORTENING


def prefrozen(K, E, N):
    """Q_F,tmp of 38.212 5.4.1.1 as a sorted list."""
    kind = rate_matching_kind(K, E, N)
    if kind == RATE_REPETITION:
        return []
    pattern = subblock_pattern(N)
    frozen = set()
    if kind == RATE_PUNCTURING:
        frozen.update(pattern[:N - E])
        if 4 * E >= 3 * N:
            extra = -((-(3 * N - 2 * E)) // 4)
        else:
            extra = -((-(9 * N - 4 * E)) // 16)
        frozen.update(range(extra))
    else:
        frozen.update(pattern[E:])
    return sorted(frozen)


def row_weight_log(index):
    """log2 of the weight of row index of G_N."""
    return bin(index).count("1")


def pc_positions(info_set, n_pc, n_pc_wm):
    """Q_PC of 38.212 5.3.1.2 from Q_I (K + n_PC indices)."""
    if n_pc == 0:
        return []
    by_reliability = sorted(info_set, key=lambda i: RELIABILITY[i])
    low = by_reliability[:n_pc - n_pc_wm]
    rest = by_reliability[n_pc:]
    chosen = list(low)
    if n_pc_wm:
        # the lowest row weight wins, then the highest reliability
        ranked = sorted(rest, key=lambda i: (row_weight_log(i), -RELIABILITY[i]))
        chosen.extend(ranked[:n_pc_wm])
    return sorted(chosen)


@dataclass
class Code:
    mode: Mode
    A: int
    K: int
    E: int
    N: int
    n: int
    crc_len: int
    crc_poly: int
    n_pc: int
    n_pc_wm: int
    interleave_input: bool
    interleave_coded: bool
    rate: str
    frozen: np.ndarray
    info: List[int]
    pc: List[int]
    leafmap: List[Tuple[int, int]]
    crc_init: int
    pi: List[int]
    subblock: List[int]
    prefrozen: List[int] = field(default_factory=list)
    rnti: Optional[int] = None

    @property
    def info_and_pc(self):
        return sorted(self.info + self.pc)

    @property
    def masked_bits(self):
        """CRC bit indices carrying the RNTI mask."""
        if self.mode == Mode.DCI:
            return list(range(crcmod.RNTI_FIRST, crcmod.RNTI_FIRST + crcmod.RNTI_BITS))
        return []

    def crc_row(self, j):
        """Parity word of payload bit a_j (bit k = p_k)."""
        if self.crc_len == 0:
            return 0
        return crcmod.payload_row(self.A, j, self.crc_len)

    def leaf_row(self, t):
        """(crc part, z part) that a decided 1 at leaf t XORs into the state."""
        kind, cidx = self.leafmap[t]
        z_part = (1 << (t % PC_REGISTER)) if self.n_pc else 0
        if kind == Leaf.PAYLOAD:
            return self.crc_row(cidx), z_part
        if kind in (Leaf.CRC, Leaf.CRC_MASKED):
            return 1 << (cidx - self.A), z_part
        return None

    def leafmap_words(self):
        """Leaf map entries packed as {type[2:0], cidx[7:0]}."""
        return [(kind << 8) | cidx for kind, cidx in self.leafmap]


def _check_distributed_crc(code):
    """Every unmasked CRC bit's leaf follows every payload leaf it depends on."""
    if code.crc_len == 0:
        return
    leaf_of_payload = {}
    leaf_of_crc = {}
    for t, (kind, cidx) in enumerate(code.leafmap):
        if kind == Leaf.PAYLOAD:
            leaf_of_payload[cidx] = t
        elif kind in (Leaf.CRC, Leaf.CRC_MASKED):
            leaf_of_crc[cidx - code.A] = (t, kind)
    for k in range(code.crc_len):
        t_crc, kind = leaf_of_crc[k]
        if kind != Leaf.CRC:
            continue
        for j in range(code.A):
            if (code.crc_row(j) >> k) & 1 and leaf_of_payload[j] > t_crc:
                raise ConstructionError(
                    f"CRC bit {k} at leaf {t_crc} precedes payload bit {j} "
                    f"at leaf {leaf_of_payload[j]}")


def _check_limits(mode, A, E):
    if mode == Mode.DCI:
        if not 12 <= A <= 140:
            raise ConstructionError(f"DCI payload A = {A} outside the specification's 12..140")
    elif mode == Mode.BCH:
        if A != 32:
            raise ConstructionError(f"BCH payload A = {A}, the specification fixes 32")
    elif mode == Mode.UCI:
        if A < 12:
            raise ConstructionError(f"UCI payload A = {A} is below 12, not polar coded")
    if not 1 <= E <= E_MAX:
        raise ConstructionError(f"E = {E} outside the specification's 1..{E_MAX}")


def _build(mode, A, K, E, N, crc_len, n_pc, n_pc_wm, il, bil, rnti, frozen_set=None):
    n = N.bit_length() - 1
    if frozen_set is None:
        kind = rate_matching_kind(K, E, N)
        pre = prefrozen(K, E, N)
        pre_set = set(pre)
        candidates = [q for q in reliability_order(N) if q not in pre_set]
        need = K + n_pc
        if len(candidates) < need:
            raise ConstructionError(
                f"only {len(candidates)} unfrozen positions for K + n_PC = {need} "
                f"(N = {N}, E = {E})")
        info_set = candidates[len(candidates) - need:]
        pc = pc_positions(info_set, n_pc, n_pc_wm)
        subblock = subblock_pattern(N)
    else:
        kind = RATE_NONE
        pre = []
        info_set = [i for i in range(N) if i not in frozen_set]
        pc = []
        subblock = subblock_pattern(N) if N >= 32 else list(range(N))

    pc_set = set(pc)
    info = sorted(i for i in info_set if i not in pc_set)
    frozen = np.ones(N, dtype=bool)
    frozen[list(info_set)] = False

    pi = interleaver_pattern(K) if il else list(range(K))
    leafmap = [(int(Leaf.FROZEN), 0)] * N
    for t in pc:
        leafmap[t] = (int(Leaf.PC), 0)
    masked = set(range(A + crcmod.RNTI_FIRST, A + crcmod.RNTI_FIRST + crcmod.RNTI_BITS)) \
        if mode == Mode.DCI else set()
    for ordinal, t in enumerate(info):
        c_index = pi[ordinal]
        if c_index < A:
            leafmap[t] = (int(Leaf.PAYLOAD), c_index)
        elif c_index in masked:
            leafmap[t] = (int(Leaf.CRC_MASKED), c_index)
        else:
            leafmap[t] = (int(Leaf.CRC), c_index)

    crc_init = 0
    if mode == Mode.DCI:
        crc_init = crcmod.ones_init(A, crc_len, crcmod.DCI_ONES)

    code = Code(mode=mode, A=A, K=K, E=E, N=N, n=n, crc_len=crc_len,
                crc_poly=crcmod.POLY_BY_LEN.get(crc_len, 0), n_pc=n_pc,
                n_pc_wm=n_pc_wm, interleave_input=il, interleave_coded=bil,
                rate=kind, frozen=frozen, info=info, pc=pc, leafmap=leafmap,
                crc_init=crc_init, pi=pi, subblock=subblock, prefrozen=pre,
                rnti=rnti)
    _check_leafmap(code)
    _check_distributed_crc(code)
    return code


def _check_leafmap(code):
    cidx = sorted(c for kind, c in code.leafmap if kind in
                  (Leaf.PAYLOAD, Leaf.CRC, Leaf.CRC_MASKED))
    if cidx != list(range(code.K)):
        raise ConstructionError("leaf map does not cover c_0 .. c_(K-1) exactly once")
    if sum(1 for kind, _ in code.leafmap if kind == Leaf.PC) != code.n_pc:
        raise ConstructionError("leaf map PC count differs from n_PC")


def construct(mode, A, E, rnti=None):
    """Code for one job of mode DCI, BCH or UCI with an A-bit payload into E bits."""
    mode = _as_mode(mode)
    if mode == Mode.RAW:
        raise ConstructionError("RAW codes are built by construct_raw()")
    A = int(A)
    E = int(E)
    _check_limits(mode, A, E)

    n_pc = 0
    n_pc_wm = 0
    il = mode in (Mode.DCI, Mode.BCH)
    bil = mode == Mode.UCI
    if mode == Mode.UCI:
        if A <= 19:
            crc_len = 6
            n_pc = PC_BITS
        else:
            crc_len = 11
    else:
        crc_len = 24
    K = A + crc_len
    if K > K_MAX:
        raise ConstructionError(f"K = {K} exceeds the specification's {K_MAX}")
    if E < K:
        raise ConstructionError(f"E = {E} is below K = {K}")
    if n_pc and E - K + PC_BITS > PC_WM_THRESHOLD:
        n_pc_wm = 1
    if rnti is not None:
        if mode != Mode.DCI:
            raise ConstructionError("an RNTI mask applies to DCI only")
        crcmod.rnti_mask(rnti)

    N = 1 << select_n(K, E, N_MAX_BY_MODE[mode])
    return _build(mode, A, K, E, N, crc_len, n_pc, n_pc_wm, il, bil, rnti)


def construct_raw(N, frozen_set):
    """Code with no CRC for directed tests: N = 2^n, the caller's frozen set."""
    N = int(N)
    if N < 2 or N > 1024 or N & (N - 1):
        raise ConstructionError(f"RAW N = {N} is not a power of two in 2..1024")
    frozen_set = {int(i) for i in frozen_set}
    if any(not 0 <= i < N for i in frozen_set):
        raise ConstructionError("RAW frozen index outside 0..N-1")
    K = N - len(frozen_set)
    if K > K_MAX:
        raise ConstructionError(f"RAW K = {K} exceeds the specification's {K_MAX}")
    return _build(Mode.RAW, K, K, N, N, 0, 0, 0, False, False, None, frozen_set)

"""Rate matching of 38.212 5.4.1 and its fixed-point inverse.

Rate recovery builds the engine's channel buffer: N LLRs of 8 bits in natural
(codeword) order.  Inputs are the E received 6-bit LLRs, positive meaning bit
0 more likely.  Descrambling (optional) negates an input exactly, so a
descrambled -32 becomes +32, which the 8-bit combining range holds.
Repeated LLRs are added in ascending order of their index in e, saturating
to [-127, 127] after every addition, which is what an 8-bit read-modify-write
combining store does.
"""

from functools import lru_cache

from . import nr
from .scramble import descramble

LLR_IN_MIN = -32
LLR_IN_MAX = 31
LLR_MAX = 127
LLR_SHORTENED = LLR_MAX
LLR_PUNCTURED = 0


def saturate(value, limit=LLR_MAX):
    return max(-limit, min(limit, value))


def subblock_interleave(d, pattern):
    """y_n = d_J(n)."""
    return [d[j] for j in pattern]


def subblock_deinterleave(y, pattern):
    d = [0] * len(y)
    for n, j in enumerate(pattern):
        d[j] = y[n]
    return d


def select_bits(y, E, kind):
    """Bit selection of 38.212 5.4.1.2: e_0 .. e_(E-1) from the circular buffer y."""
    N = len(y)
    if kind == nr.RATE_REPETITION:
        return [y[k % N] for k in range(E)]
    if kind == nr.RATE_PUNCTURING:
        return [y[k + N - E] for k in range(E)]
    if kind == nr.RATE_SHORTENING:
        return [y[k] for k in range(E)]
    raise ValueError(f"no bit selection for rate kind {kind!r}")


def triangle_size(E):
    """Smallest T with T(T+1)/2 >= E."""
    T = 0
    while T * (T + 1) // 2 < E:
        T += 1
    return T


@lru_cache(maxsize=None)
def coded_interleaver_pattern(E):
    """Indices into e in transmit order, f_k = e_pattern[k] (38.212 5.4.1.3)."""
    T = triangle_size(E)
    cell = {}
    k = 0
    for row in range(T):
        for column in range(T - row):
            cell[row, column] = k if k < E else None
            k += 1
    pattern = []
    for column in range(T):
        for row in range(T - column):
            if cell[row, column] is not None:
                pattern.append(cell[row, column])
    assert len(pattern) == E
    return tuple(pattern)


def coded_interleave(e):
    return [e[i] for i in coded_interleaver_pattern(len(e))]


def coded_deinterleave(f):
    e = [0] * len(f)
    for k, i in enumerate(coded_interleaver_pattern(len(f))):
        e[i] = f[k]
    return e


def rate_match(code, x):
    """E transmitted bits from the codeword x (coded-bit interleaved for UCI)."""
    if code.rate == nr.RATE_NONE:
        return list(x)
    y = subblock_interleave(list(x), code.subblock)
    e = select_bits(y, code.E, code.rate)
    if code.interleave_coded:
        return coded_interleave(e)
    return e


def check_input(llr):
    for i, value in enumerate(llr):
        if not LLR_IN_MIN <= int(value) <= LLR_IN_MAX:
            raise ValueError(f"input LLR {i} = {value} is not a 6-bit value")


def combine(e, N, kind):
    """Circular-buffer LLRs y_0 .. y_(N-1) from e, 8-bit saturated."""
    E = len(e)
    if kind == nr.RATE_REPETITION:
        y = [0] * N
        for k in range(E):
            y[k % N] = saturate(y[k % N] + e[k])
        return y
    if kind == nr.RATE_PUNCTURING:
        return [LLR_PUNCTURED] * (N - E) + [saturate(v) for v in e]
    if kind == nr.RATE_SHORTENING:
        return [saturate(v) for v in e] + [LLR_SHORTENED] * (N - E)
    raise ValueError(f"no combining for rate kind {kind!r}")


def rate_recover(code, llr, c_init=None):
    """Channel buffer (N 8-bit LLRs, natural order) from E received 6-bit LLRs."""
    if len(llr) != code.E:
        raise ValueError(f"got {len(llr)} LLRs for E = {code.E}")
    check_input(llr)
    values = [int(v) for v in llr]
    if c_init is not None:
        values = descramble(values, c_init)
    if code.rate == nr.RATE_NONE:
        return [saturate(v) for v in values]
    if code.interleave_coded:
        values = coded_deinterleave(values)
    y = combine(values, code.N, code.rate)
    return subblock_deinterleave(y, code.subblock)

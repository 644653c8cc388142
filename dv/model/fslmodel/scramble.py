"""Gold sequence of 38.211 5.2.1 and the PDCCH scrambling seed of 38.211 7.3.2.3.

A register state is a 31-bit integer whose bit i holds x(n + i), so the
output bit of the state is its LSB and one step shifts right.
"""

from functools import lru_cache

NC = 1600
STATE_BITS = 31
STATE_MASK = (1 << STATE_BITS) - 1
X1_TAPS = (0, 3)
X2_TAPS = (0, 1, 2, 3)


def step(state, taps):
    feedback = 0
    for tap in taps:
        feedback ^= (state >> tap) & 1
    return (state >> 1) | (feedback << (STATE_BITS - 1))


def advance(state, steps, taps):
    for _ in range(steps):
        state = step(state, taps)
    return state


@lru_cache(maxsize=None)
def advance_matrix(steps, taps=X2_TAPS):
    """Columns of the GF(2) matrix that advances a state by steps: column i is e_i advanced."""
    return tuple(advance(1 << i, steps, taps) for i in range(STATE_BITS))


def apply_matrix(columns, state):
    result = 0
    for i, column in enumerate(columns):
        if (state >> i) & 1:
            result ^= column
    return result


# x1 after Nc steps from its fixed initial state x1(0) = 1
X1_AFTER_NC = advance(1, NC, X1_TAPS)


def gold(c_init, length, offset=0):
    """c(offset) .. c(offset + length - 1)."""
    if not 0 <= c_init <= STATE_MASK:
        raise ValueError(f"c_init {c_init:#x} is not a 31-bit value")
    x1 = advance(X1_AFTER_NC, offset, X1_TAPS)
    x2 = apply_matrix(advance_matrix(NC), c_init)
    x2 = advance(x2, offset, X2_TAPS)
    sequence = []
    for _ in range(length):
        sequence.append((x1 ^ x2) & 1)
        x1 = step(x1, X1_TAPS)
        x2 = step(x2, X2_TAPS)
    return sequence


def gold_direct(c_init, length):
    """c(n) straight from the recursions of 38.211 5.2.1, for cross-checking."""
    total = length + NC + STATE_BITS
    x1 = [0] * total
    x2 = [0] * total
    x1[0] = 1
    for i in range(STATE_BITS):
        x2[i] = (c_init >> i) & 1
    for n in range(total - STATE_BITS):
        x1[n + 31] = (x1[n + 3] + x1[n]) % 2
        x2[n + 31] = (x2[n + 3] + x2[n + 2] + x2[n + 1] + x2[n]) % 2
    return [(x1[n + NC] + x2[n + NC]) % 2 for n in range(length)]


def pdcch_c_init(n_rnti, n_id):
    """c_init = (n_RNTI * 2^16 + n_ID) mod 2^31."""
    if not 0 <= n_rnti < (1 << 16) or not 0 <= n_id < (1 << 16):
        raise ValueError("n_RNTI and n_ID are 16-bit values")
    return (n_rnti * (1 << 16) + n_id) % (1 << 31)


def descramble(llr, c_init):
    """Negates LLR i where c(i) = 1, index 0 at the first LLR."""
    sequence = gold(c_init, len(llr))
    return [-int(v) if bit else int(v) for v, bit in zip(llr, sequence)]


def scramble_bits(bits, c_init):
    sequence = gold(c_init, len(bits))
    return [(int(b) ^ s) & 1 for b, s in zip(bits, sequence)]

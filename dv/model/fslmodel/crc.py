"""CRC attachment of 38.212 5.1 and 7.3.2.

Parity bits are numbered p_0 .. p_{L-1} in transmit order.  Integers that hold
a set of parity bits ("parity words") use bit k for p_k, so p_0 is the LSB.
The shift register of the bit-serial form holds p_0 in its MSB instead; the
helpers below convert between the two.
"""

from functools import lru_cache

# generator polynomials, bit i = coefficient of D^i
CRC6_POLY = (1 << 6) | (1 << 5) | 1
CRC11_POLY = (1 << 11) | (1 << 10) | (1 << 9) | (1 << 5) | 1
CRC24C_POLY = ((1 << 24) | (1 << 23) | (1 << 21) | (1 << 20) | (1 << 17)
               | (1 << 15) | (1 << 13) | (1 << 12) | (1 << 8) | (1 << 4)
               | (1 << 2) | (1 << 1) | 1)

POLY_BY_LEN = {6: CRC6_POLY, 11: CRC11_POLY, 24: CRC24C_POLY}

DCI_ONES = 24
RNTI_BITS = 16
RNTI_FIRST = 8


def poly_for(length):
    if length not in POLY_BY_LEN:
        raise ValueError(f"no CRC of length {length} in the polar chain")
    return POLY_BY_LEN[length]


def register_to_parity(register, length):
    return sum(((register >> (length - 1 - k)) & 1) << k for k in range(length))


def parity_to_register(parity, length):
    return register_to_parity(parity, length)


def parity_to_bits(parity, length):
    return [(parity >> k) & 1 for k in range(length)]


def bits_to_parity(bits):
    return sum((int(b) & 1) << k for k, b in enumerate(bits))


def lfsr_register(bits, length, register=0):
    """Bit-serial division: returns the shift register after the bits."""
    poly = poly_for(length)
    top = 1 << (length - 1)
    mask = (1 << length) - 1
    for bit in bits:
        feedback = ((register & top) != 0) ^ (int(bit) & 1)
        register = (register << 1) & mask
        if feedback:
            register ^= poly & mask
    return register


def lfsr_parity(bits, length, leading_ones=0):
    """Parity word of the bits by the bit-serial LFSR."""
    register = lfsr_register([1] * leading_ones, length)
    register = lfsr_register(bits, length, register)
    return register_to_parity(register, length)


@lru_cache(maxsize=None)
def power_mod(exponent, length):
    """D^exponent mod g(D) as a polynomial integer (bit i = D^i)."""
    poly = poly_for(length)
    value = 1
    for _ in range(exponent):
        value <<= 1
        if value >> length:
            value ^= poly
    return value


@lru_cache(maxsize=None)
def monomial_parity(exponent, length):
    """Parity word contributed by a single one at D^exponent of the message."""
    value = power_mod(exponent, length)
    return sum(((value >> (length - 1 - k)) & 1) << k for k in range(length))


def payload_row(A, j, length):
    """Parity word of payload bit a_j alone, D^(A-1-j+L) mod g(D)."""
    if not 0 <= j < A:
        raise ValueError(f"payload index {j} outside 0..{A - 1}")
    return monomial_parity(A - 1 - j + length, length)


@lru_cache(maxsize=None)
def ones_init(A, length, leading_ones):
    """Parity word of leading ones placed ahead of an A-bit payload."""
    init = 0
    for i in range(leading_ones):
        init ^= monomial_parity(A + length + leading_ones - 1 - i, length)
    return init


def linear_parity(bits, length, leading_ones=0):
    """Parity word as the XOR of payload rows, the form the decoder uses."""
    A = len(bits)
    parity = ones_init(A, length, leading_ones)
    for j, bit in enumerate(bits):
        if int(bit) & 1:
            parity ^= payload_row(A, j, length)
    return parity


def rnti_mask(rnti):
    """Parity word of the RNTI mask on p_8 .. p_23, RNTI MSB on p_8."""
    if not 0 <= rnti < (1 << RNTI_BITS):
        raise ValueError(f"RNTI {rnti:#x} is not a 16-bit value")
    return sum(((rnti >> (RNTI_BITS - 1 - i)) & 1) << (RNTI_FIRST + i)
               for i in range(RNTI_BITS))


def mask_to_rnti(mask_word):
    return sum(((mask_word >> (RNTI_FIRST + i)) & 1) << (RNTI_BITS - 1 - i)
               for i in range(RNTI_BITS))


def attach(bits, length, leading_ones=0, rnti=None):
    """Returns c = a followed by p_0 .. p_{L-1}, with the optional RNTI mask."""
    parity = lfsr_parity(bits, length, leading_ones)
    if rnti is not None:
        parity ^= rnti_mask(rnti)
    return [int(b) & 1 for b in bits] + parity_to_bits(parity, length)


def attach_dci(bits, rnti):
    return attach(bits, 24, DCI_ONES, rnti)


def residual(c, length, leading_ones=0):
    """Parity word of a received c: zero when the CRC holds, else the syndrome."""
    A = len(c) - length
    return lfsr_parity(c[:A], length, leading_ones) ^ bits_to_parity(c[A:])

"""QPSK over AWGN and the 6-bit demapper output.

Signal-to-noise ratios are Es/N0 per QPSK symbol in dB.  The demapper
scales the received amplitude, not the LLR, so nominal +-1 maps to
+-scale, and rounds half away from zero into the 6-bit range.
"""

import math

import numpy as np

LLR_IN_MIN = -32
LLR_IN_MAX = 31
DEFAULT_SCALE = 8.0


def rng_for(seed):
    return np.random.default_rng(seed)


def quantize(values, scale=DEFAULT_SCALE, low=LLR_IN_MIN, high=LLR_IN_MAX):
    scaled = np.asarray(values, dtype=np.float64) * scale
    rounded = np.sign(scaled) * np.floor(np.abs(scaled) + 0.5)
    return np.clip(rounded, low, high).astype(np.int32)


def qpsk_awgn(bits, es_n0_db, rng):
    """Normalized soft values (nominal +-1, positive for bit 0) of bits sent over QPSK."""
    bits = np.asarray(bits, dtype=np.int8)
    count = len(bits)
    padded = np.concatenate((bits, np.zeros(count % 2, dtype=np.int8)))
    antipodal = 1.0 - 2.0 * padded
    symbols = (antipodal[0::2] + 1j * antipodal[1::2]) / math.sqrt(2.0)
    n0 = 10.0 ** (-es_n0_db / 10.0)
    noise = math.sqrt(n0 / 2.0) * (rng.standard_normal(len(symbols))
                                   + 1j * rng.standard_normal(len(symbols)))
    received = symbols + noise
    soft = np.empty(len(padded))
    soft[0::2] = received.real * math.sqrt(2.0)
    soft[1::2] = received.imag * math.sqrt(2.0)
    return soft[:count]


def soft_to_llr(soft, es_n0_db):
    """Exact LLRs of the normalized soft values, for the floating-point reference."""
    n0 = 10.0 ** (-es_n0_db / 10.0)
    # per real dimension the amplitude is 1/sqrt(2) and the noise variance n0/2
    return np.asarray(soft) * (2.0 / n0)


def noise_soft(count, rng, sigma=1.0):
    """Pure noise with no transmitted signal."""
    return sigma * rng.standard_normal(count)


def eb_n0_db(es_n0_db, k, e):
    """Eb/N0 for k information bits in e coded bits on QPSK."""
    return es_n0_db - 10.0 * math.log10(2.0 * k / e)


def random_payload(bits, rng):
    return [int(b) for b in rng.integers(0, 2, bits)]


def payload_word(bits):
    return sum((int(b) & 1) << j for j, b in enumerate(bits))


def transmit(code, payload, es_n0_db, rng, rnti=None, c_init=None, scale=DEFAULT_SCALE):
    """One frame through encoder, scrambling, QPSK, AWGN, the 6-bit demapper and rate recovery.

    es_n0_db None sends the frame without noise.  Returns the transmitted
    bits, the normalized soft values, the received 6-bit LLRs (still
    scrambled) and the engine's channel buffer.
    """
    from . import encoder, ratematch, scramble

    bits = encoder.encode(code, payload, rnti)
    if c_init is not None:
        bits = scramble.scramble_bits(bits, c_init)
    if es_n0_db is None:
        soft = 1.0 - 2.0 * np.asarray(bits, dtype=np.float64)
    else:
        soft = qpsk_awgn(bits, es_n0_db, rng)
    received = quantize(soft, scale)
    buffer = ratematch.rate_recover(code, [int(v) for v in received], c_init)
    return {"bits": bits, "soft": soft, "received": received, "buffer": buffer}


def recover_float(code, llr, c_init=None):
    """Floating-point rate recovery: repetitions add, punctured 0, shortened large positive."""
    from . import nr, ratematch, scramble

    values = np.asarray(llr, dtype=np.float64).copy()
    if c_init is not None:
        flips = np.asarray(scramble.gold(c_init, len(values)), dtype=bool)
        values[flips] = -values[flips]
    if code.rate == nr.RATE_NONE:
        return values
    if code.interleave_coded:
        values = np.asarray(ratematch.coded_deinterleave(list(values)))
    N = code.N
    E = len(values)
    if code.rate == nr.RATE_REPETITION:
        y = np.zeros(N)
        np.add.at(y, np.arange(E) % N, values)
    elif code.rate == nr.RATE_PUNCTURING:
        y = np.concatenate((np.zeros(N - E), values))
    else:
        y = np.concatenate((values, np.full(N - E, 1.0e4)))
    return np.asarray(ratematch.subblock_deinterleave(list(y), code.subblock))

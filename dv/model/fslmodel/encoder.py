"""Polar encoding chain of 38.212 5.3.1 and 5.4.1, and the PDCCH LLR order."""

import numpy as np

from . import crc as crcmod
from . import nr
from . import ratematch

REGS_PER_CCE = 6
LLRS_PER_REG = 18


def attach_crc(code, a, rnti=None):
    """c = payload followed by its CRC (24 leading ones and RNTI mask for DCI)."""
    a = [int(b) & 1 for b in a]
    if len(a) != code.A:
        raise ValueError(f"payload has {len(a)} bits, the code expects A = {code.A}")
    if code.crc_len == 0:
        return a
    if code.mode == nr.Mode.DCI:
        if rnti is None:
            rnti = code.rnti
        return crcmod.attach(a, code.crc_len, crcmod.DCI_ONES, rnti)
    if rnti is not None:
        raise ValueError("an RNTI mask applies to DCI only")
    return crcmod.attach(a, code.crc_len)


def input_interleave(code, c):
    """c'_k = c_Pi(k)."""
    return [c[p] for p in code.pi]


def assign_u(code, c_prime):
    """u of 38.212 5.3.1.2, PC bits from the 5-bit cyclic register."""
    u = [0] * code.N
    info = set(code.info)
    pc = set(code.pc)
    y = [0] * nr.PC_REGISTER
    k = 0
    for index in range(code.N):
        if code.n_pc:
            y = y[1:] + y[:1]
        if index in pc:
            u[index] = y[0]
        elif index in info:
            u[index] = c_prime[k]
            k += 1
            if code.n_pc:
                y[0] ^= u[index]
    assert k == len(c_prime)
    return u


def polar_transform(u):
    """x = u G_N with G_N the n-fold Kronecker power of [[1, 0], [1, 1]]."""
    x = np.array(u, dtype=np.uint8) & 1
    N = len(x)
    if N & (N - 1):
        raise ValueError(f"polar transform needs a power-of-two length, got {N}")
    half = 1
    while half < N:
        x = x.reshape(-1, 2, half)
        x[:, 0, :] ^= x[:, 1, :]
        x = x.reshape(N)
        half *= 2
    return [int(v) for v in x]


def encode_steps(code, a, rnti=None):
    """Every stage of the chain: c, c_prime, u, x and the transmitted bits."""
    c = attach_crc(code, a, rnti)
    c_prime = input_interleave(code, c)
    u = assign_u(code, c_prime)
    x = polar_transform(u)
    bits = ratematch.rate_match(code, x)
    return {"c": c, "c_prime": c_prime, "u": u, "x": x, "bits": bits}


def encode(code, a, rnti=None):
    """E transmitted bits of payload a."""
    return encode_steps(code, a, rnti)["bits"]


def pdcch_llr_offsets(duration, cces):
    """Occasion-buffer LLR offsets of a PDCCH candidate's bits in transmit order.

    The buffer holds 18 LLRs per REG (9 data REs of 2 QPSK bits, subcarrier
    order) at offset 18 r, r being the CORESET REG index numbered time first
    (38.211 7.3.2.2).  With non-interleaved mapping CCE j is REGs 6j .. 6j+5,
    so every CCE is 108 consecutive LLRs.  The candidate's bits are mapped
    frequency first, then symbol (38.211 7.3.2.5), so for a CORESET of
    duration D the REGs are taken ordered by (r mod D, r div D).
    """
    if duration not in (1, 2, 3):
        raise ValueError(f"CORESET duration {duration} outside 1..3 symbols")
    cces = [int(j) for j in cces]
    if not cces or len(set(cces)) != len(cces) or min(cces) < 0:
        raise ValueError("a candidate needs distinct non-negative CCE indices")
    regs = [REGS_PER_CCE * j + i for j in cces for i in range(REGS_PER_CCE)]
    regs.sort(key=lambda r: (r % duration, r // duration))
    return [LLRS_PER_REG * r + m for r in regs for m in range(LLRS_PER_REG)]

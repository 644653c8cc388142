"""Floating-point CRC-aided SCL reference for the frame error rate target.

A plain bit-by-bit list decoder of the same 38.212 code: floating-point
LLRs, the exact f (2 atanh(tanh(a/2) tanh(b/2)), in its log-sum form) or
min-sum, LLR-based path metrics, no node merging and no pruning on CRC
bits.  At the end the smallest-metric path whose CRC holds (with a listed
RNTI for DCI) wins.  It shares only the code construction with the
fixed-point decoder.
"""

import numpy as np

from . import crc as crcmod
from . import schedule as sch
from .scl import MODE_DCI, MODE_RAW, STATUS_FOUND, STATUS_NOT_FOUND, Result

PC_REGISTER = 5
SHORTENED_LLR = 1.0e4


def boxplus_exact(a, b):
    sign = np.where((a < 0) ^ (b < 0), -1.0, 1.0)
    return (sign * np.minimum(np.abs(a), np.abs(b))
            + np.log1p(np.exp(-np.abs(a + b)))
            - np.log1p(np.exp(-np.abs(a - b))))


def boxplus_minsum(a, b):
    sign = np.where((a < 0) ^ (b < 0), -1.0, 1.0)
    return sign * np.minimum(np.abs(a), np.abs(b))


def penalty_exact(llr, bit):
    # ln(1 + exp(-(1 - 2u) L))
    signed = np.where(bit == 1, llr, -llr)
    return np.logaddexp(0.0, signed)


def penalty_minsum(llr, bit):
    return np.where((llr < 0).astype(np.int8) != bit, np.abs(llr), 0.0)


class FloatListDecoder:
    def __init__(self, job, list_size=8, exact=True):
        self.job = job
        self.size = list_size
        self.n = job.n
        self.boxplus = boxplus_exact if exact else boxplus_minsum
        self.penalty = penalty_exact if exact else penalty_minsum
        self.rows = [job.row(t) for t in range(job.n_total)]

    def ancestry(self, mark):
        current = np.arange(len(self.pm))
        for parents in reversed(self.log[mark:]):
            current = parents[current]
        return current

    def node(self, stage, first, alpha):
        if stage == 0:
            return self.leaf(first, alpha[:, 0])
        half = 1 << (stage - 1)
        mark = len(self.log)
        left = self.node(stage - 1, first,
                         self.boxplus(alpha[:, :half], alpha[:, half:]))
        alpha = alpha[self.ancestry(mark)]
        upper = alpha[:, :half]
        lower = alpha[:, half:]
        mark = len(self.log)
        right = self.node(stage - 1, first + half,
                          lower + np.where(left == 1, -upper, upper))
        left = left[self.ancestry(mark)]
        return np.concatenate((left ^ right, right), axis=1)

    def leaf(self, t, llr):
        ltype, _ = self.job.leafmap[t]
        count = len(self.pm)
        if ltype == sch.FROZEN:
            self.pm = self.pm + self.penalty(llr, np.zeros(count, dtype=np.int8))
            return np.zeros((count, 1), dtype=np.int8)
        if ltype == sch.PC:
            bits = ((self.z >> (t % PC_REGISTER)) & 1).astype(np.int8)
            self.pm = self.pm + self.penalty(llr, bits)
            self.u[:, t] = bits
            return bits[:, None]

        zero = self.pm + self.penalty(llr, np.zeros(count, dtype=np.int8))
        one = self.pm + self.penalty(llr, np.ones(count, dtype=np.int8))
        metrics = np.concatenate((zero, one))
        order = np.lexsort((np.arange(2 * count), metrics))[:min(self.size, 2 * count)]
        parents = order % count
        bits = (order // count).astype(np.int8)
        self.log.append(parents)
        self.pm = metrics[order]
        self.u = self.u[parents]
        self.u[:, t] = bits
        self.crc = self.crc[parents]
        self.z = self.z[parents]
        crc_part, z_part = self.rows[t]
        ones = bits == 1
        self.crc[ones] ^= crc_part
        self.z[ones] ^= z_part
        return bits[:, None]

    def run(self, llr):
        job = self.job
        llr = np.asarray(llr, dtype=np.float64)
        self.pm = np.zeros(1)
        self.u = np.zeros((1, job.n_total), dtype=np.int8)
        self.crc = np.array([job.crc_init], dtype=np.int64)
        self.z = np.zeros(1, dtype=np.int64)
        self.log = []
        self.node(self.n, 0, llr[None, :])
        return self.select()

    def payload(self, path):
        value = 0
        for t, (ltype, cidx) in enumerate(self.job.leafmap):
            if ltype == sch.PAYLOAD and self.u[path, t]:
                value |= 1 << cidx
        return value

    def select(self):
        job = self.job
        order = np.lexsort((np.arange(len(self.pm)), self.pm))
        for path in order:
            crc = int(self.crc[path])
            if job.mode == MODE_RAW:
                r = 0
            elif job.mode == MODE_DCI:
                unmasked = crc & ((1 << crcmod.RNTI_FIRST) - 1)
                value = crcmod.mask_to_rnti(crc)
                matches = [r for r, rnti in enumerate(job.rntis) if rnti == value]
                r = matches[0] if unmasked == 0 and matches else None
            else:
                r = 0 if crc == 0 else None
            if r is not None:
                return Result(STATUS_FOUND, self.payload(path), float(self.pm[path]), r, int(path))
        return Result(STATUS_NOT_FOUND, 0, 0.0, 0, None)


def decode(job, llr, list_size=8, exact=True):
    return FloatListDecoder(job, list_size, exact).run(llr)

"""Frame-batched forms of the list decoders and the link, for frame error rate runs.

Arrays carry the frame on their first axis and the path on their second.
FixedBatch runs the engine's node schedule with the arithmetic, list rules
and slot assignment of scl.Decoder, FloatBatch follows
floatscl.FloatListDecoder, and Link draws frames through the affine map of
the encoding chain.  The scalar model stays the reference for the engine.
"""

import math

import numpy as np

from . import encoder, ratematch, scramble
from . import schedule as sch
from .scl import (LLR_MAX, MODE_DCI, MODE_RAW, PC_REGISTER, PM_MAX, STATUS_FOUND,
                  STATUS_NOT_FOUND, f_op, g_op)
from .floatscl import boxplus_exact, boxplus_minsum, penalty_exact, penalty_minsum
from . import nr
from .crc import RNTI_BITS, RNTI_FIRST

WORD = 64


def payload_words(bits):
    """(frames, A) bits to (frames, words) uint64, bit j of the payload in word j // 64."""
    frames, a = bits.shape
    words = np.zeros((frames, (a + WORD - 1) // WORD), dtype=np.uint64)
    for j in range(a):
        words[:, j // WORD] |= bits[:, j].astype(np.uint64) << np.uint64(j % WORD)
    return words


def words_to_int(words):
    return sum(int(w) << (WORD * i) for i, w in enumerate(words))


def residual_rnti(crc):
    value = np.zeros_like(crc)
    for i in range(RNTI_BITS):
        value |= ((crc >> (RNTI_FIRST + i)) & 1) << (RNTI_BITS - 1 - i)
    return value


def polar_transform(x):
    out = x.copy()
    size = out.shape[-1]
    half = 1
    while half < size:
        view = out.reshape(out.shape[:-1] + (size // (2 * half), 2, half))
        view[..., 0, :] ^= view[..., 1, :]
        half *= 2
    return out


class Leaves:
    """Per-leaf type, payload bit and state rows of a job."""

    def __init__(self, job):
        self.type = [t for t, _ in job.leafmap]
        self.cidx = [c for _, c in job.leafmap]
        self.rows = [job.row(t) for t in range(job.n_total)]
        self.a = job.a


class Outcome:
    def __init__(self, status, payload, metric, rnti_index, winner):
        self.status = status
        self.payload = payload
        self.metric = metric
        self.rnti_index = rnti_index
        self.winner = winner


def pass_index(job, crc, failed):
    """(frames, paths) RNTI index of a passing path, -1 where the path fails."""
    passing = ~failed
    if job.mode == MODE_DCI:
        value = residual_rnti(crc)
        index = np.full(crc.shape, -1, dtype=np.int64)
        for r in reversed(range(len(job.rntis))):
            index = np.where(value == job.rntis[r], r, index)
        return np.where(passing, index, -1)
    return np.where(passing & (crc == 0), 0, -1)


class FixedBatch:
    def __init__(self, job, list_size=8, program=None):
        if job.mode == MODE_RAW:
            raise ValueError("RAW jobs are decoded by the scalar model")
        self.job = job
        self.size = list_size
        self.n = job.n
        self.program = program if program is not None else sch.decompose(job.leafmap)
        self.leaves = Leaves(job)
        self.words = (job.a + WORD - 1) // WORD

    # state access

    def read(self, level, stage):
        phys, index = level[stage]
        return phys[self.frame, index]

    def write(self, level, stage, value):
        if value.shape[1] == 1:
            level[stage] = (value, np.zeros((self.frames, self.size), dtype=np.intp))
        else:
            level[stage] = (value, self.identity)

    def llrs(self, stage):
        if stage == self.n:
            return self.channel[:, None, :]
        return self.read(self.alpha, stage)

    def store_codeword(self, stage, first, x):
        x = x.astype(np.int8)
        if stage == self.n or not (first >> stage) & 1:
            self.write(self.left, stage, x)
        else:
            self.write(self.right, stage, x)

    # metric steps

    def normalize(self):
        low = self.pm[:, :self.count].min(axis=1, keepdims=True)
        self.pm = self.pm - low

    def update(self, delta):
        self.pm = np.minimum(self.pm + delta, PM_MAX)
        self.normalize()

    def split(self, pen0, pen1):
        size = self.size
        count = self.count
        frames = self.frames
        metric = np.full((frames, 2 * size), PM_MAX + 1, dtype=np.int32)
        metric[:, 0:2 * count:2] = np.minimum(self.pm + pen0, PM_MAX)[:, :count]
        metric[:, 1:2 * count:2] = np.minimum(self.pm + pen1, PM_MAX)[:, :count]
        order = np.argsort(metric, axis=1, kind="stable")
        kept = np.zeros((frames, 2 * size), dtype=bool)
        np.put_along_axis(kept, order[:, :min(size, 2 * count)], True, axis=1)
        zero = kept[:, 0::2]
        one = kept[:, 1::2]
        both = zero & one
        neither = ~(zero | one)

        parent = np.broadcast_to(np.arange(size), (frames, size)).copy()
        branch = np.where(zero, 0, 1).astype(np.int8)
        free = np.argsort(~neither, axis=1, kind="stable")
        extra = np.argsort(~both, axis=1, kind="stable")
        pairs = np.minimum(neither.sum(axis=1), both.sum(axis=1))
        rows, k = np.nonzero(np.arange(size)[None, :] < pairs[:, None])
        parent[rows, free[rows, k]] = extra[rows, k]
        branch[rows, free[rows, k]] = 1

        self.pm = np.take_along_axis(metric, 2 * parent + branch, axis=1)
        self.gather(parent)
        self.count = min(size, 2 * count)
        self.normalize()
        return branch

    def gather(self, parent):
        frame = self.frame
        for level in (self.alpha, self.left, self.right):
            for stage, entry in enumerate(level):
                if entry is not None:
                    level[stage] = (entry[0], np.take_along_axis(entry[1], parent, axis=1))
        self.failed = self.failed[frame, parent]
        self.crc = self.crc[frame, parent]
        self.z = self.z[frame, parent]
        self.payload = self.payload[frame, parent]
        if self.node is not None:
            self.node = {key: value[frame, parent] for key, value in self.node.items()}

    # leaf folding

    def fold_leaf(self, leaf, bits):
        leaves = self.leaves
        ltype = leaves.type[leaf]
        if ltype in (sch.FROZEN, sch.PC):
            return
        ones = bits.astype(bool)
        crc_part, z_part = leaves.rows[leaf]
        cidx = leaves.cidx[leaf]
        self.crc = self.crc ^ np.where(ones, crc_part, 0)
        self.z = self.z ^ np.where(ones, z_part, 0)
        if cidx < leaves.a:
            self.payload[:, :, cidx // WORD] |= ones.astype(np.uint64) << np.uint64(cidx % WORD)
        if ltype == sch.CRC:
            self.failed = self.failed | ((self.crc >> (cidx - leaves.a)) & 1).astype(bool)

    def finish_node(self, instr):
        x = self.node["x"]
        self.node = None
        u = polar_transform(x)
        for offset in range(x.shape[-1]):
            self.fold_leaf(instr.leaf + offset, u[..., offset])
        self.store_codeword(instr.stage, instr.leaf, x)

    # instructions

    def op_f(self, instr):
        half = 1 << (instr.stage - 1)
        source = self.llrs(instr.stage)
        self.write(self.alpha, instr.stage - 1, f_op(source[..., :half], source[..., half:]))

    def op_g(self, instr):
        half = 1 << (instr.stage - 1)
        source = self.llrs(instr.stage)
        bits = self.read(self.left, instr.stage - 1)
        self.write(self.alpha, instr.stage - 1, g_op(source[..., :half], source[..., half:], bits))

    def op_c(self, instr):
        below = instr.stage - 1
        left = self.read(self.left, below)
        right = self.read(self.right, below)
        self.store_codeword(instr.stage, instr.leaf, np.concatenate((left ^ right, right), axis=-1))

    def op_r0(self, instr):
        source = self.llrs(instr.stage)
        self.update(-np.minimum(source, 0).sum(axis=-1))
        zeros = np.zeros((self.frames, 1, 1 << instr.stage), dtype=np.int8)
        self.store_codeword(instr.stage, instr.leaf, zeros)

    def op_pc(self, instr):
        alpha = self.llrs(0)[..., 0]
        bits = (self.z >> (instr.leaf % PC_REGISTER)) & 1
        self.update(np.where(bits != (alpha < 0), np.abs(alpha), 0))
        self.store_codeword(0, instr.leaf, bits[..., None])

    def op_leaf(self, instr):
        alpha = self.llrs(0)[..., 0]
        h = alpha < 0
        magnitude = np.abs(alpha)
        branch = self.split(np.where(h, magnitude, 0), np.where(h, 0, magnitude))
        self.fold_leaf(instr.leaf, branch)
        self.store_codeword(0, instr.leaf, branch[..., None])

    def op_rep(self, instr):
        source = self.llrs(instr.stage)
        branch = self.split(-np.minimum(source, 0).sum(axis=-1), np.maximum(source, 0).sum(axis=-1))
        width = 1 << instr.stage
        self.node = {"x": np.repeat(branch[..., None], width, axis=-1)}
        self.finish_node(instr)

    def node_arrays(self, stage):
        source = np.broadcast_to(self.llrs(stage), (self.frames, self.size, 1 << stage))
        h = (source < 0).astype(np.int8)
        return h, np.abs(source).astype(np.int32)

    def op_r1(self, instr):
        h, mag = self.node_arrays(instr.stage)
        self.node = {"x": h.copy(), "h": h, "mag": mag}
        for j in range(1 << instr.stage):
            node = self.node
            hj = node["h"][..., j].astype(bool)
            magj = node["mag"][..., j]
            branch = self.split(np.where(hj, magj, 0), np.where(hj, 0, magj))
            self.node["x"][..., j] = branch
        self.finish_node(instr)

    def op_spc(self, instr):
        h, mag = self.node_arrays(instr.stage)
        frame = self.frame
        path = np.arange(self.size)[None, :]
        m = np.argmin(mag, axis=-1)
        x = h.copy()
        parity = (h.sum(axis=-1, dtype=np.int32) & 1).astype(np.int8)
        x[frame, path, m] ^= parity
        self.node = {"x": x, "h": h, "mag": mag, "m": m}
        self.update(np.where(parity == 1, mag[frame, path, m], 0))

        for step in range((1 << instr.stage) - 1):
            node = self.node
            m = node["m"]
            j = np.where(step < m, step, step + 1)
            magj = node["mag"][frame, path, j]
            magm = node["mag"][frame, path, m]
            same = node["x"][frame, path, m] == node["h"][frame, path, m]
            flip = np.where(same, magj + magm, magj - magm)
            hj = node["h"][frame, path, j]
            branch = self.split(np.where(hj == 0, 0, flip), np.where(hj == 1, 0, flip))

            node = self.node
            m = node["m"]
            j = np.where(step < m, step, step + 1)
            change = branch != node["h"][frame, path, j]
            node["x"][frame, path, j] = np.where(change, branch, node["x"][frame, path, j])
            node["x"][frame, path, m] ^= change.astype(np.int8)
        self.finish_node(instr)

    # decode

    def run(self, channel):
        channel = np.asarray(channel, dtype=np.int32)
        if channel.shape[1] != self.job.n_total:
            raise ValueError("channel length %d, code length %d"
                             % (channel.shape[1], self.job.n_total))
        if channel.min() < -128 or channel.max() > 127:
            raise ValueError("channel LLR outside the 8-bit range")
        frames = channel.shape[0]
        size = self.size
        self.frames = frames
        self.channel = channel
        self.frame = np.arange(frames)[:, None]
        self.identity = np.broadcast_to(np.arange(size), (frames, size))
        self.alpha = [None] * self.n
        self.left = [None] * (self.n + 1)
        self.right = [None] * (self.n + 1)
        self.pm = np.zeros((frames, size), dtype=np.int32)
        self.failed = np.zeros((frames, size), dtype=bool)
        self.crc = np.full((frames, size), self.job.crc_init, dtype=np.int64)
        self.z = np.zeros((frames, size), dtype=np.int64)
        self.payload = np.zeros((frames, size, self.words), dtype=np.uint64)
        self.node = None
        self.count = 1

        handlers = {
            sch.OP_F: self.op_f,
            sch.OP_G: self.op_g,
            sch.OP_C: self.op_c,
            sch.OP_R0: self.op_r0,
            sch.OP_PC: self.op_pc,
            sch.OP_LEAF: self.op_leaf,
            sch.OP_REP: self.op_rep,
            sch.OP_R1: self.op_r1,
            sch.OP_SPC: self.op_spc,
        }
        for instr in self.program:
            if instr.op == sch.OP_END:
                break
            handlers[instr.op](instr)
        else:
            raise ValueError("schedule has no END")
        return self.finish()

    def finish(self):
        count = self.count
        index = pass_index(self.job, self.crc[:, :count], self.failed[:, :count])
        passing = index >= 0
        key = np.where(passing, self.pm[:, :count] * count + np.arange(count), np.iinfo(np.int64).max)
        winner = np.argmin(key, axis=1)
        rows = np.arange(self.frames)
        found = passing[rows, winner]
        status = np.where(found, STATUS_FOUND, STATUS_NOT_FOUND)
        payload = np.where(found[:, None], self.payload[rows, winner], np.uint64(0))
        metric = np.where(found, self.pm[rows, winner], 0)
        rnti_index = np.where(found, index[rows, winner], 0)
        return Outcome(status, payload, metric, rnti_index, np.where(found, winner, -1))


class FloatBatch:
    def __init__(self, job, list_size=8, exact=True):
        self.job = job
        self.size = list_size
        self.n = job.n
        self.boxplus = boxplus_exact if exact else boxplus_minsum
        self.penalty = penalty_exact if exact else penalty_minsum
        self.leaves = Leaves(job)
        self.words = (job.a + WORD - 1) // WORD

    def ancestry(self, mark):
        current = np.broadcast_to(np.arange(self.pm.shape[1]), self.pm.shape)
        for parents in reversed(self.log[mark:]):
            current = np.take_along_axis(parents, current, axis=1)
        return current[..., None]

    def node(self, stage, first, alpha):
        if stage == 0:
            return self.leaf(first, alpha[..., 0])
        half = 1 << (stage - 1)
        mark = len(self.log)
        left = self.node(stage - 1, first, self.boxplus(alpha[..., :half], alpha[..., half:]))
        alpha = np.take_along_axis(alpha, self.ancestry(mark), axis=1)
        upper = alpha[..., :half]
        lower = alpha[..., half:]
        mark = len(self.log)
        right = self.node(stage - 1, first + half, lower + np.where(left == 1, -upper, upper))
        left = np.take_along_axis(left, self.ancestry(mark), axis=1)
        return np.concatenate((left ^ right, right), axis=-1)

    def leaf(self, t, llr):
        leaves = self.leaves
        ltype = leaves.type[t]
        if ltype == sch.FROZEN:
            zeros = np.zeros(self.pm.shape, dtype=np.int8)
            self.pm = self.pm + self.penalty(llr, zeros)
            return zeros[..., None]
        if ltype == sch.PC:
            bits = ((self.z >> (t % PC_REGISTER)) & 1).astype(np.int8)
            self.pm = self.pm + self.penalty(llr, bits)
            return bits[..., None]

        count = self.pm.shape[1]
        zero = self.pm + self.penalty(llr, np.zeros(self.pm.shape, dtype=np.int8))
        one = self.pm + self.penalty(llr, np.ones(self.pm.shape, dtype=np.int8))
        metrics = np.concatenate((zero, one), axis=1)
        order = np.argsort(metrics, axis=1, kind="stable")[:, :min(self.size, 2 * count)]
        parents = order % count
        bits = (order // count).astype(np.int8)
        self.log.append(parents)
        self.pm = np.take_along_axis(metrics, order, axis=1)
        self.crc = np.take_along_axis(self.crc, parents, axis=1)
        self.z = np.take_along_axis(self.z, parents, axis=1)
        self.payload = np.take_along_axis(self.payload, parents[..., None], axis=1)
        ones = bits == 1
        crc_part, z_part = leaves.rows[t]
        self.crc = self.crc ^ np.where(ones, crc_part, 0)
        self.z = self.z ^ np.where(ones, z_part, 0)
        cidx = leaves.cidx[t]
        if ltype == sch.PAYLOAD:
            self.payload[..., cidx // WORD] |= ones.astype(np.uint64) << np.uint64(cidx % WORD)
        return bits[..., None]

    def run(self, llr):
        llr = np.asarray(llr, dtype=np.float64)
        frames = llr.shape[0]
        self.pm = np.zeros((frames, 1))
        self.crc = np.full((frames, 1), self.job.crc_init, dtype=np.int64)
        self.z = np.zeros((frames, 1), dtype=np.int64)
        self.payload = np.zeros((frames, 1, self.words), dtype=np.uint64)
        self.log = []
        self.node(self.n, 0, llr[:, None, :])
        return self.select()

    def select(self):
        job = self.job
        frames, count = self.pm.shape
        if job.mode == MODE_DCI:
            unmasked = (self.crc & ((1 << RNTI_FIRST) - 1)) == 0
            index = pass_index(job, self.crc, ~unmasked)
        else:
            index = pass_index(job, self.crc, np.zeros(self.crc.shape, dtype=bool))
        order = np.argsort(self.pm, axis=1, kind="stable")
        ranked = np.take_along_axis(index, order, axis=1) >= 0
        rows = np.arange(frames)
        first = np.argmax(ranked, axis=1)
        found = ranked[rows, first]
        winner = order[rows, first]
        status = np.where(found, STATUS_FOUND, STATUS_NOT_FOUND)
        payload = np.where(found[:, None], self.payload[rows, winner], np.uint64(0))
        metric = np.where(found, self.pm[rows, winner], 0.0)
        rnti_index = np.where(found, index[rows, winner], 0)
        return Outcome(status, payload, metric, rnti_index, np.where(found, winner, -1))


class Link:
    """QPSK over AWGN for one code, many frames at a time.

    The encoding chain with scrambling is affine over GF(2), so a frame's
    bits are the zero payload's bits XOR the rows of its set payload bits.
    A soft value is nominal +-1 plus Gaussian noise of variance N0, the
    statistics of channel.qpsk_awgn after its scaling by sqrt(2), drawn in
    a different order.
    """

    def __init__(self, code, rnti=None, c_init=None):
        self.code = code
        self.c_init = c_init
        zero = np.array(encoder.encode(code, [0] * code.A, rnti), dtype=np.uint8)
        rows = []
        for j in range(code.A):
            unit = [0] * code.A
            unit[j] = 1
            rows.append(np.array(encoder.encode(code, unit, rnti), dtype=np.uint8) ^ zero)
        self.rows = np.array(rows, dtype=np.int32).reshape(code.A, code.E)
        if c_init is not None:
            self.flips = np.array(scramble.gold(c_init, code.E), dtype=np.uint8)
            zero = zero ^ self.flips
        else:
            self.flips = np.zeros(code.E, dtype=np.uint8)
        self.zero = zero
        self.deinterleave = None
        if code.interleave_coded:
            self.deinterleave = np.array(ratematch.coded_interleaver_pattern(code.E))
        self.subblock = np.array(code.subblock)

    def bits(self, payload):
        return ((payload.astype(np.int32) @ self.rows) & 1).astype(np.uint8) ^ self.zero

    def frames(self, count, es_n0_db, rng):
        """(payload bits, sent bits, normalized soft values) of count frames."""
        payload = rng.integers(0, 2, (count, self.code.A)).astype(np.uint8)
        bits = self.bits(payload)
        n0 = 10.0 ** (-es_n0_db / 10.0)
        soft = (1.0 - 2.0 * bits) + math.sqrt(n0) * rng.standard_normal(bits.shape)
        return payload, bits, soft

    def order(self, values):
        """Descrambled and coded-bit deinterleaved values in e order."""
        values = np.where(self.flips.astype(bool), -values, values)
        if self.deinterleave is not None:
            e = np.empty_like(values)
            e[:, self.deinterleave] = values
            values = e
        return values

    def natural(self, y):
        d = np.empty_like(y)
        d[:, self.subblock] = y
        return d

    def recover_fixed(self, received):
        """The engine's channel buffers from 6-bit LLRs (ratematch.rate_recover)."""
        code = self.code
        values = self.order(np.asarray(received, dtype=np.int32))
        saturate = lambda v: np.clip(v, -LLR_MAX, LLR_MAX)
        if code.rate == nr.RATE_NONE:
            return saturate(values)
        N = code.N
        E = code.E
        frames = values.shape[0]
        if code.rate == nr.RATE_REPETITION:
            y = np.zeros((frames, N), dtype=np.int32)
            for start in range(0, E, N):
                width = min(N, E - start)
                y[:, :width] = saturate(y[:, :width] + values[:, start:start + width])
        elif code.rate == nr.RATE_PUNCTURING:
            y = np.concatenate((np.full((frames, N - E), ratematch.LLR_PUNCTURED, dtype=np.int32),
                                saturate(values)), axis=1)
        else:
            y = np.concatenate((saturate(values),
                                np.full((frames, N - E), ratematch.LLR_SHORTENED, dtype=np.int32)),
                               axis=1)
        return self.natural(y)

    def recover_float(self, llr):
        """channel.recover_float for many frames."""
        code = self.code
        values = self.order(np.asarray(llr, dtype=np.float64))
        if code.rate == nr.RATE_NONE:
            return values
        N = code.N
        E = code.E
        frames = values.shape[0]
        if code.rate == nr.RATE_REPETITION:
            y = np.zeros((frames, N))
            for start in range(0, E, N):
                width = min(N, E - start)
                y[:, :width] += values[:, start:start + width]
        elif code.rate == nr.RATE_PUNCTURING:
            y = np.concatenate((np.zeros((frames, N - E)), values), axis=1)
        else:
            y = np.concatenate((values, np.full((frames, N - E), 1.0e4)), axis=1)
        return self.natural(y)

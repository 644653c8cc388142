"""Fixed-point list decoder that runs the engine's own node schedule.

The arithmetic, list rules and decision order are the engine's, so the
payload, status, metric and RNTI index are bit-exact expectations for it.
"""

from dataclasses import dataclass, field
from typing import List, Optional

import numpy as np

from . import crc as crcmod
from . import schedule as sch

LLR_MAX = 127
PM_MAX = 4095
PC_REGISTER = 5

MODE_DCI = 0
MODE_BCH = 1
MODE_UCI = 2
MODE_RAW = 3

STATUS_FOUND = 0
STATUS_NOT_FOUND = 1


@dataclass
class Job:
    """Everything the engine holds for one decode besides the channel LLRs."""
    mode: int
    a: int
    crc_len: int
    crc_init: int
    crc_rows: List[int]
    leafmap: list
    rntis: List[int] = field(default_factory=list)

    @property
    def n_total(self):
        return len(self.leafmap)

    @property
    def n(self):
        return len(self.leafmap).bit_length() - 1

    @property
    def k(self):
        return sch.info_count(self.leafmap)

    def row(self, leaf):
        """(crc part, z part) that a decided 1 at this leaf XORs into the state."""
        ltype, cidx = self.leafmap[leaf]
        z_part = 1 << (leaf % PC_REGISTER)
        if ltype == sch.PAYLOAD:
            crc_part = self.crc_rows[cidx] if self.crc_len else 0
        elif ltype in (sch.CRC, sch.CRC_MASKED):
            crc_part = 1 << (cidx - self.a)
        else:
            return 0, 0
        return crc_part, z_part


def job_from_code(code, rntis=()):
    mode = int(code.mode)
    rows = [code.crc_row(j) for j in range(code.A)] if code.crc_len else [0] * code.A
    rnti_list = [int(r) for r in rntis] if mode == MODE_DCI else []
    if mode == MODE_DCI and not rnti_list:
        raise ValueError("a DCI job needs at least one RNTI")
    if len(rnti_list) > 4:
        raise ValueError("at most four RNTIs per job")
    return Job(mode=mode, a=code.A, crc_len=code.crc_len, crc_init=code.crc_init,
               crc_rows=rows, leafmap=[(int(t), int(c)) for t, c in code.leafmap],
               rntis=rnti_list)


@dataclass
class Result:
    status: int
    payload: int
    metric: int
    rnti_index: int
    winner: Optional[int] = None
    trace: Optional[list] = None
    slots: Optional[list] = None


def sat(values):
    return np.minimum(np.maximum(values, -LLR_MAX), LLR_MAX)


def f_op(upper, lower):
    magnitude = np.minimum(np.abs(upper), np.abs(lower))
    negative = (upper < 0) ^ (lower < 0)
    return sat(np.where(negative, -magnitude, magnitude))


def g_op(upper, lower, bits):
    return sat(lower + np.where(bits.astype(bool), -upper, upper))


def hard(values):
    return (np.asarray(values) < 0).astype(np.int8)


def polar_transform(bits):
    """x * G_(2^s) with G = F^(kron s), F = [[1, 0], [1, 1]]; its own inverse."""
    out = np.array(bits, dtype=np.int8)
    size = len(out)
    half = 1
    while half < size:
        view = out.reshape(-1, 2 * half)
        view[:, :half] ^= view[:, half:]
        half *= 2
    return out


class Slot:
    __slots__ = ("pm", "failed", "crc", "z", "creg", "alpha", "left", "right",
                 "node")

    def __init__(self, n, crc_init):
        self.pm = 0
        self.failed = False
        self.crc = crc_init
        self.z = 0
        self.creg = 0
        self.alpha = [None] * n
        self.left = [None] * (n + 1)
        self.right = [None] * (n + 1)
        self.node = None

    def clone(self):
        other = Slot.__new__(Slot)
        other.pm = self.pm
        other.failed = self.failed
        other.crc = self.crc
        other.z = self.z
        other.creg = self.creg
        # stage arrays are replaced, never written in place, so sharing is a lazy copy
        other.alpha = list(self.alpha)
        other.left = list(self.left)
        other.right = list(self.right)
        other.node = None if self.node is None else self.node.clone()
        return other


class NodeState:
    __slots__ = ("x", "h", "mag", "m")

    def __init__(self, x, h, mag, m=-1):
        self.x = x
        self.h = h
        self.mag = mag
        self.m = m

    def clone(self):
        return NodeState(list(self.x), self.h, self.mag, self.m)


class Decoder:
    def __init__(self, job, list_size, trace=False):
        if list_size < 1:
            raise ValueError("list size must be positive")
        self.job = job
        self.size = list_size
        self.n = job.n
        self.tracing = trace
        self.trace = [] if trace else None
        self.splits = 0

    # state access

    def llrs(self, slot, stage):
        if stage == self.n:
            return self.channel
        return slot.alpha[stage]

    def live(self):
        return [index for index, slot in enumerate(self.slots) if slot is not None]

    def store_codeword(self, slot, stage, first, x):
        x = np.asarray(x, dtype=np.int8)
        if stage == self.n:
            slot.left[stage] = x
        elif (first >> stage) & 1:
            slot.right[stage] = x
        else:
            slot.left[stage] = x

    # metric steps

    def normalize(self):
        live = self.live()
        low = min(self.slots[index].pm for index in live)
        for index in live:
            self.slots[index].pm -= low

    def update(self, deltas):
        for index, delta in deltas.items():
            slot = self.slots[index]
            slot.pm = min(slot.pm + int(delta), PM_MAX)
        self.normalize()

    def split(self, penalties, apply):
        """One list decision: penalties[l] = (pen0, pen1); apply(slot, branch, parent)."""
        self.splits += 1
        candidates = []
        for index in self.live():
            pm = self.slots[index].pm
            for branch in (0, 1):
                metric = min(pm + int(penalties[index][branch]), PM_MAX)
                candidates.append((metric, 2 * index + branch))
        candidates.sort()
        kept = candidates[:self.size]
        metric_of = {cand: metric for metric, cand in kept}

        assign = [None] * self.size
        extras = []
        for parent in range(self.size):
            zero = 2 * parent in metric_of
            one = 2 * parent + 1 in metric_of
            if zero:
                assign[parent] = (parent, 0)
                if one:
                    extras.append(2 * parent + 1)
            elif one:
                assign[parent] = (parent, 1)
        free = [index for index in range(self.size) if assign[index] is None]
        for cand, index in zip(sorted(extras), free):
            assign[index] = (cand >> 1, 1)

        old = self.slots
        fresh = [None] * self.size
        for index, entry in enumerate(assign):
            if entry is None:
                continue
            parent, branch = entry
            fresh[index] = old[parent] if index == parent else old[parent].clone()
        for index, entry in enumerate(assign):
            if entry is None:
                continue
            parent, branch = entry
            slot = fresh[index]
            slot.pm = metric_of[2 * parent + branch]
            apply(slot, branch, parent)
        self.slots = fresh
        self.normalize()
        if self.tracing:
            self.trace.append(("sel", list(assign)))

    # leaf folding

    def fold_leaf(self, slot, leaf, bit):
        ltype, cidx = self.job.leafmap[leaf]
        if ltype == sch.FROZEN:
            if bit:
                raise AssertionError("frozen leaf %d decided as 1" % leaf)
            return
        if ltype == sch.PC:
            return
        if bit:
            crc_part, z_part = self.job.row(leaf)
            slot.crc ^= crc_part
            slot.z ^= z_part
            slot.creg |= 1 << cidx
        if ltype == sch.CRC:
            k = cidx - self.job.a
            if (slot.crc >> k) & 1:
                slot.failed = True

    def fold_node(self, slot, first, x):
        u = polar_transform(x)
        for offset, bit in enumerate(u):
            self.fold_leaf(slot, first + offset, int(bit))

    # instructions

    def op_f(self, instr):
        half = 1 << (instr.stage - 1)
        for index in self.live():
            slot = self.slots[index]
            source = self.llrs(slot, instr.stage)
            slot.alpha[instr.stage - 1] = f_op(source[:half], source[half:])

    def op_g(self, instr):
        half = 1 << (instr.stage - 1)
        for index in self.live():
            slot = self.slots[index]
            source = self.llrs(slot, instr.stage)
            slot.alpha[instr.stage - 1] = g_op(source[:half], source[half:],
                                               slot.left[instr.stage - 1])

    def op_c(self, instr):
        below = instr.stage - 1
        for index in self.live():
            slot = self.slots[index]
            x = np.concatenate((slot.left[below] ^ slot.right[below], slot.right[below]))
            self.store_codeword(slot, instr.stage, instr.leaf, x)

    def op_r0(self, instr):
        deltas = {}
        for index in self.live():
            alpha = self.llrs(self.slots[index], instr.stage)
            deltas[index] = int(-alpha[alpha < 0].sum())
        self.update(deltas)
        zeros = np.zeros(1 << instr.stage, dtype=np.int8)
        for index in self.live():
            self.store_codeword(self.slots[index], instr.stage, instr.leaf, zeros)

    def op_pc(self, instr):
        leaf = instr.leaf
        deltas = {}
        bits = {}
        for index in self.live():
            slot = self.slots[index]
            alpha = int(self.llrs(slot, 0)[0])
            bit = (slot.z >> (leaf % PC_REGISTER)) & 1
            bits[index] = bit
            deltas[index] = abs(alpha) if bit != int(alpha < 0) else 0
        self.update(deltas)
        for index in self.live():
            self.store_codeword(self.slots[index], 0, leaf, [bits[index]])

    def op_leaf(self, instr):
        leaf = instr.leaf
        penalties = {}
        for index in self.live():
            alpha = int(self.llrs(self.slots[index], 0)[0])
            h = int(alpha < 0)
            penalties[index] = (abs(alpha) if h != 0 else 0, abs(alpha) if h != 1 else 0)

        def apply(slot, branch, parent):
            self.fold_leaf(slot, leaf, branch)
            self.store_codeword(slot, 0, leaf, [branch])

        self.split(penalties, apply)

    def op_rep(self, instr):
        penalties = {}
        for index in self.live():
            alpha = self.llrs(self.slots[index], instr.stage)
            penalties[index] = (int(-alpha[alpha < 0].sum()), int(alpha[alpha > 0].sum()))

        width = 1 << instr.stage

        def apply(slot, branch, parent):
            slot.node = NodeState([branch] * width, None, None)

        self.split(penalties, apply)
        self.finish_node(instr)

    def op_r1(self, instr):
        for index in self.live():
            slot = self.slots[index]
            alpha = self.llrs(slot, instr.stage)
            h = [int(v) for v in hard(alpha)]
            slot.node = NodeState(list(h), h, [abs(int(v)) for v in alpha])

        for j in range(1 << instr.stage):
            penalties = {}
            for index in self.live():
                node = self.slots[index].node
                h = node.h[j]
                penalties[index] = (node.mag[j] if h != 0 else 0, node.mag[j] if h != 1 else 0)

            def apply(slot, branch, parent, j=j):
                slot.node.x[j] = branch

            self.split(penalties, apply)
        self.finish_node(instr)

    def op_spc(self, instr):
        deltas = {}
        for index in self.live():
            slot = self.slots[index]
            alpha = self.llrs(slot, instr.stage)
            h = [int(v) for v in hard(alpha)]
            mag = [abs(int(v)) for v in alpha]
            m = min(range(len(mag)), key=lambda i: (mag[i], i))
            x = list(h)
            parity = sum(h) & 1
            if parity:
                x[m] = 1 - h[m]
                deltas[index] = mag[m]
            else:
                deltas[index] = 0
            slot.node = NodeState(x, h, mag, m)
        self.update(deltas)

        for step in range((1 << instr.stage) - 1):
            penalties = {}
            for index in self.live():
                node = self.slots[index].node
                j = step if step < node.m else step + 1
                m = node.m
                if node.x[m] == node.h[m]:
                    flip = node.mag[j] + node.mag[m]
                else:
                    flip = node.mag[j] - node.mag[m]
                h = node.h[j]
                penalties[index] = (0 if h == 0 else flip, 0 if h == 1 else flip)

            def apply(slot, branch, parent, step=step):
                node = slot.node
                j = step if step < node.m else step + 1
                if branch != node.h[j]:
                    node.x[j] = branch
                    node.x[node.m] ^= 1

            self.split(penalties, apply)
        self.finish_node(instr)

    def finish_node(self, instr):
        for index in self.live():
            slot = self.slots[index]
            x = slot.node.x
            slot.node = None
            self.fold_node(slot, instr.leaf, x)
            self.store_codeword(slot, instr.stage, instr.leaf, x)

    # decode

    def run(self, channel, program):
        channel = np.asarray(channel, dtype=np.int32)
        if len(channel) != self.job.n_total:
            raise ValueError("channel length %d, code length %d" % (len(channel), self.job.n_total))
        if channel.min() < -128 or channel.max() > 127:
            raise ValueError("channel LLR outside the 8-bit range")
        self.channel = channel
        self.slots = [None] * self.size
        self.slots[0] = Slot(self.n, self.job.crc_init)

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
        ended = False
        for pc, instr in enumerate(program):
            if instr.op == sch.OP_END:
                ended = True
                break
            if self.tracing:
                self.trace.append(("instr", pc, instr))
            handlers[instr.op](instr)
            if self.tracing:
                self.trace.append(("state", self.snapshot()))
        if not ended:
            raise ValueError("schedule has no END")
        return self.finish()

    def snapshot(self):
        state = []
        for slot in self.slots:
            if slot is None:
                state.append(None)
            else:
                state.append((slot.pm, int(slot.failed), slot.crc, slot.z))
        return state

    def residual_rnti(self, slot):
        return crcmod.mask_to_rnti(slot.crc)

    def passes(self, slot):
        """Lowest matching RNTI index, 0 for a passing non-DCI slot, None when it fails."""
        job = self.job
        if slot.failed:
            return None
        if job.mode == MODE_DCI:
            value = self.residual_rnti(slot)
            for r, rnti in enumerate(job.rntis):
                if rnti == value:
                    return r
            return None
        return 0 if slot.crc == 0 else None

    def finish(self):
        job = self.job
        live = self.live()
        payload_mask = (1 << job.a) - 1
        if job.mode == MODE_RAW:
            winner = min(live, key=lambda index: (self.slots[index].pm, index))
            slot = self.slots[winner]
            return Result(STATUS_FOUND, slot.creg & payload_mask, slot.pm, 0, winner,
                          self.trace, self.slots)

        best = None
        for index in live:
            slot = self.slots[index]
            r = self.passes(slot)
            if r is None:
                continue
            key = (slot.pm, index, r)
            if best is None or key < best:
                best = key
        if best is None:
            return Result(STATUS_NOT_FOUND, 0, 0, 0, None, self.trace, self.slots)
        metric, winner, r = best
        slot = self.slots[winner]
        return Result(STATUS_FOUND, slot.creg & payload_mask, metric, r, winner,
                      self.trace, self.slots)


def decode(job, channel, program=None, list_size=8, trace=False):
    if program is None:
        program = sch.decompose(job.leafmap)
    return Decoder(job, list_size, trace).run(channel, program)


def format_trace(trace):
    lines = []
    for entry in trace:
        if entry[0] == "instr":
            _, pc, instr = entry
            lines.append("%4d %08x %s" % (pc, sch.encode_word(instr), sch.format_instr(instr)))
        elif entry[0] == "sel":
            text = " ".join("-" if item is None else "%d.%d" % item for item in entry[1])
            lines.append("    sel parent.branch %s" % text)
        else:
            for index, item in enumerate(entry[1]):
                if item is not None:
                    lines.append("    slot %d pm %4d failed %d crc %06x z %02x"
                                 % ((index,) + item))
    return "\n".join(lines) + "\n"

"""Job-level transaction model of the decode path, from the interface specification.

Descriptors and records are the 64-byte formats seen in memory.  The time
model places every decode job the way the scheduler must: the scheduled decision
cycle from the strobes and ring order, one decision per pop at least C_ADM apart,
the engine with the earliest done, DEADLINE and LATE refusals, the time that a
job refused LATE reserves on its scheduled cycle, and the free-times and the
schedule kept as a busy flag plus a stamp in CYCLE_W-bit serial arithmetic.  The occasion model
follows the storing, drop and watermark release rules, and the decode itself
runs rate recovery and the fixed-point list decoder of scl.py.

Cycle values passed in and out are true (unwrapped) cycle counts since the
end of reset.  The admission arithmetic itself runs modulo 2^CYCLE_W on
flagged stamps and is lifted back to true time, so a fault of the flag rule
shows up as a different answer.
"""

import struct
from dataclasses import dataclass, field
from typing import Dict, List, Optional, Sequence, Tuple

from . import encoder
from . import nr
from . import ratematch
from . import schedule as sch
from . import scl

C_ADM = 4
C_SCH = 32
D_ADM = 4
N_STROBE = 4
STROBE_DELAY = 1
# an LLR beat is taken on the cycle after its handshake
BEAT_DELAY = 1
OCC_BUFFERS = 2
OCC_BUFFER_LLRS = 16384
LLRS_PER_BEAT = 16
LLRS_PER_REG = 18
LLRS_PER_CCE = 108
REGS_PER_CCE = 6
BUDGET_MAX = (1 << 30) - 1
SEQ_BITS = 16
SLOT_BITS = 32
SHIFT_MAX = 274

T_CONS_FIXED = 151
T_CONS_LEAVES_PER_CYCLE = 8
T_CRC_FIXED = 26

DESC_BYTES = 64
RECORD_BYTES = 64
PAYLOAD_BITS = 192

OPCODE_DECODE = 0x01
OPCODE_ENCODE = 0x02

FOUND = 0
NOT_FOUND = 1
DEADLINE = 2
LATE = 3
BAD_DESCRIPTOR = 4
UNSUPPORTED = 5
INPUT_MISSING = 6
INPUT_ERROR = 7
DONE = 8
BUS_ERROR = 9

STATUS_NAMES = {
    FOUND: "FOUND", NOT_FOUND: "NOT_FOUND", DEADLINE: "DEADLINE", LATE: "LATE",
    BAD_DESCRIPTOR: "BAD_DESCRIPTOR", UNSUPPORTED: "UNSUPPORTED",
    INPUT_MISSING: "INPUT_MISSING", INPUT_ERROR: "INPUT_ERROR", DONE: "DONE",
    BUS_ERROR: "BUS_ERROR",
}

# record sources on one cycle enter the ring in this order
RANK_REFUSAL = 0
RANK_ENGINE = 1
RANK_ENCODER = 16

SIZE_CODES = {0: 2, 1: 3, 2: 6}


def _field(value, bits, name):
    value = int(value)
    if not 0 <= value < (1 << bits):
        raise ValueError(f"{name} = {value} does not fit in {bits} bits")
    return value


def words_to_bytes(words):
    return struct.pack("<16I", *words)


def bytes_to_words(data):
    if len(data) != 64:
        raise ValueError(f"a descriptor or record is 64 bytes, got {len(data)}")
    return list(struct.unpack("<16I", data))


# descriptors and records

@dataclass
class DecodeDescriptor:
    mode: int = 0
    a: int = 0
    e: int = 0
    start: int = 0
    budget: int = 0
    occasion: int = 0
    tag: int = 0
    opcode: int = OPCODE_DECODE
    last_of_occasion: bool = False
    descramble: bool = False
    pdcch: bool = False
    rnti_count: int = 0
    rntis: Tuple[int, int, int, int] = (0, 0, 0, 0)
    llr_offset: int = 0
    first_cce: int = 0
    coreset_cces: int = 0
    al_log2: int = 0
    duration: int = 0
    interleaved: bool = False
    bundle: int = 0
    il_size: int = 0
    shift: int = 0
    c_init: int = 0

    def words(self):
        rntis = list(self.rntis) + [0] * (4 - len(self.rntis))
        words = [0] * 16
        words[0] = (_field(self.opcode, 8, "OPCODE") | _field(self.mode, 2, "MODE") << 8
                    | int(bool(self.last_of_occasion)) << 10 | int(bool(self.descramble)) << 11
                    | int(bool(self.pdcch)) << 12 | _field(self.tag, 16, "TAG") << 16)
        words[1] = _field(self.a, 8, "A") | _field(self.e, 14, "E") << 8
        words[2] = _field(self.start, 32, "START")
        words[3] = _field(self.budget, 30, "BUDGET")
        words[4] = _field(self.occasion, 16, "OCCASION") | _field(self.rnti_count, 3, "RNTI_COUNT") << 16
        words[5] = _field(self.llr_offset, 14, "LLR_OFFSET")
        words[6] = (_field(self.first_cce, 8, "FIRST_CCE") | _field(self.coreset_cces, 8, "CORESET_CCES") << 8
                    | _field(self.al_log2, 3, "AL_LOG2") << 16 | _field(self.duration, 2, "DURATION") << 20
                    | int(bool(self.interleaved)) << 22 | _field(self.bundle, 2, "BUNDLE") << 24
                    | _field(self.il_size, 2, "IL_SIZE") << 26)
        words[7] = _field(self.shift, 9, "SHIFT")
        words[8] = _field(self.c_init, 31, "C_INIT")
        words[9] = _field(rntis[0], 16, "RNTI0") | _field(rntis[1], 16, "RNTI1") << 16
        words[10] = _field(rntis[2], 16, "RNTI2") | _field(rntis[3], 16, "RNTI3") << 16
        return words

    def pack(self):
        return words_to_bytes(self.words())

    @classmethod
    def unpack(cls, data):
        w = bytes_to_words(data)
        return cls(opcode=w[0] & 0xFF, mode=(w[0] >> 8) & 3, last_of_occasion=bool(w[0] >> 10 & 1),
                   descramble=bool(w[0] >> 11 & 1), pdcch=bool(w[0] >> 12 & 1), tag=w[0] >> 16,
                   a=w[1] & 0xFF, e=(w[1] >> 8) & 0x3FFF, start=w[2], budget=w[3] & BUDGET_MAX,
                   occasion=w[4] & 0xFFFF, rnti_count=(w[4] >> 16) & 7, llr_offset=w[5] & 0x3FFF,
                   first_cce=w[6] & 0xFF, coreset_cces=(w[6] >> 8) & 0xFF, al_log2=(w[6] >> 16) & 7,
                   duration=(w[6] >> 20) & 3, interleaved=bool(w[6] >> 22 & 1),
                   bundle=(w[6] >> 24) & 3, il_size=(w[6] >> 26) & 3, shift=w[7] & 0x1FF,
                   c_init=w[8] & 0x7FFFFFFF,
                   rntis=(w[9] & 0xFFFF, w[9] >> 16, w[10] & 0xFFFF, w[10] >> 16))

    @property
    def rnti_list(self):
        return list(self.rntis[:self.rnti_count])


@dataclass
class EncodeDescriptor:
    mode: int = 0
    a: int = 0
    e: int = 0
    start: int = 0
    latest_start: int = 0
    payload_address: int = 0
    rnti: int = 0
    tag: int = 0
    opcode: int = OPCODE_ENCODE

    def words(self):
        words = [0] * 16
        words[0] = _field(self.opcode, 8, "OPCODE") | _field(self.mode, 2, "MODE") << 8 \
            | _field(self.tag, 16, "TAG") << 16
        words[1] = _field(self.a, 8, "A") | _field(self.e, 14, "E") << 8
        words[2] = _field(self.start, 32, "START")
        words[3] = _field(self.latest_start, 30, "LATEST_START")
        address = _field(self.payload_address, 64, "PAYLOAD")
        words[4] = address & 0xFFFFFFFF
        words[5] = address >> 32
        words[6] = _field(self.rnti, 16, "RNTI")
        return words

    def pack(self):
        return words_to_bytes(self.words())


@dataclass
class Record:
    status: int
    tag: int = 0
    kind: int = 0
    crc_ok: int = 0
    rnti_index: int = 0
    engine: int = 0
    metric: int = 0
    tick_slot: int = 0
    predicted: int = 0
    observed: int = 0
    done_slot: int = 0
    start_offset: int = 0
    payload: int = 0

    def words(self):
        words = [0] * 16
        words[0] = (_field(self.status, 4, "STATUS") | _field(self.kind, 1, "KIND") << 4
                    | _field(self.crc_ok, 1, "CRC_OK") << 5 | _field(self.rnti_index, 2, "RNTI_INDEX") << 6
                    | _field(self.engine, 2, "ENGINE") << 8 | _field(self.tag, 16, "TAG") << 16)
        words[1] = _field(self.metric, 12, "METRIC")
        words[2] = _field(self.tick_slot, 32, "TICK_SLOT")
        words[3] = _field(self.predicted, 32, "PREDICTED")
        words[4] = _field(self.observed, 32, "OBSERVED")
        words[5] = _field(self.done_slot, 32, "DONE_SLOT")
        words[6] = _field(self.start_offset, 32, "START_OFFSET")
        payload = _field(self.payload, PAYLOAD_BITS, "PAYLOAD")
        for i in range(6):
            words[8 + i] = (payload >> (32 * i)) & 0xFFFFFFFF
        return words

    def pack(self):
        return words_to_bytes(self.words())

    @classmethod
    def unpack(cls, data):
        w = bytes_to_words(data)
        payload = sum(w[8 + i] << (32 * i) for i in range(6))
        return cls(status=w[0] & 0xF, kind=(w[0] >> 4) & 1, crc_ok=(w[0] >> 5) & 1,
                   rnti_index=(w[0] >> 6) & 3, engine=(w[0] >> 8) & 3, tag=w[0] >> 16,
                   metric=w[1] & 0xFFF, tick_slot=w[2], predicted=w[3], observed=w[4],
                   done_slot=w[5], start_offset=w[6], payload=payload)


# ring indices

def ring_count(producer, consumer):
    return (producer - consumer) % (1 << 16)


def ring_slot(index, size_log):
    return index % (1 << size_log)


def doorbell_legal(value, producer, consumer, size_log):
    """A producer write D is legal when (P - C) <= (D - C) <= 2^S, all mod 2^16."""
    return ring_count(producer, consumer) <= ring_count(value, consumer) <= (1 << size_log)


def completion_consumer_legal(value, producer, consumer):
    return ring_count(value, consumer) <= ring_count(producer, consumer)


# serial arithmetic and flagged stamps

def serial_before(a, b, bits):
    """a is earlier than b in serial order."""
    difference = (b - a) % (1 << bits)
    return 0 < difference < (1 << (bits - 1))


def serial_max(values, bits):
    best = None
    for value in values:
        if value is None:
            continue
        if best is None or serial_before(best, value, bits):
            best = value
    return best


class Stamp:
    """A busy flag and a CYCLE_W-bit stamp.

    The flag is set when the stamp is written with a value later than the write cycle and
    clears at the end of the cycle on which the counter equals the stamp.  The true value is
    kept too: a late job's reservation sees a value until 2^(CYCLE_W - 2) cycles after it,
    whether its flag is set or not."""

    def __init__(self, bits, flagged=True):
        self.bits = bits
        self.flagged = flagged
        self.busy = False
        self.value = 0
        self.true = None

    def set(self, now, value):
        self.value = value % (1 << self.bits)
        self.true = value
        # without the flag rule a stamp is compared in serial order forever
        self.busy = value > now if self.flagged else True

    def read(self, now):
        """Stamp value as the max logic sees it on cycle now, or None when idle."""
        if not self.busy:
            return None
        if self.flagged and now > self.true:
            return None
        return self.value

    def held(self, now):
        """True value as a late job's reservation sees it on cycle now, or None."""
        if self.true is None:
            return None
        if self.flagged and now - self.true > 1 << (self.bits - 2):
            return None
        return self.true


# durations

def t_cons(code, program):
    return T_CONS_FIXED + code.N // T_CONS_LEAVES_PER_CYCLE + len(program)


def t_crc(code):
    return code.A + T_CRC_FIXED


T_RR_FIXED = 10
T_RR_WALK_MIN = 32
T_RR_REG_BEATS = 2
T_RR_BUNDLE_ORDER = 64
T_RR_CODED_FIXED = 5


def coded_walk(E):
    """Beats of one walk of the coded-bit triangle, by rows or by columns.

    No beat straddles a row or column, so row r of T - r cells takes
    ceil((T - r)/16) beats; empty cells keep their places in the beats.
    """
    rows = ratematch.triangle_size(E)
    return sum(-(-(rows - r) // LLRS_PER_BEAT) for r in range(rows))


def t_rr(code, desc):
    """Rate recovery from load start to the cycle the unit takes the next job.

    A PDCCH candidate of a multi-symbol or interleaved CORESET is read REG by
    REG (16 + 2 LLRs, two beats each); anything else is one contiguous run.
    An interleaved candidate first puts its bundles in order.  A UCI job
    walks the coded-bit triangle twice instead of the contiguous run.
    """
    reads = 0
    if desc.pdcch and desc.interleaved:
        reads += T_RR_BUNDLE_ORDER
    if desc.pdcch and (desc.duration >= 2 or desc.interleaved):
        reads += T_RR_REG_BEATS * REGS_PER_CCE * (1 << desc.al_log2)
    elif code.interleave_coded:
        reads += 2 * coded_walk(code.E) + T_RR_CODED_FIXED
    else:
        reads += -(-desc.e // LLRS_PER_BEAT)
    return reads + max(T_RR_WALK_MIN, code.N // LLRS_PER_BEAT) + T_RR_FIXED


# PDCCH candidate LLR order

def candidate_regs(desc):
    """REG indices of the candidate, in CORESET REG numbering."""
    aggregation = 1 << desc.al_log2
    n_reg = REGS_PER_CCE * desc.coreset_cces
    if desc.interleaved:
        bundle = SIZE_CODES[desc.bundle]
        rows = SIZE_CODES[desc.il_size]
        columns = n_reg // (bundle * rows)
        bundles = n_reg // bundle

        def f(x):
            c, r = divmod(x, rows)
            return (r * columns + c + desc.shift) % bundles
    else:
        bundle = REGS_PER_CCE

        def f(x):
            return x
    regs = []
    for j in range(desc.first_cce, desc.first_cce + aggregation):
        for t in range(REGS_PER_CCE // bundle):
            first = f(REGS_PER_CCE * j // bundle + t) * bundle
            regs.extend(range(first, first + bundle))
    return regs


def candidate_llr_offsets(desc):
    """Occasion LLR offsets of a job's E LLRs in the order rate recovery reads them."""
    if not desc.pdcch:
        return [desc.llr_offset + i for i in range(desc.e)]
    aggregation = 1 << desc.al_log2
    if not desc.interleaved:
        cces = range(desc.first_cce, desc.first_cce + aggregation)
        return [desc.llr_offset + v for v in encoder.pdcch_llr_offsets(desc.duration, cces)]
    duration = desc.duration
    regs = candidate_regs(desc)
    blocks = sorted({r // duration for r in regs})
    offsets = []
    for symbol in range(duration):
        for block in blocks:
            reg = block * duration + symbol
            offsets.extend(desc.llr_offset + LLRS_PER_REG * reg + m for m in range(LLRS_PER_REG))
    return offsets


# descriptor checks

@dataclass
class Build:
    engines: int = 2
    n_max: int = 512
    uplink: bool = False
    list_size: int = 8
    cycle_bits: int = 32


UE_BUILD = Build(2, 512, False, 8)
GNB_BUILD = Build(1, 1024, True, 8)


def _pdcch_bad(desc):
    aggregation = 1 << desc.al_log2 if desc.al_log2 <= 4 else 0
    if desc.mode != nr.Mode.DCI or desc.al_log2 > 4 or desc.duration == 0 or desc.coreset_cces == 0:
        return True
    if desc.first_cce + aggregation > desc.coreset_cces or desc.e != LLRS_PER_CCE * aggregation:
        return True
    if desc.llr_offset + LLRS_PER_CCE * desc.coreset_cces > OCC_BUFFER_LLRS:
        return True
    if desc.interleaved:
        if desc.bundle == 3 or desc.il_size == 3:
            return True
        bundle = SIZE_CODES[desc.bundle]
        rows = SIZE_CODES[desc.il_size]
        allowed = (3, 6) if desc.duration == 3 else (2, 6)
        if bundle not in allowed or (REGS_PER_CCE * desc.coreset_cces) % (bundle * rows):
            return True
        if desc.shift > SHIFT_MAX:
            return True
    return False


def check_decode(desc, build=UE_BUILD):
    """(refusal status or None, code or None) for a decode descriptor."""
    if desc.opcode != OPCODE_DECODE or desc.mode == 3:
        return BAD_DESCRIPTOR, None
    try:
        code = nr.construct(desc.mode, desc.a, desc.e)
    except nr.ConstructionError:
        return BAD_DESCRIPTOR, None
    if desc.mode == nr.Mode.DCI and not 1 <= desc.rnti_count <= 4:
        return BAD_DESCRIPTOR, None
    if not desc.pdcch and desc.llr_offset + desc.e > OCC_BUFFER_LLRS:
        return BAD_DESCRIPTOR, None
    if desc.pdcch and _pdcch_bad(desc):
        return BAD_DESCRIPTOR, None
    if desc.mode == nr.Mode.UCI and not build.uplink:
        return UNSUPPORTED, code
    if code.N > build.n_max:
        return UNSUPPORTED, code
    return None, code


# radio timer

class Timer:
    """Strobes as the block takes them, (cycle, slot_time) on the strobe's cycle."""

    def __init__(self, strobes):
        self.strobes = sorted((int(c), int(s) % (1 << SLOT_BITS)) for c, s in strobes)

    @classmethod
    def from_port(cls, strobes):
        """Timer of strobes given on the cycles symbol_strobe is high, each taken
        STROBE_DELAY cycles later by the register at the block's edge.  Cycles below zero
        lie in the reset before the first cycle: -1 is the last cycle in reset, on which
        rst is already low, so its strobe is taken on cycle 0, and a strobe on an earlier
        cycle comes with rst high and is ignored."""
        return cls((int(c) + STROBE_DELAY, s) for c, s in strobes
                   if int(c) + STROBE_DELAY >= 0)

    def latest(self, cycle):
        """(cycle, slot_time) of the latest strobe at or before cycle, or None."""
        found = None
        for strobe in self.strobes:
            if strobe[0] > cycle:
                break
            found = strobe
        return found

    def first_reaching(self, start, cycle):
        """First strobe after cycle whose slot_time is at or past start."""
        for strobe in self.strobes:
            if strobe[0] > cycle and not serial_before(strobe[1], start, SLOT_BITS):
                return strobe
        return None

    def slot_at(self, cycle):
        latest = self.latest(cycle)
        return latest[1] if latest else 0


def strobe_registers(strobes, read_cycle):
    """(STROBE_SEEN, SLOT_TIME, STROBE_CYCLE) of a register read performed on read_cycle,
    from port strobes: the latest strobe whose cycle is before the read cycle."""
    latest = Timer.from_port(strobes).latest(read_cycle - 1)
    return (1, latest[1], latest[0]) if latest else (0, 0, 0)


# admission

@dataclass
class Timing:
    """Everything the scheduler needs of one job besides its descriptor."""
    t_load: int = 0
    t_rr: int = 0
    t_core: int = 0
    t_out: int = 0

    @property
    def t_exec(self):
        return self.t_core + self.t_out


@dataclass
class Decision:
    index: int
    status: Optional[int]
    ready: int
    r: int = 0
    decision: Optional[int] = None
    scheduled: Optional[int] = None
    tick: Optional[int] = None
    engine: int = 0
    load_start: Optional[int] = None
    load_end: Optional[int] = None
    dec_start: Optional[int] = None
    done: Optional[int] = None
    produced: Optional[int] = None
    rank: int = RANK_REFUSAL
    t_rr: int = 0
    # a late job's reservation: (tick, engine, load_start, dec_start, done), or None
    reserved: Optional[Tuple[int, int, int, int, int]] = None
    # cycle through which a reservation keeps the decode result credit, whatever the record
    credit_hold: Optional[int] = None
    strobes_lost: bool = False

    @property
    def admitted(self):
        return self.status is None or self.status in (FOUND, NOT_FOUND, INPUT_MISSING, INPUT_ERROR)

    @property
    def late(self):
        return self.scheduled is not None and self.r > self.scheduled


def scheduled_strobe(timer, desc, term, index):
    """a_k: the strobe that the job of START waits for after the schedule term c_k."""
    c = 0 if term is None else term
    latest = timer.latest(c)
    if latest is not None and not serial_before(latest[1], desc.start, SLOT_BITS):
        return latest
    strobe = timer.first_reaching(desc.start, c)
    if strobe is None:
        raise ValueError(f"job {index}: no strobe reaches START {desc.start}")
    return strobe


def late_tick(timer, desc, r, scheduled, cycle_bits):
    """(tick, strobes kept) of a job decided late on r: the tick its reservation is made
    against, or None when nothing can be reserved."""
    between = sum(1 for cycle, _ in timer.strobes if scheduled < cycle < r)
    if between >= N_STROBE - 1:
        return None, False
    latest = timer.latest(scheduled)
    if latest[1] != desc.start % (1 << SLOT_BITS):
        return None, True
    if r - latest[0] > 1 << (cycle_bits - 2):
        return None, True
    return latest[0], True


def late_term(d, scheduled, kept, cycle_bits):
    """Schedule term left by a late job: d_k + C_SCH when its strobes were not kept, none
    when s_k lay more than 2^(CYCLE_W - 2) cycles before d_k."""
    if not kept:
        return d + C_SCH
    if d - scheduled > 1 << (cycle_bits - 2):
        return None
    return scheduled + C_SCH


def true_plans(base, timing, rr_free, shadow_free, engine_free):
    """Per-engine (load_start, load_end, dec_start, done) from true free-times, None for none."""
    plans = []
    for e in range(len(engine_free)):
        load_start = max(v for v in (base, rr_free, shadow_free[e]) if v is not None)
        load_end = load_start + timing.t_load
        dec_start = max(v for v in (load_end, engine_free[e]) if v is not None)
        plans.append((load_start, load_end, dec_start, dec_start + timing.t_exec))
    return plans


def earliest_done(plans):
    return min(range(len(plans)), key=lambda e: (plans[e][3], e))


class Scheduler:
    """Decision spacing and schedule, engine choice and refusals, in CYCLE_W-bit serial
    arithmetic."""

    def __init__(self, engines=2, cycle_bits=32, flagged=True):
        self.engines = engines
        self.bits = cycle_bits
        self.modulus = 1 << cycle_bits
        self.rr_free = Stamp(cycle_bits, flagged)
        self.shadow_free = [Stamp(cycle_bits, flagged) for _ in range(engines)]
        self.engine_free = [Stamp(cycle_bits, flagged) for _ in range(engines)]
        self.next_decision = Stamp(cycle_bits, flagged)
        self.term = Stamp(cycle_bits, flagged)
        self.last_decision = None

    def lift(self, value, now):
        """True cycle of a modular value at most 2^(W-1) ahead of now."""
        return now + (value - now) % self.modulus

    def spaced(self, earliest):
        """max(earliest, d_(k-1) + C_ADM) with the stamp as the hardware sees it."""
        value = self.next_decision.read(earliest)
        if value is not None and serial_before(earliest % self.modulus, value, self.bits):
            return earliest + (value - earliest) % self.modulus
        return earliest

    def chain(self, now):
        """The schedule term c as a true cycle at or after now, as the hardware sees the stamp
        on cycle now, or None when it is absent or already past."""
        value = self.term.read(now)
        if value is None or serial_before(value, now % self.modulus, self.bits):
            return None
        return self.lift(value, now)

    def record_decision(self, d, term, written):
        self.next_decision.set(d, d + C_ADM)
        self.last_decision = d
        if term is not None:
            self.term.set(written, term)

    def place(self, d, timing):
        """Per-engine (load_start, load_end, dec_start, done), true cycles."""
        base = (d + D_ADM) % self.modulus
        rr = self.rr_free.read(d)
        plans = []
        for e in range(self.engines):
            load_start = serial_max([base, rr, self.shadow_free[e].read(d)], self.bits)
            load_end = (load_start + timing.t_load) % self.modulus
            dec_start = serial_max([load_end, self.engine_free[e].read(d)], self.bits)
            done = (dec_start + timing.t_exec) % self.modulus
            plans.append(tuple(self.lift(v, d) for v in (load_start, load_end, dec_start, done)))
        return plans

    def place_late(self, d, scheduled, timing):
        """Per-engine plans of a reservation on s_k, from the held free-times seen on d."""
        return true_plans(scheduled + D_ADM, timing, self.rr_free.held(d),
                          [s.held(d) for s in self.shadow_free],
                          [s.held(d) for s in self.engine_free])

    def choose(self, plans, d):
        best = 0
        for e in range(1, len(plans)):
            if serial_before(plans[e][3] % self.modulus, plans[best][3] % self.modulus, self.bits):
                best = e
        return best

    def commit(self, written, engine, plan, timing):
        load_start, _, dec_start, done = plan
        self.rr_free.set(written, load_start + timing.t_rr)
        self.shadow_free[engine].set(written, dec_start)
        self.engine_free[engine].set(written, done)


def schedule_outcome(timer, desc, scheduled):
    """(status, tick_k) of a job on schedule, decided on s_k = scheduled."""
    latest = timer.latest(scheduled)
    if latest[1] != desc.start % (1 << SLOT_BITS):
        return LATE, None
    return None, latest[0]


def decide_all(jobs, timer, engines=2, cycle_bits=32, flagged=True):
    """Decisions for jobs in ring order.

    jobs: sequence of (desc, check_status, timing, ready), check_status None for
    a job that passed the descriptor checks, ready the cycle from which it is at
    the head of the queue with its checks and latency figure done.
    """
    sched = Scheduler(engines, cycle_bits, flagged)
    out = []
    for index, (desc, check_status, timing, ready) in enumerate(jobs):
        r = ready
        if sched.last_decision is not None:
            r = max(r, sched.last_decision + 1)
        r = sched.spaced(r)
        result = Decision(index, None, ready)
        term = sched.term.held(r)
        written = None

        if check_status is not None:
            waiting = sched.chain(r)
            d = r if waiting is None else waiting
            result.status = check_status
            result.scheduled = term
            next_term = None if term is None else term + C_SCH
            written = d
        else:
            # the stamp is looked at from the later of the strobe and r on
            arrival = scheduled_strobe(timer, desc, term, index)[0]
            waiting = sched.chain(max(arrival, r))
            if arrival >= r or waiting is not None:
                result.scheduled = arrival if waiting is None else max(arrival, waiting)
                d = result.scheduled
                result.status, result.tick = schedule_outcome(timer, desc, d)
                written = d
            else:
                result.scheduled = arrival if term is None else max(arrival, term)
                d = r
                result.status = LATE
                written = d + 1
            next_term = result.scheduled + C_SCH
        result.r = r
        result.decision = d

        if result.status is None:
            plans = sched.place(d, timing)
            engine = sched.choose(plans, d)
            result.engine = engine
            result.load_start, result.load_end, result.dec_start, result.done = plans[engine]
            if (result.done - result.tick) % sched.modulus > desc.budget:
                result.status = DEADLINE
                result.produced = d + D_ADM
                result.rank = RANK_REFUSAL
            else:
                sched.commit(d, engine, plans[engine], timing)
                result.produced = result.done
                result.rank = RANK_ENGINE + engine
        else:
            result.produced = d + D_ADM
            if check_status is None and result.late:
                tick, kept = late_tick(timer, desc, r, result.scheduled, cycle_bits)
                next_term = late_term(d, result.scheduled, kept, cycle_bits)
                result.strobes_lost = not kept
                if tick is not None:
                    plans = sched.place_late(d, result.scheduled, timing)
                    engine = earliest_done(plans)
                    if plans[engine][3] - tick <= desc.budget:
                        # committed at the end of d_k + 3, where a past value sets no flag
                        sched.commit(d + 3, engine, plans[engine], timing)
                        load_start, _, dec_start, done = plans[engine]
                        result.reserved = (tick, engine, load_start, dec_start, done)
                        result.credit_hold = max(load_start, d + D_ADM)
        sched.record_decision(d, next_term, written)
        out.append(result)
    return out


def decide_all_true_time(jobs, timer, engines=2, cycle_bits=32):
    """The same decisions in unbounded true time, as the formulas read."""
    rr_free = None
    shadow_free = [None] * engines
    engine_free = [None] * engines
    previous = None
    term = None
    out = []

    for index, (desc, check_status, timing, ready) in enumerate(jobs):
        r = ready if previous is None else max(ready, previous + C_ADM)
        result = Decision(index, None, ready)
        result.r = r
        if term is not None and r - term > 1 << (cycle_bits - 2):
            term = None
        if check_status is not None:
            result.scheduled = term
            d = r if term is None else max(r, term)
            result.status = check_status
            term = None if term is None else term + C_SCH
        else:
            arrival = scheduled_strobe(timer, desc, term, index)[0]
            scheduled = arrival if term is None else max(arrival, term)
            result.scheduled = scheduled
            term = scheduled + C_SCH
            if r > scheduled:
                d = r
                result.status = LATE
            else:
                d = scheduled
                result.status, result.tick = schedule_outcome(timer, desc, scheduled)
        result.decision = d
        previous = d
        if result.status is None:
            plans = true_plans(d + D_ADM, timing, rr_free, shadow_free, engine_free)
            engine = earliest_done(plans)
            result.engine = engine
            result.load_start, result.load_end, result.dec_start, result.done = plans[engine]
            if result.done - result.tick > desc.budget:
                result.status = DEADLINE
                result.produced = d + D_ADM
            else:
                rr_free = plans[engine][0] + timing.t_rr
                shadow_free[engine] = plans[engine][2]
                engine_free[engine] = plans[engine][3]
                result.produced = result.done
                result.rank = RANK_ENGINE + engine
        else:
            result.produced = d + D_ADM
            if check_status is None and result.late:
                tick, kept = late_tick(timer, desc, r, result.scheduled, cycle_bits)
                term = late_term(d, result.scheduled, kept, cycle_bits)
                result.strobes_lost = not kept
                if tick is not None:
                    plans = true_plans(result.scheduled + D_ADM, timing, rr_free, shadow_free,
                                       engine_free)
                    engine = earliest_done(plans)
                    load_start, _, dec_start, done = plans[engine]
                    if done - tick <= desc.budget:
                        rr_free = load_start + timing.t_rr
                        shadow_free[engine] = dec_start
                        engine_free[engine] = done
                        result.reserved = (tick, engine, load_start, dec_start, done)
                        result.credit_hold = max(load_start, d + D_ADM)
        out.append(result)
    return out


# decode result credits

DEC_CREDITS = 64


# the block takes a read beat or a write response on the cycle after its handshake
RESPONSE_DELAY = 1


def credit_return(decision, answer):
    """Cycle on which a job's decode result credit comes back when the write response of its
    record is handed over answer cycles after the record is produced: the cycle after that
    handshake, or the end of a reservation's wait when that is later."""
    answered = decision.produced + answer + RESPONSE_DELAY
    if decision.credit_hold is None:
        return answered
    return max(answered, decision.credit_hold)


def credit_bound(decisions, index, answer, credits=DEC_CREDITS):
    """Earliest cycle on which the read of decode descriptor index (ring order since reset)
    can take a result credit, or None for one of the first credits reads.

    Reads take credits in ring order, so read j needs j - credits + 1 of the credits of the
    jobs ahead back.  A job leaves the queue before its credit comes back, so the credits
    also bound the queue entries."""
    if index < credits:
        return None
    returns = sorted(credit_return(d, answer) for d in decisions[:index])
    return returns[index - credits]


# interrupt coalescing

IRQ_TIMER_MAX = (1 << 16) - 1


def coalescing_timer(strobes, pending, writes, cycle):
    """Value of the completion coalescing timer at the end of cycle.

    strobes: strobe cycles; pending: (cycle, count) steps of (CPL_PROD - CPL_CONS) mod 2^16,
    each count holding from its cycle on and zero before the first; writes: cycles of
    CPL_CONS writes with all four strobes, legal or not. The timer counts a strobe while
    pending is not zero, saturates at 2^16 - 1, and is cleared while pending is zero and by a
    write, which also wins over a strobe on its cycle."""
    steps = sorted(pending)
    events = sorted(set(c for c in strobes if c <= cycle) | set(c for c in writes if c <= cycle)
                    | set(c for c, _ in steps if c <= cycle))
    timer = 0
    for now in events:
        count = 0
        for at, value in steps:
            if at <= now:
                count = value
        if count == 0 or now in writes:
            timer = 0
        elif now in strobes:
            timer = min(timer + 1, IRQ_TIMER_MAX)
    return timer


def cpl_interrupt(pending, timer, irq_count, irq_timeout):
    """IRQ_STATUS.CPL: the count or the time-out condition of the coalescing holds."""
    by_count = irq_count != 0 and pending >= irq_count
    by_time = irq_timeout != 0 and timer >= irq_timeout
    return by_count or by_time


# occasion buffers

@dataclass
class Occasion:
    """One occasion as the stream presents it."""
    seq: int
    llrs: List[int]
    present: int = 0
    beats_override: Optional[int] = None

    @property
    def beats(self):
        if self.beats_override is not None:
            return self.beats_override
        return -(-len(self.llrs) // LLRS_PER_BEAT)

    @property
    def length(self):
        return LLRS_PER_BEAT * self.beats


@dataclass
class OccasionFate:
    """first_beat and last_beat are handshake cycles; the block takes each beat on the cycle
    after its handshake (BEAT_DELAY), judges a first beat then, and frees a released
    buffer for a first beat from free_at on."""
    seq: int
    first_beat: Optional[int]
    last_beat: Optional[int]
    stored: bool
    bad: bool
    length: int = 0
    released: Optional[int] = None
    free_at: Optional[int] = None

    @property
    def judged(self):
        return None if self.first_beat is None else self.first_beat + BEAT_DELAY

    @property
    def taken_last(self):
        return None if self.last_beat is None else self.last_beat + BEAT_DELAY


def seq_at_or_below(q, mark):
    """q is at or below the watermark mark: (mark - q) mod 2^16 < 2^15, so at a distance of
    exactly 2^15 neither is at or below the other."""
    return mark is not None and (mark - q) % (1 << SEQ_BITS) < 1 << (SEQ_BITS - 1)


def simulate_occasions(occasions, decisions, descs, releases=(), stretch=1.0, first_delay=0):
    """Fate of every occasion and the input status of every admitted job at load start.

    stretch scales the cycles an occasion's beats take (1.0 is one beat a cycle),
    first_delay is added to the first beat; the generator runs both ends of
    the bench's range and requires the same outcome.
    Returns (fates, input_status by job index).

    Every event is applied on the cycle from which the rules see it: a watermark move on
    the cycle after its event, a job's hold on an occasion from d_k + D_ADM through the
    last cycle it loads.  The state on cycle t is then every event of cycle t or earlier.
    A first beat is judged on its beat's cycle against that state, a release takes effect
    at the end of its cycle, so a first beat can take the buffer from the next cycle (or
    from the cycle after the last beat's cycle of an occasion that was still arriving),
    and a first beat that is also a last beat needs both buffers free on the cycle after
    its handshake.
    """
    events = []
    for k, dec in enumerate(decisions):
        desc = descs[k]
        if dec.status != BAD_DESCRIPTOR and desc.last_of_occasion and dec.decision is not None:
            events.append((dec.decision + D_ADM + 1, 0, "mark", desc.occasion))
        if dec.admitted and dec.load_start is not None and dec.status != DEADLINE:
            events.append((dec.decision + D_ADM, 1, "need", k))
            events.append((dec.load_start, 2, "load", k))
        elif dec.reserved is not None:
            # a reservation holds the occasion as if the job had loaded in its reserved time
            end = max(dec.reserved[2] + dec.t_rr, dec.decision + D_ADM)
            events.append((dec.decision + D_ADM, 1, "need", k))
            events.append((end + 1, 1, "unneed", desc.occasion))
    for cycle, q in releases:
        events.append((cycle + 1, 0, "mark", q))

    mark = None
    need = {}
    held = []
    fates = []
    status = {}
    pending = sorted(occasions, key=lambda o: o.present)
    events.sort(key=lambda item: (item[0], item[1]))
    state = {"index": 0, "cycle": None}

    def release_ready(now):
        for fate in held:
            if fate.released is None and seq_at_or_below(fate.seq, mark) and need.get(fate.seq, 0) == 0:
                fate.released = now
                fate.free_at = max(now + 1, fate.taken_last + 1)

    def holding(now):
        """Occasions stored before cycle now whose buffer is not yet free for a first beat."""
        return [f for f in held if f.judged < now and (f.free_at is None or f.free_at > now)]

    def apply_through(cycle):
        """Apply every event of cycle or earlier, with the release rule after each cycle."""
        nonlocal mark
        while state["index"] < len(events) and events[state["index"]][0] <= cycle:
            at, _, kind, value = events[state["index"]]
            state["index"] += 1
            if kind == "mark":
                # the watermark stays only where it is already at or past q
                if not seq_at_or_below(value, mark):
                    mark = value
            elif kind == "need":
                q = descs[value].occasion
                need[q] = need.get(q, 0) + 1
            elif kind == "unneed":
                need[value] -= 1
            elif kind == "load":
                desc = descs[value]
                fate = next((f for f in held if f.seq == desc.occasion and f.judged < at
                             and (f.released is None or f.released >= at)), None)
                if fate is None or fate.taken_last >= at:
                    status[value] = INPUT_MISSING
                    end = at
                elif fate.bad or max(candidate_llr_offsets(desc)) >= fate.length:
                    status[value] = INPUT_ERROR
                    end = at
                else:
                    status[value] = None
                    end = at + decisions[value].t_rr
                # the job holds its occasion through cycle end inclusive
                events.append((end + 1, 1, "unneed", desc.occasion))
                events[state["index"]:] = sorted(events[state["index"]:],
                                                 key=lambda item: (item[0], item[1]))
            if state["index"] >= len(events) or events[state["index"]][0] > at:
                release_ready(at)
        state["cycle"] = cycle

    stream_free = 0
    one_beat_at = None
    for occasion in pending:
        start = max(occasion.present + first_delay, stream_free, 0)
        accepted = None
        while accepted is None:
            # the state at the start of start is every event before it
            apply_through(start - 1)
            busy = len(holding(start))
            if one_beat_at is not None and one_beat_at == start - 1:
                busy += 1
            if busy < OCC_BUFFERS:
                accepted = start
                break
            later = [f.free_at for f in held if f.free_at is not None and f.free_at > start]
            upcoming = events[state["index"]][0] + 1 if state["index"] < len(events) else None
            options = [c for c in later + [upcoming] if c is not None]
            if one_beat_at is not None and one_beat_at == start - 1:
                options.append(start + 1)
            if not options:
                break
            start = max(start + 1, min(options))
        if accepted is None:
            # an occasion that never finds a free buffer is never accepted
            fates.append(OccasionFate(occasion.seq, None, None, False, False))
            continue
        duration = int(occasion.beats * stretch + 0.999999)
        last = accepted + max(0, duration - 1)
        stream_free = last + 1
        one_beat_at = accepted if occasion.beats == 1 else None
        judged = accepted + BEAT_DELAY
        apply_through(judged)
        dropped = any(f.seq == occasion.seq and (f.released is None or f.released >= judged)
                      for f in held) \
            or (seq_at_or_below(occasion.seq, mark) and need.get(occasion.seq, 0) == 0)
        fate = OccasionFate(occasion.seq, accepted, last, not dropped,
                            occasion.length > OCC_BUFFER_LLRS, occasion.length)
        fates.append(fate)
        if not dropped:
            held.append(fate)
            release_ready(judged)
    apply_through(float("inf"))
    return fates, status


# whole-job model

@dataclass
class JobInput:
    desc: DecodeDescriptor
    ready: int = 0


@dataclass
class JobResult:
    index: int
    desc: DecodeDescriptor
    decision: Decision
    record: Record
    timing: Optional[Timing] = None
    code: Optional[object] = None

    @property
    def status(self):
        return self.record.status


def job_timing(code, desc):
    program = sch.decompose(code.leafmap)
    rate_recovery = t_rr(code, desc)
    return Timing(t_load=max(rate_recovery, t_cons(code, program), t_crc(code)),
                  t_rr=rate_recovery,
                  t_core=sch.t_core(program, code.n),
                  t_out=sch.t_out(code.K))


def gather_llrs(desc, occasion):
    return [occasion.llrs[i] for i in candidate_llr_offsets(desc)]


def decode_job(code, desc, occasion, list_size=8):
    llrs = gather_llrs(desc, occasion)
    channel = ratematch.rate_recover(code, llrs, desc.c_init if desc.descramble else None)
    rntis = desc.rnti_list if desc.mode == nr.Mode.DCI else ()
    job = scl.job_from_code(code, rntis)
    return scl.decode(job, channel, list_size=list_size)


def run(jobs, strobes, occasions, build=UE_BUILD, releases=(), stretch=(1.0, 1.0),
        first_delay=(0, 0), decode=True):
    """Records of every decode job in completion-ring order.

    jobs: list of JobInput in decode-ring order; strobes: (cycle, slot_time) with the
    cycle on which symbol_strobe is high;
    occasions: list of Occasion in stream order; releases: (cycle, q) firmware
    OCC_RELEASE writes.  stretch and first_delay give the range of stream
    timing the bench may produce; every job's input status must be the same at
    both ends, or the case is ill-posed and ValueError is raised.
    """
    timer = Timer.from_port(strobes)
    descs = [j.desc for j in jobs]
    checked = []
    codes = []
    timings = []
    for job in jobs:
        status, code = check_decode(job.desc, build)
        timing = job_timing(code, job.desc) if status is None else Timing()
        codes.append(code)
        timings.append(timing)
        checked.append((job.desc, status, timing, job.ready))
    decisions = decide_all(checked, timer, build.engines, build.cycle_bits)
    for k, dec in enumerate(decisions):
        dec.t_rr = timings[k].t_rr

    outcomes = []
    for low_high in (0, 1):
        outcomes.append(simulate_occasions(occasions, decisions, descs, releases,
                                           stretch[low_high], first_delay[low_high]))
    if outcomes[0][1] != outcomes[1][1]:
        raise ValueError(f"input status depends on stream timing: {outcomes[0][1]} against {outcomes[1][1]}")
    stored_lo = [(f.seq, f.stored) for f in outcomes[0][0]]
    stored_hi = [(f.seq, f.stored) for f in outcomes[1][0]]
    if stored_lo != stored_hi:
        raise ValueError("occasion drops depend on stream timing")
    fates, input_status = outcomes[0]
    by_seq = {}
    for occasion in occasions:
        by_seq.setdefault(occasion.seq, occasion)

    modulus = 1 << build.cycle_bits
    results = []
    for k, dec in enumerate(decisions):
        desc = descs[k]
        record = Record(status=0, tag=desc.tag, tick_slot=desc.start)
        if dec.status in (None,):
            record.engine = dec.engine
            record.predicted = (dec.done - dec.tick) % modulus
            record.observed = record.predicted
            if input_status.get(k) is not None:
                record.status = input_status[k]
            elif decode:
                result = decode_job(codes[k], desc, by_seq[desc.occasion], build.list_size)
                record.status = result.status
                if result.status == scl.STATUS_FOUND:
                    record.crc_ok = 1
                    record.metric = result.metric
                    record.rnti_index = result.rnti_index
                    record.payload = result.payload
            else:
                record.status = FOUND
            dec.status = record.status
        elif dec.status == DEADLINE:
            record.status = DEADLINE
            record.engine = dec.engine
            record.predicted = (dec.done - dec.tick) % modulus
        else:
            record.status = dec.status
        record.done_slot = timer.slot_at(dec.produced)
        results.append(JobResult(k, desc, dec, record, timings[k], codes[k]))
    results.sort(key=lambda r: (r.decision.produced, r.decision.rank, r.index))
    return results, fates


def occasion_drops(fates):
    return sum(1 for f in fates if f.first_beat is not None and not f.stored)


# encode jobs

ENC_BEAT_BITS = 64
ENC_PAYLOAD_BYTES = 32
ENC_PAYLOAD_ALIGN = 32
LATEST_START_MAX = (1 << 30) - 1

# Encode timing leaves the encoder's own pipeline free (the specification gives
# no latency commitment), so the model judges every LATE rule at both ends of
# the range below and refuses a case whose outcome depends on where in it the
# encoder falls.  The low end is an encoder that starts a job the cycle it can
# and streams one beat a cycle; the high end allows this many cycles of
# pipeline around every job on top of the memory latency.
ENC_PIPELINE_MAX = 400

# Encode timing bounds the jobs that are started and whose last beat has not
# been accepted
ENC_IN_FLIGHT = 12

# A job whose tick is seen on cycle c starts (presents its payload read address)
# on c + 2 at the earliest, so a LATEST_START below 2 always refuses it
ENC_START_DELAY = 2

# The DONE record is produced on the cycle after the last beat is accepted, and the job
# leaves the encoder's count of jobs in flight then
ENC_DONE_DELAY = 1


def uci_interleaver_cost(e):
    """T + S + 2 of the coded-bit interleaver (Encode timing)."""
    side = 1
    while side * (side + 1) // 2 < e:
        side += 1
    lengths = [0] * side
    first = 0
    for row in range(side):
        for column in range(side - row):
            if first + column < e:
                lengths[column] += 1
        first += side - row
    return side + sum(-(-length // 16) for length in lengths) + 2


# R of Encode timing: read data beats of one encode job, a two-beat descriptor
# and a two-beat payload
ENC_READ_BEATS = 4


def encoder_pace(code):
    """max(2W, W + 5, 2B), the encoder's own cycles between the first beats of jobs k and k + 2."""
    words = -(-code.N // ENC_BEAT_BITS)
    if code.mode == nr.Mode.UCI:
        beats = uci_interleaver_cost(code.E)
    else:
        beats = -(-code.E // ENC_BEAT_BITS)
    return max(2 * words, words + 5, 2 * beats)


def encode_interval(code):
    """2I = max(2W, W + 5, 2B, 2R), the most cycles between the first beats of back-to-back
    encode jobs k and k + 2 when the run's descriptors share the read data channel."""
    return max(encoder_pace(code), 2 * ENC_READ_BEATS)


def enc_beats(e):
    return -(-e // ENC_BEAT_BITS)


def encode_descriptor_unpack(data):
    w = bytes_to_words(data)
    return EncodeDescriptor(opcode=w[0] & 0xFF, mode=(w[0] >> 8) & 3, tag=w[0] >> 16,
                            a=w[1] & 0xFF, e=(w[1] >> 8) & 0x3FFF, start=w[2],
                            latest_start=w[3] & LATEST_START_MAX,
                            payload_address=w[4] | w[5] << 32, rnti=w[6] & 0xFFFF)


def check_encode(desc):
    """(BAD_DESCRIPTOR or None, code or None); N goes to 1024 in both builds."""
    if desc.opcode != OPCODE_ENCODE or desc.mode == 3:
        return BAD_DESCRIPTOR, None
    if desc.payload_address % ENC_PAYLOAD_ALIGN:
        return BAD_DESCRIPTOR, None
    try:
        code = nr.construct(desc.mode, desc.a, desc.e)
    except nr.ConstructionError:
        return BAD_DESCRIPTOR, None
    return None, code


def payload_bits(data, a):
    """a_0 .. a_(A-1) of a 32-byte payload, a_j in bit j mod 8 of byte j / 8."""
    data = bytes(data).ljust(ENC_PAYLOAD_BYTES, b"\0")
    return [(data[j // 8] >> (j % 8)) & 1 for j in range(a)]


def payload_bytes(bits, filler=b""):
    """32 bytes holding the bits, with the filler's bits beyond A (ignored by the block)."""
    data = bytearray(filler[:ENC_PAYLOAD_BYTES].ljust(ENC_PAYLOAD_BYTES, b"\0"))
    for j, bit in enumerate(bits):
        data[j // 8] = (data[j // 8] & ~(1 << (j % 8))) | ((int(bit) & 1) << (j % 8))
    return bytes(data)


def encoded_bits(desc, data):
    """E coded bits of an encode job from its descriptor and payload bytes."""
    status, code = check_encode(desc)
    if status is not None:
        raise ValueError(f"encode descriptor tag {desc.tag:#x} fails its checks")
    rnti = desc.rnti if code.mode == nr.Mode.DCI else None
    return encoder.encode(code, payload_bits(data, desc.a), rnti)


def stream_beats(bits):
    """64-bit beats of m_axis_enc: bit i of beat b is coded bit 64b + i, zero beyond E."""
    beats = []
    for first in range(0, len(bits), ENC_BEAT_BITS):
        beats.append(sum((int(b) & 1) << i for i, b in enumerate(bits[first:first + ENC_BEAT_BITS])))
    return beats


@dataclass
class EncodeInput:
    desc: EncodeDescriptor
    data: bytes = b""
    ready: Tuple[int, int] = (0, 0)
    read_error: bool = False


@dataclass
class EncodeResult:
    index: int
    desc: EncodeDescriptor
    record: Record
    beats: List[int] = field(default_factory=list)
    start: Optional[Tuple[int, int]] = None
    produced: Optional[Tuple[int, int]] = None


def encode_run(jobs, strobes, read_latency=(4, 4), stall=(), ready_percent=100):
    """Records and streams of encode jobs in encode-ring order.

    jobs: EncodeInput in ring order, ready the earliest and latest cycle at
    which the job can reach the head of the encode queue.  strobes: (cycle,
    slot_time) with the cycle on which symbol_strobe is high.  stall: (from, to)
    cycles during which the modulator holds the stream.  Every outcome is
    worked out at the fast and the slow end of the encoder's freedom and of the
    stream's back-pressure, and a job whose status, or whose refusal's
    DONE_SLOT, differs between the two ends raises ValueError.
    START_OFFSET, OBSERVED and DONE_SLOT of DONE and BUS_ERROR records depend
    on when the stream and memory answer, so they are left zero here and the
    bench takes them from what it observes at the ports.
    """
    timer = Timer.from_port(strobes)
    stretch = (1.0, 3.0 * 100.0 / ready_percent + 0.5)
    ends = []
    for slow in (0, 1):
        # a job reaches the head when the one ahead starts or is refused.  The
        # fast encoder takes it while fewer than ENC_IN_FLIGHT started jobs
        # wait for their last beats, the slow one when the last job has streamed
        queue_free = 0
        encoder_free = 0
        stream_free = 0
        done = []
        outcome = []
        for k, item in enumerate(jobs):
            desc = item.desc
            head = max(item.ready[slow], queue_free)
            status, code = check_encode(desc)
            if status is not None:
                outcome.append((BAD_DESCRIPTOR, head, head))
                queue_free = head + 1
                continue
            latest = timer.latest(head)
            if latest is not None and serial_before(desc.start, latest[1], SLOT_BITS):
                outcome.append((LATE, head, head))
                queue_free = head + 1
                continue
            strobe = latest
            if latest is None or serial_before(latest[1], desc.start, SLOT_BITS):
                strobe = timer.first_reaching(desc.start, head)
            if strobe is None or strobe[1] != desc.start:
                raise ValueError(f"encode job {k}: START {desc.start} is never strobed")
            tick = strobe[0]
            # start is the cycle the encoder takes the job, ENC_START_DELAY before its start
            start = max(tick, head, encoder_free)
            if not slow and len(done) >= ENC_IN_FLIGHT:
                start = max(start, done[-ENC_IN_FLIGHT] + 1 - ENC_START_DELAY)
            if start + ENC_START_DELAY > tick + desc.latest_start:
                produced = max(head + 1, tick + desc.latest_start + 1)
                outcome.append((LATE, produced, produced))
                queue_free = produced + 1
                continue
            queue_free = start + 1
            pipeline = slow * ENC_PIPELINE_MAX
            data_at = start + read_latency[slow] + 2
            if item.read_error:
                # produced on the cycle after the handshake of the read's last beat
                data_at += RESPONSE_DELAY
                outcome.append((BUS_ERROR, start, data_at + pipeline))
                done.append(data_at + pipeline)
                if slow:
                    encoder_free = data_at + pipeline
                continue
            end = max(data_at + pipeline, stream_free) + int(enc_beats(desc.e) * stretch[slow]
                                                             + 0.999999)
            for first, last in stall:
                if first <= end and last >= start:
                    end = max(end, last + 1) + slow * (last + 1 - max(first, start))
            outcome.append((DONE, start, end + ENC_DONE_DELAY))
            done.append(end + ENC_DONE_DELAY)
            stream_free = end
            if slow:
                encoder_free = end + 1
        ends.append(outcome)

    results = []
    for k, item in enumerate(jobs):
        desc = item.desc
        low, high = ends[0][k], ends[1][k]
        if low[0] != high[0]:
            raise ValueError(f"encode job {k} (tag {desc.tag:#x}) is {STATUS_NAMES[low[0]]} at "
                             f"the fast end and {STATUS_NAMES[high[0]]} at the slow end")
        status = low[0]
        record = Record(status=status, tag=desc.tag, kind=1, tick_slot=desc.start)
        result = EncodeResult(k, desc, record, start=(low[1], high[1]), produced=(low[2], high[2]))
        if status in (LATE, BAD_DESCRIPTOR):
            slots = {timer.slot_at(low[2] - 1), timer.slot_at(low[2]), timer.slot_at(high[2])}
            if len(slots) != 1:
                raise ValueError(f"encode job {k} (tag {desc.tag:#x}): a strobe falls in the "
                                 f"window where its {STATUS_NAMES[status]} record is produced")
            record.done_slot = slots.pop()
        if status == DONE:
            result.beats = stream_beats(encoded_bits(desc, item.data))
        results.append(result)
    return results

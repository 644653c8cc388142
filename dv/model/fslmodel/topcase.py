"""Top-level test cases: firmware program, timer, stream and expected records.

A case is built phase by phase (a phase ends with a reset), run through the
job model, and written as the text files that dv/tb/tb_top.sv reads.
"""

import os
from dataclasses import dataclass, field
from typing import List, Tuple

import numpy as np

from . import channel
from . import encoder
from . import job
from . import nr
from .scramble import scramble_bits

REG_ID = 0x000
REG_BUILD = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_ERROR = 0x010
REG_IRQ_STATUS = 0x014
REG_IRQ_ENABLE = 0x018
REG_IRQ_COUNT = 0x01C
REG_IRQ_TIMEOUT = 0x020
REG_CREDITS = 0x024
REG_CPL_FREE = 0x028
REG_DEC_BASE_LO = 0x040
REG_DEC_BASE_HI = 0x044
REG_DEC_SIZE = 0x048
REG_DEC_PROD = 0x04C
REG_DEC_CONS = 0x050
REG_CPL_BASE_LO = 0x080
REG_CPL_BASE_HI = 0x084
REG_CPL_SIZE = 0x088
REG_CPL_PROD = 0x08C
REG_CPL_CONS = 0x090
REG_OCC_RELEASE = 0x0A0
REG_OCC_WATERMARK = 0x0A4
REG_OCC_DROPS = 0x0A8
REG_OCC_STATUS = 0x0AC
REG_SLOT_TIME = 0x0C0
REG_STROBE_CYCLE = 0x0C4
REG_CYCLE = 0x0C8

ID_VALUE = 0x46530100
BUILD_UE = 0x00080902
BUILD_GNB = 0x01080A01
CREDITS_RESET = 0x10401040
CTRL_DEC_EN = 1
CTRL_CPL_EN = 4
STATUS_CPL_BUSY = 1 << 4
STATUS_STROBE_SEEN = 1 << 5
IRQ_CPL = 1
IRQ_ERR = 2
ERROR_LLR_OVERFLOW = 1 << 4
ERROR_TIMING = 1 << 5

DEC_BASE = 0x0001_0000
CPL_BASE = 0x0002_0000

# the scheduler needs a descriptor at the head this long before its tick
READY_MARGIN = 3000

# A descriptor read that the bench holds answers its four beats from the hold cycle on. The
# job enters the queue three cycles after the handshake of the fourth, has its figure 4
# cycles later on a cache hit, and is at the head 3 cycles after that (Decisions), so a held
# job of a cached configuration is ready HELD_HIT_READY cycles after the hold, and each job
# queued right behind it 4 cycles after the one ahead.
DESC_BEATS = 4
QUEUE_ENTRY = 3
FIGURE_HIT = 4
HEAD_DELAY = 3
HELD_HIT_READY = DESC_BEATS - 1 + QUEUE_ENTRY + FIGURE_HIT + HEAD_DELAY

# A record write is answered no earlier than its four W beats and the bench's write latency
# after the record is produced. How much later depends on the records queued ahead of it,
# which the specification leaves open, so the late end takes a margin.
RECORD_BEATS = 4
RECORD_ANSWER_MARGIN = 64

# A read issued on the cycle its credit comes back reaches the head as a held read of a cached
# configuration does, one read latency later. The cycles from the credit to the read address
# are not specified, so the late end takes a margin.
CREDIT_READ_MARGIN = 48

# cycle limit of a case: the bench's first reset, and the margin after each phase's last event
RESET_CYCLES = 8

# A register write that the bench starts after a wait has its handshakes on that cycle at the
# earliest, and is performed on its write cycle, the cycle after them with the response
# channel idle (AXI4-Lite slave), so the model places a firmware release there.
WRITE_CYCLE_DELAY = 1
CYCLE_MARGIN = 10_000


def build_register(build):
    """BUILD as the register map gives it: engines, log2 DEC_N_MAX, list size, uplink."""
    return (build.engines | (build.n_max.bit_length() - 1) << 8 | build.list_size << 16
            | int(build.uplink) << 24)


def pack_beat(llrs):
    value = 0
    for lane, llr in enumerate(llrs):
        value |= (int(llr) & 0x3F) << (6 * lane)
    return value


@dataclass
class Submission:
    desc: job.DecodeDescriptor
    ready: Tuple[int, int]


@dataclass
class Phase:
    strobes: List[Tuple[int, int]] = field(default_factory=list)
    occasions: List[job.Occasion] = field(default_factory=list)
    submissions: List[Submission] = field(default_factory=list)
    releases: List[Tuple[int, int]] = field(default_factory=list)
    results: list = field(default_factory=list)
    fates: list = field(default_factory=list)
    expect_all: bool = True


class TopCase:
    def __init__(self, name, seed, build=job.UE_BUILD, **settings):
        self.name = name
        self.seed = seed
        self.build = build
        self.rng = np.random.default_rng(seed)
        self.cfg = dict(seed=seed, engines=build.engines, cycle_w=build.cycle_bits,
                        cpl_base=CPL_BASE, cpl_size_log=7, allowed_errors=0, required_errors=0,
                        timeout=2_000_000)
        if build.uplink:
            self.cfg["build"] = "gnb"
        named = job.GNB_BUILD if build.uplink else job.UE_BUILD
        if (build.n_max, build.list_size) != (named.n_max, named.list_size):
            self.cfg.update(n_max=build.n_max, list_size=build.list_size)
        self.cfg.update(settings)
        self.fw = []
        self.phases = [Phase()]
        self.dec_size_log = 6
        self.producer = 0
        self.stretch = (1.0, 1.0)
        self.first_delay = (0, 60)
        self.set_stretch()

    @property
    def phase(self):
        return self.phases[-1]

    def set_stretch(self):
        percent = self.cfg.get("llr_percent", 100)
        self.stretch = (1.0, 3.0 * 100.0 / percent + 0.5)

    # firmware
    def write(self, address, value):
        self.fw.append(f"W {address:03x} {value & 0xFFFFFFFF:x}")

    def expect_reg(self, address, value, mask=0xFFFFFFFF):
        self.fw.append(f"R {address:03x} {value & mask:x} {mask:x}")

    def expect_strobe_read(self, cycle, address):
        """A read of SLOT_TIME, STROBE_CYCLE, STATUS or CYCLE performed on read cycle cycle,
        checked against the strobes of this phase given so far. The bench presents it so that
        its address handshake falls on the cycle before."""
        seen, slot, taken = job.strobe_registers(self.phase.strobes, cycle)
        value, mask = {REG_SLOT_TIME: (slot, 0xFFFFFFFF),
                       REG_STROBE_CYCLE: (taken % (1 << self.build.cycle_bits), 0xFFFFFFFF),
                       REG_STATUS: (STATUS_STROBE_SEEN if seen else 0, STATUS_STROBE_SEEN),
                       REG_CYCLE: (cycle % (1 << self.build.cycle_bits), 0xFFFFFFFF)}[address]
        self.fw.append(f"Z {cycle} {address:03x} {value:x} {mask:x}")

    def expect_read_on(self, cycle, address, value, mask=0xFFFFFFFF):
        """Any register read performed on read cycle cycle, with its expected value."""
        self.fw.append(f"Z {cycle} {address:03x} {value & mask:x} {mask:x}")

    def write_on(self, cycle, address, value):
        """A register write performed on write cycle cycle, its handshakes on the cycle
        before. A release written this way acts on that exact cycle."""
        self.fw.append(f"D {cycle} {address:03x} {value & 0xFFFFFFFF:x}")
        if address == REG_OCC_RELEASE:
            self.phase.releases.append((cycle, value & 0xFFFF))

    def write_beside_read(self, write_cycle, address, value, read_cycle, expected):
        """A write performed on write_cycle and a read of the same register performed on
        read_cycle, presented side by side, the read checked against expected."""
        self.fw.append(f"F {write_cycle} {address:03x} {value & 0xFFFFFFFF:x} {read_cycle} "
                       f"{expected & 0xFFFFFFFF:x}")

    def poll(self, address, value, mask=0xFFFFFFFF, timeout=20000):
        self.fw.append(f"P {address:03x} {value & mask:x} {mask:x} {timeout}")

    def wait(self, cycle):
        self.fw.append(f"T {cycle}")

    def step(self, text):
        self.fw.append(f"S {text}")

    def program(self, dec_size_log=6, cpl_size_log=7, irq_count=1):
        self.dec_size_log = dec_size_log
        self.cfg["cpl_size_log"] = cpl_size_log
        self.producer = 0
        self.step("program")
        self.expect_reg(REG_ID, ID_VALUE)
        self.expect_reg(REG_BUILD, build_register(self.build))
        self.write(REG_DEC_BASE_LO, DEC_BASE)
        self.write(REG_DEC_BASE_HI, 0)
        self.write(REG_DEC_SIZE, dec_size_log)
        self.write(REG_CPL_BASE_LO, CPL_BASE)
        self.write(REG_CPL_BASE_HI, 0)
        self.write(REG_CPL_SIZE, cpl_size_log)
        self.write(REG_IRQ_COUNT, irq_count)
        self.write(REG_IRQ_ENABLE, IRQ_CPL | IRQ_ERR)
        self.write(REG_CTRL, CTRL_CPL_EN)
        self.write(REG_CTRL, CTRL_CPL_EN | CTRL_DEC_EN)

    def submit(self, descs, cycle, ready=None, holds=None):
        """Write descriptors into the ring at cycle and ring the doorbell.

        ready is one (first, last) window for every descriptor or a list of one per
        descriptor; holds maps a descriptor's index in descs to the cycle before which the
        bench does not answer its read."""
        self.wait(cycle)
        for index, desc in enumerate(descs):
            slot = self.producer % (1 << self.dec_size_log)
            words = " ".join(f"{w:x}" for w in desc.words())
            self.fw.append(f"M {DEC_BASE + 64 * slot:x} {words}")
            if holds and index in holds:
                self.fw.append(f"J h {DEC_BASE + 64 * slot:x} {holds[index]}")
            self.producer = (self.producer + 1) % (1 << 16)
            window = ready[index] if isinstance(ready, list) else ready
            if window is None:
                window = (cycle, cycle + READY_MARGIN)
            self.phase.submissions.append(Submission(desc, window))
        self.write(REG_DEC_PROD, self.producer)

    def consume(self, count, timeout=400000):
        self.fw.append(f"C {count} {timeout}")

    def measure(self, target):
        self.fw.append(f"K {target}")

    def measure_interval(self, jobs, target):
        self.fw.append(f"I {jobs} {target}")

    def reset(self, cycles=5, window=None):
        """A reset of cycles cycles, or, with window (first, last), one on the first cycle of
        that window on which the bench sees the traffic the case asks for in flight."""
        if window is None:
            self.fw.append(f"X {cycles}")
        else:
            self.fw.append(f"Y {window[0]} {window[1]} {cycles}")
        self.phases.append(Phase())

    def finish(self, checks=True):
        if checks:
            self.expect_reg(REG_ERROR, 0, ~self.cfg["allowed_errors"] & 0xFFFFFFFF)
            self.expect_reg(REG_DEC_CONS, self.producer)
        self.fw.append("Q")

    # timer and stream, strobe giving the cycle on which symbol_strobe is high: -1 is the last
    # cycle of the block's reset before the phase, rst already low, and -2 the last cycle with
    # rst high
    def strobe(self, cycle, slot):
        self.phase.strobes.append((cycle, slot))

    def strobes_every(self, first, period, count, first_slot):
        for i in range(count):
            self.strobe(first + i * period, first_slot + i)

    def tick(self, cycle, slot):
        """A strobe that the block takes on cycle, so symbol_strobe is high STROBE_DELAY
        cycles earlier."""
        self.strobe(cycle - job.STROBE_DELAY, slot)

    def ticks_every(self, first, period, count, first_slot):
        for i in range(count):
            self.tick(first + i * period, first_slot + i)

    def occasion(self, seq, llrs, present=0, beats=None):
        self.phase.occasions.append(job.Occasion(seq, list(llrs), present, beats))

    def pin_stream(self):
        """Judge input status at the stream's own timing rather than over the bench's range.

        With llr_percent at 100 the bench presents an occasion's beats on consecutive cycles
        from its present cycle, and while a buffer is free the block takes each on its cycle,
        so the last of B beats is accepted on present + B - 1. A case that pins the stream
        checks that cycle with expect_last_beat."""
        if self.cfg.get("llr_percent", 100) != 100:
            raise ValueError(f"{self.name}: a pinned stream needs llr_percent 100")
        self.stretch = (1.0, 1.0)
        self.first_delay = (0, 0)

    def expect_last_beat(self, seq, cycle):
        self.fw.append(f"L {seq} {cycle}")

    def release(self, cycle, q):
        self.wait(cycle)
        self.write(REG_OCC_RELEASE, q)
        self.phase.releases.append((cycle + WRITE_CYCLE_DELAY, q))

    # soft bits
    def noise(self, count, sigma=1.0):
        return [int(v) for v in channel.quantize(channel.noise_soft(count, self.rng, sigma))]

    def transmit(self, llrs, desc, payload_bits=None, rnti=None, es_n0_db=2.0):
        """Place a coded and scrambled transmission of desc's code into llrs."""
        code = nr.construct(desc.mode, desc.a, desc.e)
        if payload_bits is None:
            payload_bits = [int(b) for b in self.rng.integers(0, 2, desc.a)]
        bits = encoder.encode(code, payload_bits, rnti if desc.mode == nr.Mode.DCI else None)
        if desc.descramble:
            bits = scramble_bits(bits, desc.c_init)
        soft = channel.qpsk_awgn(bits, es_n0_db, self.rng)
        values = channel.quantize(soft)
        for offset, value in zip(job.candidate_llr_offsets(desc), values):
            llrs[offset] = int(value)
        return sum(b << j for j, b in enumerate(payload_bits))

    # model
    def run_model(self, index, phase, decode):
        jobs = [job.JobInput(s.desc, s.ready[index]) for s in phase.submissions]
        return job.run(jobs, phase.strobes, phase.occasions, self.build, phase.releases,
                       self.stretch, self.first_delay, decode)

    def credit_windows(self, number=0):
        """Moves the ready windows of phase number's descriptors past the decode result credits
        that their reads wait for, at the early and the late end, until no window moves."""
        phase = self.phases[number]
        latency = (self.cfg.get("read_latency_min", 4), self.cfg.get("read_latency_max", 4))
        write = (self.cfg.get("write_latency_min", 4), self.cfg.get("write_latency_max", 4))
        answer = (RECORD_BEATS + write[0], RECORD_BEATS + write[1] + RECORD_ANSWER_MARGIN)
        head = (latency[0] + HELD_HIT_READY, latency[1] + HELD_HIT_READY + CREDIT_READ_MARGIN)
        moved = True
        while moved:
            moved = False
            for end in (0, 1):
                results, _ = self.run_model(end, phase, False)
                decisions = [r.decision for r in sorted(results, key=lambda r: r.index)]
                for k, submission in enumerate(phase.submissions):
                    bound = job.credit_bound(decisions, k, answer[end])
                    if bound is None or bound + head[end] <= submission.ready[end]:
                        continue
                    window = list(submission.ready)
                    window[end] = bound + head[end]
                    submission.ready = (window[0], max(window))
                    moved = True
        return self

    def solve(self):
        for number, phase in enumerate(self.phases):
            if not phase.submissions:
                continue
            timing = [self.run_model(i, phase, False) for i in (0, 1)]
            words = [[r.record.words() for r in t[0]] for t in timing]
            if words[0] != words[1]:
                for a, b in zip(timing[0][0], timing[1][0]):
                    if a.record.words() != b.record.words():
                        raise ValueError(f"{self.name} phase {number}: job {a.index} depends on "
                                         f"when its descriptor arrives: {a.record} against {b.record}")
                raise ValueError(f"{self.name} phase {number}: record order depends on arrival")
            phase.results, phase.fates = self.run_model(0, phase, True)
        return self

    def records(self, phase=0):
        return self.phases[phase].results

    def phase_ends(self):
        """Cycle of the last event in each phase that the firmware waits for."""
        ends = [0] * len(self.phases)
        number = 0
        for command in self.fw:
            words = command.split()
            if words[0] == "X":
                number += 1
            elif words[0] == "Y":
                ends[number] = max(ends[number], int(words[2]))
                number += 1
            elif words[0] in ("T", "Z", "D", "F"):
                ends[number] = max(ends[number], int(words[1]))
        for number, phase in enumerate(self.phases):
            for occasion in phase.occasions:
                ends[number] = max(ends[number], occasion.present)
            for result in phase.results:
                d = result.decision
                ends[number] = max([ends[number]] + [c for c in (d.done, d.produced) if c is not None])
        return ends

    def cycle_limit(self):
        """Bench cycles after which the case can no longer pass.

        Each phase gets its last event plus a margin of CYCLE_MARGIN cycles and an eighth of
        that event's cycle, and each reset its length. Records are written, signalled and
        consumed within a few hundred cycles of their production, so a bench that runs into
        this limit waits for something that will never come.
        """
        resets = sum(int(c.split()[-1]) for c in self.fw if c.startswith(("X ", "Y ")))
        return RESET_CYCLES + resets + sum(end + end // 8 + CYCLE_MARGIN for end in self.phase_ends())

    def write_files(self, root):
        directory = os.path.join(root, self.name)
        os.makedirs(directory, exist_ok=True)
        header = f"# generated by scripts/gen_top_cases.py, seed {self.seed}\n"
        self.cfg["timeout"] = min(self.cfg["timeout"], self.cycle_limit())
        with open(os.path.join(directory, "cfg.txt"), "w") as out:
            for key, value in self.cfg.items():
                out.write(f"{key} {value if isinstance(value, str) else int(value)}\n")
        with open(os.path.join(directory, "fw.txt"), "w") as out:
            out.write("\n".join(self.fw) + "\n")
        with open(os.path.join(directory, "timer.txt"), "w") as out:
            for number, phase in enumerate(self.phases):
                for cycle, slot in sorted(phase.strobes):
                    out.write(f"{number} {cycle} {slot}\n")
        with open(os.path.join(directory, "stream.txt"), "w") as out:
            for number, phase in enumerate(self.phases):
                for occasion in phase.occasions:
                    llrs = list(occasion.llrs)
                    beats = occasion.beats
                    llrs += [0] * (beats * job.LLRS_PER_BEAT - len(llrs))
                    out.write(f"O {number} {occasion.seq} {occasion.present} {beats}\n")
                    for b in range(beats):
                        out.write(f"{pack_beat(llrs[16 * b:16 * b + 16]):024x}\n")
        with open(os.path.join(directory, "expect.txt"), "w") as out:
            for number, phase in enumerate(self.phases):
                for result in phase.results:
                    out.write(f"{number} " + " ".join(f"{w:08x}" for w in result.record.words()) + "\n")
        with open(os.path.join(directory, "summary.txt"), "w") as out:
            out.write(header)
            for number, phase in enumerate(self.phases):
                for result in phase.results:
                    d = result.decision
                    out.write(f"phase {number} job {result.index} tag {result.desc.tag:#06x} "
                              f"{job.STATUS_NAMES[result.status]:<14} engine {result.record.engine} "
                              f"s {d.scheduled} d {d.decision} tick {d.tick} load {d.load_start} "
                              f"start {d.dec_start} done {d.done} produced {d.produced} "
                              f"predicted {result.record.predicted}"
                              + (f" reserved {d.reserved}" if d.reserved else "")
                              + (" strobes lost" if d.strobes_lost else "") + "\n")
                drops = job.occasion_drops(phase.fates)
                out.write(f"phase {number} occasions dropped {drops}\n")
        return directory


# encode ring

REG_ENC_BASE_LO = 0x060
REG_ENC_BASE_HI = 0x064
REG_ENC_SIZE = 0x068
REG_ENC_PROD = 0x06C
REG_ENC_CONS = 0x070
CTRL_ENC_EN = 2

ENC_BASE = 0x0003_0000
PAYLOAD_BASE = 0x0004_0000
SLVERR = 2


@dataclass
class Loopback:
    seq: int
    tag: int
    magnitude: int
    offset: int
    e: int
    occasion: job.Occasion


@dataclass
class EncodePhase:
    jobs: List[job.EncodeInput] = field(default_factory=list)
    stall: List[Tuple[int, int]] = field(default_factory=list)
    loops: List[Loopback] = field(default_factory=list)
    results: list = field(default_factory=list)


class EncodeTopCase(TopCase):
    """A top-level case that also drives the encode ring and checks m_axis_enc."""

    def __init__(self, name, seed, build=job.UE_BUILD, **settings):
        super().__init__(name, seed, build, **settings)
        self.enc_phases = [EncodePhase()]
        self.enc_size_log = 6
        self.enc_producer = 0
        self.payload_slot = 0
        self.hold_from = None

    @property
    def enc_phase(self):
        return self.enc_phases[-1]

    def reset(self, cycles=5, window=None):
        super().reset(cycles, window)
        self.enc_phases.append(EncodePhase())
        self.enc_producer = 0
        self.payload_slot = 0

    def program_encode(self, enc_size_log=6):
        self.enc_size_log = enc_size_log
        self.enc_producer = 0
        self.write(REG_ENC_BASE_LO, ENC_BASE)
        self.write(REG_ENC_BASE_HI, 0)
        self.write(REG_ENC_SIZE, enc_size_log)
        self.write(REG_CTRL, CTRL_CPL_EN | CTRL_DEC_EN | CTRL_ENC_EN)

    def payload(self, bits):
        """Payload bytes of the given bits, random beyond A."""
        filler = bytes(int(v) for v in self.rng.integers(0, 256, job.ENC_PAYLOAD_BYTES))
        return job.payload_bytes(bits, filler)

    def random_bits(self, count):
        return [int(b) for b in self.rng.integers(0, 2, count)]

    def enc_desc(self, mode, a, e, start, latest_start, tag, rnti=0, address=None, **fields):
        if address is None:
            address = PAYLOAD_BASE + 64 * self.payload_slot
            self.payload_slot += 1
        return job.EncodeDescriptor(mode=mode, a=a, e=e, start=start, latest_start=latest_start,
                                    payload_address=address, rnti=rnti, tag=tag, **fields)

    def submit_encode(self, items, cycle, ready=None):
        """items: (descriptor, payload bytes or None, read error) in ring order."""
        self.wait(cycle)
        for desc, data, read_error in items:
            if data is None:
                data = self.payload(self.random_bits(max(desc.a, 1)))
            slot = self.enc_producer % (1 << self.enc_size_log)
            words = " ".join(f"{w:x}" for w in desc.words())
            self.fw.append(f"M {ENC_BASE + 64 * slot:x} {words}")
            block = data.ljust(64, b"\0")
            payload_words = [int.from_bytes(block[4 * i:4 * i + 4], "little") for i in range(16)]
            if desc.payload_address % job.ENC_PAYLOAD_ALIGN == 0:
                self.fw.append(f"M {desc.payload_address:x} "
                               + " ".join(f"{w:x}" for w in payload_words))
            if read_error:
                self.fw.append(f"J r {desc.payload_address:x} {SLVERR}")
            self.enc_producer = (self.enc_producer + 1) % (1 << 16)
            window = ready if ready is not None else (cycle, cycle + READY_MARGIN)
            self.enc_phase.jobs.append(job.EncodeInput(desc, bytes(data), window, read_error))
        self.write(REG_ENC_PROD, self.enc_producer)

    def hold(self, cycle, held):
        """The modulator holds m_axis_enc_tready low from cycle on, or lets it go."""
        self.wait(cycle)
        self.fw.append(f"H {int(held)}")
        if held:
            self.hold_from = cycle
        else:
            self.enc_phase.stall.append((self.hold_from, cycle))
            self.hold_from = None

    def consume_encode(self, count, timeout=400000):
        self.fw.append(f"E {count} {timeout}")

    def measure_encode(self, first_tag, count, target):
        """Cycles between the first beats of jobs k and k + 2 of count jobs from first_tag on,
        each at most target."""
        self.fw.append(f"G {first_tag:x} {count} {target}")

    def loopback(self, seq, tag, desc, magnitude=20, offset=0, length=None):
        """An occasion built by the bench from the coded bits of encode job tag."""
        length = offset + desc.e if length is None else length
        occasion = job.Occasion(seq, [0] * length, 0, None)
        self.phase.occasions.append(occasion)
        self.enc_phase.loops.append(Loopback(seq, tag, magnitude, offset, desc.e, occasion))

    def finish_encode(self):
        self.expect_reg(REG_ENC_CONS, self.enc_producer)

    def phase_ends(self):
        ends = super().phase_ends()
        for number, phase in enumerate(self.enc_phases):
            for result in phase.results:
                ends[number] = max([ends[number]] + [c for c in result.start + result.produced
                                                     if c is not None])
        return ends

    def solve(self):
        read_latency = (self.cfg.get("read_latency_min", 4), self.cfg.get("read_latency_max", 4))
        percent = self.cfg.get("enc_ready_percent", 100)
        for number, phase in enumerate(self.enc_phases):
            stall = list(phase.stall)
            if self.hold_from is not None and number == len(self.enc_phases) - 1:
                stall.append((self.hold_from, self.cfg["timeout"]))
            phase.results = job.encode_run(phase.jobs, self.phases[number].strobes, read_latency,
                                           stall, percent)
            by_tag = {r.desc.tag: r for r in phase.results}
            for loop in phase.loops:
                source = by_tag[loop.tag]
                if source.record.status != job.DONE:
                    raise ValueError(f"{self.name}: loopback source {loop.tag:#x} does not stream")
                bits = job.encoded_bits(source.desc, phase.jobs[source.index].data)
                for i, bit in enumerate(bits):
                    loop.occasion.llrs[loop.offset + i] = -loop.magnitude if bit else loop.magnitude
                # the bench holds the occasion until the job has streamed
                loop.occasion.present = source.produced[1] + 100
        return super().solve()

    def write_files(self, root):
        directory = super().write_files(root)
        with open(os.path.join(directory, "enc_stream.txt"), "w") as out:
            for number, phase in enumerate(self.enc_phases):
                for result in phase.results:
                    if result.record.status != job.DONE:
                        continue
                    out.write(f"J {number} {result.desc.tag:x} {len(result.beats)}\n")
                    for beat in result.beats:
                        out.write(f"{beat:016x}\n")
        with open(os.path.join(directory, "enc_expect.txt"), "w") as out:
            for number, phase in enumerate(self.enc_phases):
                for result in phase.results:
                    desc = result.desc
                    out.write(f"{number} {desc.payload_address:x} {desc.latest_start} "
                              + " ".join(f"{w:08x}" for w in result.record.words()) + "\n")
        with open(os.path.join(directory, "loop.txt"), "w") as out:
            for number, phase in enumerate(self.enc_phases):
                for loop in phase.loops:
                    out.write(f"{number} {loop.seq} {loop.tag:x} {loop.magnitude} {loop.offset} "
                              f"{loop.e}\n")
        with open(os.path.join(directory, "summary.txt"), "a") as out:
            for number, phase in enumerate(self.enc_phases):
                for result in phase.results:
                    out.write(f"phase {number} encode {result.index} tag {result.desc.tag:#06x} "
                              f"{job.STATUS_NAMES[result.record.status]:<14} start {result.start} "
                              f"produced {result.produced} beats {len(result.beats)}\n")
        return directory

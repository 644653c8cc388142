#!/usr/bin/env python3
"""Writes the seeded random top-level cases dv/tests/cases/top_random_<build>_<seed>/ from the job model."""

import argparse
import copy
import math
import re
import sys
from dataclasses import dataclass, field
from typing import List


from fslmodel import job
from fslmodel import nr
from fslmodel.scramble import pdcch_c_init
from fslmodel.topcase import (CPL_BASE, CREDITS_RESET, ENC_BASE, ID_VALUE,
                              READY_MARGIN, REG_BUILD, REG_CPL_CONS, REG_CPL_FREE, REG_CPL_PROD,
                              REG_CPL_SIZE,
                              REG_CREDITS, REG_CTRL, REG_DEC_BASE_LO, REG_DEC_CONS, REG_DEC_PROD,
                              REG_DEC_SIZE, REG_ENC_BASE_LO, REG_ENC_PROD, REG_ENC_SIZE, REG_ERROR,
                              REG_ID, REG_IRQ_COUNT, REG_IRQ_ENABLE, REG_IRQ_STATUS,
                              REG_IRQ_TIMEOUT,
                              REG_OCC_DROPS, REG_OCC_RELEASE, REG_OCC_STATUS, REG_OCC_WATERMARK,
                              REG_STATUS, DEC_BASE, REG_ENC_CONS, SLVERR, EncodeTopCase,
                              build_register)
from gen_top_cases import (BIG_BUDGET, FAR_START, PAYLOAD_SLOT_MISALIGNED, bch, dci,
                            status_summary, uci)

SEEDS = {"ue": (1101, 1102, 1103, 1104), "ue_w16": (1201,), "gnb": (2101, 2102, 2103)}
# ue_w16 is the UE build with the 16-bit cycle counter of the test parameter CYCLE_W
BUILDS = {"ue": job.UE_BUILD, "ue_w16": job.Build(2, 512, False, 8, 16), "gnb": job.GNB_BUILD}

DCI, BCH, UCI = 0, 1, 2
REG_SLOT_TIME = 0x0C0
REG_STROBE_CYCLE = 0x0C4
REG_CYCLE = 0x0C8
ERROR_RECORD_WRITE = 1 << 2
ERROR_DOORBELL = 1 << 3
DECERR = 3

# the firmware's write lands a few cycles after its wait; the model must not care where
RELEASE_SLACK = 200
# the bench's demapper may start an occasion this late (cycles) after its turn
FIRST_BEAT_DELAY = 60
# registers that hold what firmware wrote, with their values after programming
STABLE = {REG_ID: ID_VALUE, REG_CTRL: 7, REG_DEC_BASE_LO: DEC_BASE, REG_DEC_SIZE: 6,
          REG_CPL_SIZE: 7, REG_ENC_BASE_LO: ENC_BASE, REG_ENC_SIZE: 6, REG_IRQ_ENABLE: 3}
UNMAPPED = (0x02C, 0x030, 0x054, 0x074, 0x0B4, 0x0CC, 0x100, 0x800, 0xFFC)


def chance(rng, probability):
    return rng.random() < probability


def draw(rng, low, high):
    return int(rng.integers(low, high + 1))


def pick(rng, values):
    return values[int(rng.integers(0, len(values)))]


def legal(mode, a, e):
    try:
        nr.construct(mode, a, e)
    except nr.ConstructionError:
        return False
    return True


def rnti(rng):
    return draw(rng, 1, 0xFFFE)


@dataclass
class Batch:
    cycle: int
    descs: list
    ready: int


@dataclass
class EncodeBatch:
    cycle: int
    items: list


@dataclass
class Plan:
    strobes: List[tuple] = field(default_factory=list)
    batches: List[Batch] = field(default_factory=list)
    occasions: list = field(default_factory=list)
    releases: List[tuple] = field(default_factory=list)
    enc_batches: List[EncodeBatch] = field(default_factory=list)
    holds: List[tuple] = field(default_factory=list)
    registers: List[tuple] = field(default_factory=list)
    record_errors: List[int] = field(default_factory=list)
    cpl_pauses: List[tuple] = field(default_factory=list)


class RandomCase:
    def __init__(self, build_name, seed):
        self.build_name = build_name
        self.build = BUILDS[build_name]
        # budgets and latest starts stay below 2^(CYCLE_W - 2)
        limit = (1 << (self.build.cycle_bits - 2)) - 1
        self.big = min(BIG_BUDGET, limit)
        self.far = min(FAR_START, limit)
        self.seed = seed
        self.case = EncodeTopCase(f"top_random_{build_name}_{seed}", seed, self.build, encode=1)
        self.rng = rng = self.case.rng
        self.settings = dict(
            arready_percent=draw(rng, 20, 100), rvalid_percent=draw(rng, 20, 100),
            awready_percent=draw(rng, 15, 100), wready_percent=draw(rng, 15, 100),
            bvalid_percent=draw(rng, 15, 100), llr_percent=draw(rng, 40, 100),
            axil_percent=draw(rng, 40, 100), enc_ready_percent=draw(rng, 40, 100),
            read_latency_min=draw(rng, 2, 6), read_latency_max=draw(rng, 8, 40),
            write_latency_min=draw(rng, 2, 6), write_latency_max=draw(rng, 8, 60))
        self.case.cfg.update(self.settings)
        self.case.set_stretch()
        self.plan = Plan()
        self.next_seq = draw(self.rng, 1, 200)
        self.tag = 0
        self.irq_count = pick(self.rng, (1, 1, 2, 3, 5))
        self.irq_timeout = 0 if self.irq_count == 1 else draw(self.rng, 1, 2)

    # model
    def slow_stretch(self):
        return self.case.stretch[1]

    def decide(self, end=1):
        """Decisions of every planned decode job, and occasion fates at the slow end of the stream."""
        checked = []
        for batch, window in zip(self.plan.batches, self.windows()):
            for desc in batch.descs:
                status, code = job.check_decode(desc, self.build)
                timing = job.job_timing(code, desc) if status is None else job.Timing()
                checked.append((desc, status, timing, window[end]))
        decisions = job.decide_all(checked, job.Timer.from_port(self.plan.strobes), self.build.engines,
                                   self.build.cycle_bits)
        for decision, item in zip(decisions, checked):
            decision.t_rr = item[2].t_rr
        fates, status = job.simulate_occasions(self.plan.occasions, decisions,
                                               [item[0] for item in checked], self.plan.releases,
                                               self.slow_stretch(), FIRST_BEAT_DELAY)
        return decisions, fates, status

    def windows(self):
        """Earliest and latest cycle at which each batch's descriptors are read."""
        return [(batch.cycle, batch.ready) for batch in self.plan.batches]

    def new_tag(self, base):
        self.tag += 1
        return base | self.tag

    def new_seq(self):
        seq = self.next_seq
        self.next_seq = (self.next_seq + draw(self.rng, 1, 2)) % (1 << 16)
        return seq

    # decode jobs
    def figure_cost(self, desc):
        status, code = job.check_decode(desc, self.build)
        if status == job.BAD_DESCRIPTOR:
            return 4 + 3
        if code.N > self.build.n_max:
            return 14 + 3
        program = job.sch.decompose(code.leafmap)
        # an interleaved candidate needs its highest bundle first
        extra = 100 if desc.pdcch and desc.interleaved else 0
        return job.t_cons(code, program) + 5 + extra + 3

    def coreset(self, offset, seq, start, llrs):
        """A blind search over one CORESET of the occasion, with up to four DCIs sent in it."""
        rng = self.rng
        cces = pick(rng, (8, 12, 16, 16, 24, 32))
        while cces > 8 and offset + 108 * cces > job.OCC_BUFFER_LLRS:
            cces -= 4
        duration = pick(rng, (1, 1, 2, 3))
        mapping = {}
        if chance(rng, 0.35):
            bundles = (1, 2) if duration == 3 else (0, 2)
            options = [(b, r) for b in bundles for r in (0, 1, 2)
                       if (6 * cces) % (job.SIZE_CODES[b] * job.SIZE_CODES[r]) == 0]
            bundle, rows = pick(rng, options)
            mapping = dict(interleaved=True, bundle=bundle, il_size=rows, shift=draw(rng, 0, 274))
        rntis = [rnti(rng) for _ in range(draw(rng, 1, 4))]
        if len(rntis) > 1 and chance(rng, 0.15):
            rntis[-1] = rntis[0]
        descramble = chance(rng, 0.9)
        c_init = (pdcch_c_init(rntis[0], draw(rng, 0, 1007)) if chance(rng, 0.7)
                  else draw(rng, 0, (1 << 31) - 1))
        sizes = sorted({draw(rng, 12, 140) for _ in range(draw(rng, 1, 2))})
        levels = [level for level in range(5) if (1 << level) <= cces]
        levels = sorted(set(pick(rng, levels) for _ in range(draw(rng, 2, 4))))
        descs = []
        for level in levels:
            positions = list(range(0, cces, 1 << level))
            count = min(len(positions), draw(rng, 1, 4))
            firsts = sorted(int(p) for p in rng.choice(positions, count, replace=False))
            for first in firsts:
                for a in sizes:
                    if not legal(DCI, a, 108 << level):
                        continue
                    desc = dci(a, level, first, cces, start=start, budget=self.big,
                               occasion=seq, tag=self.new_tag(0x1000), duration=duration,
                               offset=offset, rntis=rntis, c_init=c_init, **mapping)
                    desc.descramble = descramble
                    descs.append(desc)
        if not descs:
            return [], offset
        rng.shuffle(descs)
        used = set()
        for desc in descs[:draw(rng, 1, 4)]:
            cover = set(range(desc.first_cce, desc.first_cce + (1 << desc.al_log2)))
            if cover & used:
                continue
            used |= cover
            sent = pick(rng, rntis) if chance(rng, 0.85) else rnti(rng)
            self.case.transmit(llrs, desc, rnti=sent, es_n0_db=float(rng.uniform(1.0, 9.0)))
        return descs, offset + 108 * cces

    def uci_group(self, offset, seq, start, llrs, count):
        rng = self.rng
        descs = []
        for _ in range(count):
            while True:
                a = draw(rng, 12, 189)
                k = a + (6 if a <= 19 else 11)
                if chance(rng, 0.15):
                    e = (1 << draw(rng, 6, 10)) + draw(rng, -1, 1)
                else:
                    e = int(round(math.exp(rng.uniform(math.log(k + 3), math.log(3000)))))
                if legal(UCI, a, e) and offset + e <= len(llrs):
                    break
            desc = uci(a, e, start, self.big, seq, self.new_tag(0x2000), offset)
            if chance(rng, 0.85):
                es_n0 = 10 * math.log10(k / e) + float(rng.uniform(0.0, 7.0))
                self.case.transmit(llrs, desc, es_n0_db=es_n0)
            descs.append(desc)
            offset += e + draw(rng, 0, 40)
        return descs, offset

    def bad_descriptor(self, template):
        """A copy of a valid job that fails one of the descriptor checks."""
        rng = self.rng
        while True:
            desc = copy.copy(template)
            desc.tag = self.new_tag(0x3000)
            kind = draw(rng, 0, 12)
            if kind == 0:
                desc.opcode = pick(rng, (0x00, 0x02, 0x81, 0xFF))
            elif kind == 1:
                desc.mode = 3
            elif kind == 2:
                desc.a = pick(rng, (0, 11, 141, 255)) if desc.mode == DCI else 31
            elif kind == 3:
                desc.rnti_count = pick(rng, (0, 5, 7))
            elif kind == 4 and desc.pdcch:
                desc.first_cce = desc.coreset_cces - (1 << desc.al_log2) + 1
            elif kind == 5 and desc.pdcch:
                desc.e += pick(rng, (-108, 1, 108))
            elif kind == 6 and desc.pdcch:
                desc.al_log2 = draw(rng, 5, 7)
            elif kind == 7 and desc.pdcch:
                desc.duration = 0
            elif kind == 8 and desc.pdcch:
                desc.llr_offset = job.OCC_BUFFER_LLRS - 108 * desc.coreset_cces + draw(rng, 1, 200)
            elif kind == 9 and desc.pdcch:
                desc.interleaved = True
                desc.bundle, desc.il_size, desc.shift = pick(
                    rng, ((3, 0, 0), (0, 3, 0), (2, 0, 275), (2, 0, 511), (1 if desc.duration < 3 else 0, 0, 0)))
            elif kind == 10:
                desc.pdcch = False
                desc.llr_offset = job.OCC_BUFFER_LLRS - desc.e + draw(rng, 1, 100)
            elif kind == 11 and desc.pdcch:
                desc.mode = BCH
                desc.a = 32
            elif kind == 12:
                desc.e = 8193 + draw(rng, 0, 100)
            if job.check_decode(desc, self.build)[0] == job.BAD_DESCRIPTOR:
                return desc

    def budgets(self, descs, first_index):
        """Budgets at, one short of, below and above each job's predicted latency, in ring order."""
        rng = self.rng
        for number, desc in enumerate(descs):
            if job.check_decode(desc, self.build)[0] is not None:
                continue
            kind = pick(rng, ("big", "big", "big", "exact", "short", "below", "above"))
            if kind == "big":
                continue
            decision = self.decide()[0][first_index + number]
            if decision.tick is None or decision.done is None:
                continue
            exact = decision.done - decision.tick
            desc.budget = min(self.big, {"exact": exact, "short": exact - 1,
                           "below": max(0, exact - draw(rng, 2, exact)),
                           "above": exact + draw(rng, 1, 3000)}[kind])

    def occasion_llrs(self, size):
        return self.case.noise(-(-size // job.LLRS_PER_BEAT) * job.LLRS_PER_BEAT)

    def limit_jobs(self, descs):
        return descs

    # draw ranges and chances of slot_jobs
    SLOT = dict(uci_group=(2, 5), uci_search_chance=0.5, uci_search=(2, 6), dci_search=(5, 14),
                bch_chance=0.4, bch_864=0.7, bad=(0, 2), missing=0.2)

    def slot_jobs(self, seq, start):
        """Decode jobs of one tick and the LLRs of their occasion."""
        rng = self.rng
        knobs = self.SLOT
        llrs = self.occasion_llrs(job.OCC_BUFFER_LLRS)
        descs = []
        offset = draw(rng, 0, 40)
        if self.build.uplink:
            group, offset = self.uci_group(offset, seq, start, llrs, draw(rng, *knobs["uci_group"]))
            descs += group
            if chance(rng, knobs["uci_search_chance"]):
                search, offset = self.coreset(offset, seq, start, llrs)
                descs += search[:draw(rng, *knobs["uci_search"])]
        else:
            search, offset = self.coreset(offset, seq, start, llrs)
            descs += search[:draw(rng, *knobs["dci_search"])]
        if chance(rng, knobs["bch_chance"]):
            e = 864 if chance(rng, knobs["bch_864"]) else draw(rng, 56, 1500)
            if not legal(BCH, 32, e) or offset + e > job.OCC_BUFFER_LLRS - 100:
                e = 864
            desc = bch(start=start, budget=self.big, occasion=seq, tag=self.new_tag(0x4000),
                       offset=offset)
            desc.e = e
            self.case.transmit(llrs, desc, es_n0_db=float(rng.uniform(-2.0, 4.0)))
            descs.insert(draw(rng, 0, len(descs)), desc)
            offset += e
        if not self.build.uplink and chance(rng, 0.4):
            descs.insert(draw(rng, 1, len(descs)),
                         uci(100, 500, start, self.big, seq, self.new_tag(0x5000)))
        for _ in range(draw(rng, *knobs["bad"])):
            descs.insert(draw(rng, 1, len(descs)), self.bad_descriptor(pick(rng, descs)))
        if chance(rng, knobs["missing"]):
            missing = copy.copy(pick(rng, [d for d in descs if job.check_decode(d, self.build)[0] is None]))
            missing.tag = self.new_tag(0x6000)
            missing.occasion = (seq + 0x4000) % (1 << 16)
            missing.last_of_occasion = False
            descs.insert(draw(rng, 1, len(descs)), missing)
        descs = self.limit_jobs(descs)
        length = offset + draw(rng, 0, 100)
        if chance(rng, 0.15):
            # a short occasion: the jobs that read past its end are INPUT_ERROR
            length = draw(rng, length // 3, length)
        length = max(length, job.LLRS_PER_BEAT)
        return descs, llrs[:-(-length // job.LLRS_PER_BEAT) * job.LLRS_PER_BEAT]

    # timeline
    def place_slots(self):
        rng = self.rng
        plan = self.plan
        slots = draw(rng, 4, 5) if not self.build.uplink else draw(rng, 3, 4)
        slot_value = draw(rng, 1, 50)
        tick = 0
        submit = 600
        last_produced = 0
        self.slot_values = []
        self.slot_occasions = []
        for number in range(slots):
            late = []
            # a tick is compared in CYCLE_W-bit serial order, so a job must reach the head
            # well within half the counter range of it
            late_submit = max(submit, last_produced + draw(rng, 100, 600))
            if number > 0 and chance(rng, 0.5) and late_submit + READY_MARGIN - tick < self.far:
                # jobs whose tick has passed, fetched while every engine is idle, so that their
                # LATE records cannot fall between other records
                previous = self.slot_values[-1]
                submit = late_submit
                # one only: a second one would be decided C_ADM after the first, in time
                template = next(d for b in reversed(plan.batches) for d in b.descs
                                if job.check_decode(d, self.build)[0] is None)
                desc = copy.copy(template)
                desc.tag = self.new_tag(0x7000)
                desc.last_of_occasion = False
                desc.start = previous
                late.append(desc)
            slot_value += 1 if chance(rng, 0.7) else 2
            seq = self.new_seq()
            descs, llrs = self.slot_jobs(seq, slot_value)
            if chance(rng, 0.25) and self.slot_values:
                # a START that is never strobed: LATE at the next tick
                skipped = copy.copy(descs[0])
                skipped.tag = self.new_tag(0x8000)
                skipped.start = slot_value - 1 if slot_value - 1 > self.slot_values[-1] else slot_value
                skipped.last_of_occasion = False
                if skipped.start != slot_value:
                    descs.insert(0, skipped)
            release = "fw" if chance(rng, 0.35) else "last"
            if release == "last":
                # a bad descriptor moves no watermark, so the flag goes on a job that passes
                passing = [d for d in descs if d.occasion == seq
                           and job.check_decode(d, self.build)[0] != job.BAD_DESCRIPTOR]
                passing[-1].last_of_occasion = True
                if chance(rng, 0.3):
                    bad = self.bad_descriptor(passing[-1])
                    descs.insert(descs.index(passing[-1]), bad)
            ready = submit + READY_MARGIN
            previous_ready = plan.batches[-1].ready if plan.batches else 0
            for desc in late + descs:
                ready = max(ready, previous_ready) + self.figure_cost(desc)
                previous_ready = ready
            batch = Batch(submit, late + descs, ready)
            plan.batches.append(batch)
            occasion = job.Occasion(seq, llrs, present=submit)
            plan.occasions.append(occasion)
            self.slot_occasions.append(occasion)
            gap = draw(rng, 6000, 16000)
            if self.build.cycle_bits < 32 and number > 0 and chance(rng, 0.5):
                # an idle gap of about half the counter range
                gap = (1 << (self.build.cycle_bits - 1)) + draw(rng, -3000, 3000)
            tick = max(tick + gap, ready + draw(rng, 300, 1500))
            plan.strobes.append((tick, slot_value))
            # the occasion must be in its buffer before the first load, at the slowest stream
            for _ in range(20):
                fates = self.decide()[1]
                fate = [f for f in fates if f.seq == seq][-1]
                if fate.last_beat is not None and fate.last_beat + 20 < tick:
                    break
                tick = (fate.last_beat if fate.last_beat is not None else tick) + draw(rng, 500, 2000)
                plan.strobes[-1] = (tick, slot_value)
            else:
                raise ValueError(f"{self.case.name}: occasion {seq} never finds a buffer")
            self.slot_values.append(slot_value)
            first_index = sum(len(b.descs) for b in plan.batches[:-1])
            self.budgets(batch.descs, first_index)
            decisions = self.decide()[0]
            mine = decisions[first_index:]
            if release == "fw":
                decided = max(d.decision for d, desc in zip(mine, batch.descs) if desc.occasion == seq)
                plan.releases.append((decided + draw(rng, 100, 3000), seq))
            if chance(rng, 0.2) and number > 0:
                # the previous occasion again, once it is below the watermark: dropped
                prior = self.slot_occasions[-2]
                marks = [c for c, q in plan.releases if q == prior.seq]
                marks += [d.decision + job.D_ADM for d, desc in zip(decisions, self.all_descs())
                          if desc.occasion == prior.seq and desc.last_of_occasion
                          and d.status != job.BAD_DESCRIPTOR]
                if marks:
                    plan.occasions.append(job.Occasion(prior.seq, self.case.noise(320),
                                                       present=max(marks) + RELEASE_SLACK + 100))
            last_produced = max(d.produced for d in decisions)
            submit = tick + draw(rng, 50, 3000)
        self.end = max(last_produced, tick) + 2000

    def all_descs(self):
        return [d for b in self.plan.batches for d in b.descs]

    # encode jobs
    def encode_job(self, start, latest):
        rng = self.rng
        case = self.case
        mode = pick(rng, (DCI, DCI, BCH, UCI, UCI))
        while True:
            if mode == DCI:
                a = draw(rng, 12, 140)
                e = 108 << draw(rng, 0, 4) if chance(rng, 0.6) else draw(rng, a + 24, 1800)
            elif mode == BCH:
                a = 32
                e = 864 if chance(rng, 0.6) else draw(rng, 56, 2000)
            else:
                a = draw(rng, 12, 189)
                k = a + (6 if a <= 19 else 11)
                e = int(round(math.exp(rng.uniform(math.log(k + 3), math.log(8192)))))
            if legal(mode, a, e):
                break
        desc = case.enc_desc(mode, a, e, start, latest, self.new_tag(0x9000),
                             rnti(rng) if mode == DCI else 0)
        if chance(rng, 0.08):
            kind = draw(rng, 0, 4)
            if kind == 0:
                desc.opcode = pick(rng, (0x00, 0x01, 0x42))
            elif kind == 1:
                desc.mode = 3
            elif kind == 2:
                desc.a = {DCI: 141, BCH: 33, UCI: 190}[mode]
            elif kind == 3:
                desc.e = draw(rng, 1, a + 5) if mode != BCH else 55
            else:
                desc.payload_address = PAYLOAD_SLOT_MISALIGNED + 16 * draw(rng, 0, 1) + draw(rng, 0, 3) * 4
            if job.check_encode(desc)[0] != job.BAD_DESCRIPTOR:
                desc.opcode = 0x01
        data = case.payload(case.random_bits(max(desc.a, 1)))
        return [desc, data, chance(rng, 0.07) and job.check_encode(desc)[0] is None]

    def place_encodes(self):
        rng = self.rng
        ticks = [c for c, _ in self.plan.strobes]
        previous_top = None
        for number, (tick, slot) in enumerate(self.plan.strobes):
            low = 400 if number == 0 else ticks[number - 1] + 100
            high = tick - READY_MARGIN - 600
            if high < low:
                continue
            cycle = draw(rng, low, high)
            items = []
            if number > 0 and cycle + READY_MARGIN - ticks[number - 1] < self.far:
                passed = self.slot_values[number - 1]
                if number > 1 and previous_top is not None and previous_top <= self.slot_values[number - 2] \
                        and chance(rng, 0.6):
                    items.append(self.encode_job(self.slot_values[number - 2], self.far))
                for _ in range(draw(rng, 0, 3)):
                    latest = pick(rng, (self.far, self.far, 0, 1, draw(rng, 2, min(30000, self.far))))
                    items.append(self.encode_job(passed, latest))
            future = draw(rng, 1, 6) if chance(rng, 0.8) else 0
            for _ in range(future):
                latest = pick(rng, (self.far, self.far, self.far, 0, 1, draw(rng, 2, min(20000, self.far))))
                items.append(self.encode_job(slot, latest))
            if not items:
                continue
            self.plan.enc_batches.append(EncodeBatch(cycle, items))
            previous_top = max(item[0].start for item in items)
        self.draw_holds(ticks[-1] + 3000, (0, 2), 5000)

    def draw_holds(self, span, count, longest):
        """Stream holds of the modulator, apart from each other and from the planned ones."""
        rng = self.rng
        for _ in range(draw(rng, *count)):
            first = draw(rng, 1000, span)
            length = draw(rng, 300, longest)
            if all(first > b + 100 or first + length + 100 < a for a, b in self.plan.holds):
                self.plan.holds.append((first, first + length))
        self.plan.holds.sort()

    def encode_inputs(self):
        inputs = []
        for batch in self.plan.enc_batches:
            for desc, data, read_error in batch.items:
                inputs.append(job.EncodeInput(desc, bytes(data),
                                              (batch.cycle, batch.cycle + READY_MARGIN), read_error))
        return inputs

    def settle_encodes(self):
        """Give a job whose LATE refusal depends on the encoder's speed an unbounded latest start."""
        latency = (self.settings["read_latency_min"], self.settings["read_latency_max"])
        for _ in range(100):
            try:
                return job.encode_run(self.encode_inputs(), self.plan.strobes, latency,
                                      self.plan.holds, self.settings["enc_ready_percent"])
            except ValueError as error:
                found = re.search(r"tag (0x[0-9a-f]+)", str(error))
                if not found or "strobe falls" in str(error):
                    raise
                tag = int(found.group(1), 16)
                for batch in self.plan.enc_batches:
                    for item in batch.items:
                        if item[0].tag == tag:
                            item[0].latest_start = self.far
        raise ValueError(f"{self.case.name}: encode jobs do not settle")

    # registers
    def free_cycle(self, low, high, events):
        for _ in range(50):
            cycle = draw(self.rng, low, high)
            if all(abs(cycle - other) > 200 for other in events):
                return cycle
        return None

    def place_cpl_pause(self, submissions, events):
        """CPL_EN cleared for a while between fetches: the records wait in the result queue."""
        rng = self.rng
        edges = sorted(submissions) + [self.end]
        gaps = [(a + READY_MARGIN + 500, b - 300) for a, b in zip(edges, edges[1:])
                if b - 300 - (a + READY_MARGIN + 500) > 2000]
        if not gaps:
            return
        low, high = pick(rng, gaps)
        first = draw(rng, low, high - 1500)
        last = min(high, first + draw(rng, 1500, 15000))
        self.plan.cpl_pauses.append((first, last))
        events += [first, last]

    def ctrl_at(self, cycle):
        paused = any(first <= cycle <= last + 200 for first, last in self.plan.cpl_pauses)
        return 3 if paused else 7

    def place_registers(self, events):
        rng = self.rng
        ticks = sorted(self.plan.strobes)
        first_seq = min(o.seq for o in self.plan.occasions)
        for _ in range(draw(rng, 8, 16)):
            cycle = self.free_cycle(300, ticks[-1][0], events)
            if cycle is None:
                continue
            kind = draw(rng, 0, 10)
            if kind == 10 and any(cycle < other < cycle + 4000 for other in events):
                kind = 0
            events.append(cycle)
            if kind == 8:
                self.case.cfg["allowed_errors"] |= ERROR_DOORBELL
                self.case.cfg["required_errors"] |= ERROR_DOORBELL
            if kind == 9:
                # a release of a number below every occasion changes nothing
                self.plan.releases.append((cycle, (first_seq - draw(rng, 1, 40)) % (1 << 16)))
            self.plan.registers.append((cycle, kind, draw(rng, 0, 1 << 20)))

    def register_commands(self, cycle, kind, value):
        """fw.txt lines of one random register access, checked against the state at cycle."""
        case = self.case
        ticks = sorted(self.plan.strobes)
        after = [t for t in ticks if t[0] >= cycle]
        stable = dict(STABLE)
        stable[REG_CTRL] = self.ctrl_at(cycle)
        if kind == 0:
            address = sorted(stable)[value % len(stable)]
            case.expect_reg(address, stable[address])
        elif kind == 1:
            handshake = cycle
            if after and after[0][0] < cycle + 1500:
                handshake = after[0][0] + 20
                case.wait(handshake)
            seen, slot, strobe = job.strobe_registers(ticks, handshake)
            case.expect_reg(REG_SLOT_TIME, slot)
            case.expect_reg(REG_STROBE_CYCLE, strobe % (1 << self.build.cycle_bits))
            case.expect_reg(REG_STATUS, 0x20 if seen else 0, 0x23)
        elif kind == 2:
            address = UNMAPPED[value % len(UNMAPPED)]
            case.fw.append(f"A {address:03x} 0 ffffffff {SLVERR}")
            case.fw.append(f"U {address:03x} {value:x} f {SLVERR}")
        elif kind == 3:
            # a write without all four strobes changes nothing
            address = pick(self.rng, (REG_IRQ_ENABLE, REG_CTRL, REG_DEC_SIZE))
            strobes = draw(self.rng, 0, 14)
            case.fw.append(f"U {address:03x} 0 {strobes:x} {SLVERR}")
            case.expect_reg(address, stable[address])
        elif kind == 4:
            # base, size and consumer index of an enabled ring ignore writes
            case.write(REG_DEC_BASE_LO, 0x0009_0000)
            case.write(REG_ENC_SIZE, 2)
            case.write(REG_DEC_CONS, value & 0xFFFF)
            case.expect_reg(REG_DEC_BASE_LO, DEC_BASE)
            case.expect_reg(REG_ENC_SIZE, 6)
        elif kind == 5:
            case.write(REG_ID, value)
            case.write(REG_BUILD, value)
            case.expect_reg(REG_ID, ID_VALUE)
            case.expect_reg(REG_BUILD, build_register(self.build))
            case.fw.append(f"A {REG_OCC_RELEASE:03x} 0 ffffffff 0")
        elif kind == 6:
            case.expect_reg(REG_DEC_PROD, case.producer)
            case.expect_reg(REG_ENC_PROD, case.enc_producer)
            case.expect_reg(REG_IRQ_COUNT, self.irq_count)
            case.expect_reg(REG_IRQ_TIMEOUT, self.irq_timeout)
        elif kind == 7:
            case.expect_reg(REG_ERROR, 0, ~case.cfg["allowed_errors"] & 0xFFFFFFFF)
            case.expect_reg(REG_CPL_CONS, 0)
        elif kind == 8:
            # doorbells past the ring size and a consumer index past the producer are ignored
            case.write(REG_DEC_PROD, case.producer + 65 + value % 1000)
            case.write(REG_ENC_PROD, case.enc_producer + 65 + value % 1000)
            # a disabled completion ring takes any consumer index while it is idle
            if stable[REG_CTRL] & 4:
                case.write(REG_CPL_CONS, 0xFFFF - value % 100)
            case.expect_reg(REG_DEC_PROD, case.producer)
            case.expect_reg(REG_ENC_PROD, case.enc_producer)
            case.expect_reg(REG_CPL_CONS, 0)
            case.expect_reg(REG_ERROR, ERROR_DOORBELL, ERROR_DOORBELL)
        elif kind == 9:
            # the stale release is in the plan's releases
            pass
        else:
            # every descriptor written so far is fetched
            case.poll(REG_DEC_CONS, case.producer, timeout=3000)
            case.poll(REG_ENC_CONS, case.enc_producer, timeout=3000)

    # case
    def generate(self):
        case = self.case
        plan = self.plan
        self.place_slots()
        self.place_encodes()
        self.settle_encodes()
        decode_count = len(self.all_descs())
        encode_count = len(self.encode_inputs())
        if decode_count > 1 << 6:
            raise ValueError(f"{case.name}: {decode_count} decode jobs overflow the decode ring")
        if decode_count + encode_count > 120:
            raise ValueError(f"{case.name}: {decode_count + encode_count} records overflow the "
                             "completion ring before firmware collects them")
        if chance(self.rng, 0.5):
            slot = draw(self.rng, 0, decode_count + encode_count - 1)
            plan.record_errors.append(CPL_BASE + 64 * slot)
            case.cfg["allowed_errors"] = ERROR_RECORD_WRITE
            case.cfg["required_errors"] = ERROR_RECORD_WRITE

        submissions = [b.cycle for b in plan.batches] + [b.cycle for b in plan.enc_batches]
        events = submissions + [c for c, _ in plan.releases] + [c for h in plan.holds for c in h]
        if chance(self.rng, 0.6):
            self.place_cpl_pause(submissions, events)
        self.place_registers(events)

        # firmware program in time order
        case.program(irq_count=self.irq_count)
        if self.irq_timeout:
            case.write(REG_IRQ_TIMEOUT, self.irq_timeout)
        case.program_encode()
        for address in plan.record_errors:
            case.fw.append(f"J w {address:x} {DECERR}")
        timeline = [(b.cycle, 0, "decode", b) for b in plan.batches]
        timeline += [(b.cycle, 1, "encode", b) for b in plan.enc_batches]
        timeline += [(c, 2, "release", q) for c, q in plan.releases]
        timeline += [(h[0], 3, "hold", True) for h in plan.holds]
        timeline += [(h[1], 3, "hold", False) for h in plan.holds]
        timeline += [(c, 4, "register", (k, v)) for c, k, v in plan.registers]
        timeline += [(c, 5, "ctrl", value) for pause in plan.cpl_pauses
                     for c, value in zip(pause, (3, 7))]
        for cycle, _, what, item in sorted(timeline, key=lambda entry: entry[:2]):
            if what == "decode":
                case.submit(item.descs, cycle, ready=(cycle, item.ready))
            elif what == "encode":
                case.submit_encode(item.items, cycle)
            elif what == "release":
                case.release(cycle, item)
            elif what == "hold":
                case.hold(cycle, item)
            elif what == "ctrl":
                case.wait(cycle)
                case.write(REG_CTRL, item)
            else:
                case.wait(cycle)
                self.register_commands(cycle, *item)
        case.phase.strobes = list(plan.strobes)
        case.phase.occasions = list(plan.occasions)

        # records, then the state once everything has drained
        encode_results = self.settle_encodes()
        finished = max([self.end] + [max(r.produced) for r in encode_results if r.produced])
        if self.irq_timeout:
            # the coalescing timer counts strobes, so a few more follow the last record
            for number in range(3 * self.irq_timeout + 3):
                case.phase.strobes.append((finished + 2000 * (number + 1), 60000 + number))
            finished += 2000 * (3 * self.irq_timeout + 4)
        case.consume(decode_count, timeout=finished + 100000)
        case.consume_encode(encode_count, timeout=100000)
        top = max(o.seq for o in plan.occasions)
        case.release(finished, top)
        case.poll(REG_OCC_STATUS, 0)
        case.expect_reg(REG_OCC_WATERMARK, 0x80000000 | top)
        case.expect_reg(REG_CPL_PROD, decode_count + encode_count)
        case.poll(REG_CREDITS, CREDITS_RESET)
        case.poll(REG_CPL_FREE, 1 << 7)
        case.poll(REG_STATUS, 0x20, 0x3F)
        case.finish_encode()
        drops = job.occasion_drops(case.run_model(0, case.phase, False)[1])
        case.expect_reg(REG_OCC_DROPS, drops)
        case.expect_reg(REG_ERROR, 0, ~case.cfg["allowed_errors"] & 0xFFFFFFFF)
        case.expect_reg(REG_DEC_CONS, case.producer)

        # a reset in the middle of a blind search, then traffic from the first cycle after it
        self.reset_in_traffic(finished + 25000)
        self.after_reset()
        case.solve()
        self.check_release_slack(case.phases[0])
        return case

    # reset in mid-traffic
    def search(self, seq, start, llrs, count):
        """At least count candidates of one CORESET, every one of which passes the checks."""
        for _ in range(50):
            descs, end = self.coreset(draw(self.rng, 0, 40), seq, start, llrs)
            descs = [d for d in descs if job.check_decode(d, self.build)[0] is None]
            if len(descs) >= count:
                return descs[:count], end
        raise ValueError(f"{self.case.name}: no CORESET of {count} candidates")

    def long_encodes(self, start, count):
        """UCI encode jobs of at least 64 beats each, so that one is streaming at any time."""
        rng = self.rng
        items = []
        for _ in range(count):
            while True:
                a = draw(rng, 20, 150)
                e = draw(rng, 4096, 8192)
                if legal(UCI, a, e):
                    break
            desc = self.case.enc_desc(UCI, a, e, start, self.far, self.new_tag(0xA000))
            items.append((desc, self.case.payload(self.case.random_bits(a)), False))
        return items

    def reset_in_traffic(self, begin):
        """Phase 0 ends with a search decoding, its occasion held, the next occasion arriving,
        the next search's descriptors being read and encode jobs streaming, and a reset hits
        all of them on one cycle."""
        rng = self.rng
        case = self.case
        phase = case.phase
        slot = max([s for _, s in phase.strobes] + self.slot_values) + 2
        # the search that decodes while the reset comes
        seq = self.new_seq()
        llrs = self.occasion_llrs(job.OCC_BUFFER_LLRS)
        descs, end = self.search(seq, slot, llrs, draw(rng, 8, 12))
        descs[-1].last_of_occasion = True
        ready = begin + READY_MARGIN
        for desc in descs:
            ready += self.figure_cost(desc)
        tick = ready + 500
        case.strobe(tick, slot)
        case.occasion(seq, llrs[:-(-(end + 50) // job.LLRS_PER_BEAT) * job.LLRS_PER_BEAT],
                      present=begin)
        case.submit(descs, begin, ready=(begin, ready))
        case.submit_encode(self.long_encodes(slot, draw(rng, 5, 7)), begin)
        decisions = {r.desc.tag: r.decision for r in case.run_model(0, phase, False)[0]}
        searched = [decisions[d.tag] for d in descs]
        if any(d.status != job.FOUND for d in searched):
            raise ValueError(f"{case.name}: a job of the search before the reset is refused")
        first = min(d.dec_start for d in searched) + 20
        last = max(d.done for d in searched) - 100
        if last < first + 1500:
            raise ValueError(f"{case.name}: the search before the reset is too short")
        # the next occasion streams from the first decode on, the next search is read on a
        # later cycle, and the bench resets once the reads, that occasion and an encode job
        # are all in flight
        next_seq = self.new_seq()
        later_llrs = self.occasion_llrs(job.OCC_BUFFER_LLRS)
        later, _ = self.search(next_seq, slot + 1, later_llrs, draw(rng, 10, 14))
        later_ready = last + READY_MARGIN + sum(self.figure_cost(d) for d in later)
        case.strobe(later_ready + 1000, slot + 1)
        case.occasion(next_seq, later_llrs, present=first - 50)
        case.wait(first)
        case.fw.append(f"V 8 {last - first}")
        case.submit(later, first, ready=(first, last + READY_MARGIN))
        self.cut_occasion = next_seq
        case.cfg["reset_in_traffic"] = 1
        case.cfg["reset_in_stream"] = 1
        case.reset(draw(rng, 2, 12), window=(first, last))

    def after_reset(self):
        """First-cycle access and LLR beat, the reset values, and a short run of every kind."""
        rng = self.rng
        case = self.case
        first_seq = min(o.seq for o in case.phases[0].occasions)
        access = draw(rng, 0, 5)
        if access == 0:
            case.expect_reg(REG_ID, ID_VALUE)
        elif access == 1:
            # the read is presented on the last cycle in reset, its handshake comes on the first
            # cycle after it, on which the counter is zero, and it is performed on cycle 1
            case.expect_reg(REG_CYCLE, 1)
        elif access == 2:
            case.expect_reg(REG_STATUS, 0, 0x3F)
        elif access == 3:
            case.write(REG_IRQ_COUNT, 0x1234)
            case.expect_reg(REG_IRQ_COUNT, 0x1234)
        elif access == 4:
            case.expect_reg(REG_OCC_WATERMARK, 0)
        else:
            case.expect_reg(REG_CREDITS, CREDITS_RESET)
        for address, value in ((REG_CTRL, 0), (REG_DEC_PROD, 0), (REG_DEC_CONS, 0),
                               (REG_ENC_PROD, 0), (REG_ENC_CONS, 0), (REG_CPL_PROD, 0),
                               (REG_CPL_CONS, 0), (REG_ERROR, 0), (REG_IRQ_STATUS, 0),
                               (REG_IRQ_ENABLE, 0), (REG_IRQ_TIMEOUT, 0), (REG_CREDITS, CREDITS_RESET),
                               (REG_OCC_DROPS, 0), (REG_CPL_FREE, 0), (REG_OCC_WATERMARK, 0),
                               (REG_SLOT_TIME, 0), (REG_STROBE_CYCLE, 0), (REG_DEC_BASE_LO, 0),
                               (REG_DEC_SIZE, 0), (REG_CPL_SIZE, 0), (REG_ENC_SIZE, 0)):
            case.expect_reg(address, value)
        case.expect_reg(REG_STATUS, 0, 0x3F)

        # the occasion cut by the reset arrives again from its first beat, and one at or below
        # the old watermark is stored, because the watermark has no value after reset
        slot = draw(rng, 1, 1000)
        descs = []
        occasions = []
        for seq in (self.cut_occasion, first_seq):
            llrs = self.occasion_llrs(job.OCC_BUFFER_LLRS)
            if self.build.uplink:
                group, end = self.uci_group(draw(rng, 0, 40), seq, slot, llrs, draw(rng, 1, 3))
            else:
                group, end = self.search(seq, slot, llrs, draw(rng, 2, 5))
            descs += group
            occasions.append(job.Occasion(seq, llrs[:-(-(end + 20) // job.LLRS_PER_BEAT)
                                                   * job.LLRS_PER_BEAT], 0))
        self.case.phase.occasions += occasions
        submit = 400
        ready = submit + READY_MARGIN
        for desc in descs:
            ready += self.figure_cost(desc)
        case.strobe(ready + 700, slot)
        case.program(irq_count=1)
        case.program_encode()
        case.submit(descs, submit, ready=(submit, ready))
        # payloads go past the slots of phase 0, so that a read error planted for a payload
        # read that the reset cut off never meets a job of this phase
        case.payload_slot = len(case.enc_phases[0].jobs)
        encodes = [self.encode_job(slot, self.far) for _ in range(draw(rng, 1, 3))]
        for item in encodes:
            item[2] = False
        case.submit_encode(encodes, submit + 100)
        case.consume(len(descs), timeout=ready + 100000)
        case.consume_encode(len(encodes), timeout=100000)
        top = max(self.cut_occasion, first_seq)
        case.release(ready + 20000, top)
        case.poll(REG_OCC_STATUS, 0)
        case.expect_reg(REG_OCC_WATERMARK, 0x80000000 | top)
        case.expect_reg(REG_CPL_PROD, len(descs) + len(encodes))
        case.poll(REG_CREDITS, CREDITS_RESET)
        case.poll(REG_CPL_FREE, 1 << 7)
        case.poll(REG_STATUS, 0x20, 0x3F)
        case.finish_encode()
        case.expect_reg(REG_OCC_DROPS, 0)
        case.finish()

    def check_release_slack(self, phase):
        """Firmware releases land a few cycles after their wait, and no record may depend on it."""
        case = self.case
        late = [(cycle + RELEASE_SLACK, q) for cycle, q in phase.releases]
        for end in (0, 1):
            jobs = [job.JobInput(s.desc, s.ready[end]) for s in phase.submissions]
            outcomes = []
            for releases in (phase.releases, late):
                results, fates = job.run(jobs, phase.strobes, phase.occasions, self.build, releases,
                                         case.stretch, (0, FIRST_BEAT_DELAY), False)
                outcomes.append(([r.record.words() for r in results],
                                 [(f.seq, f.stored) for f in fates]))
            if outcomes[0] != outcomes[1]:
                raise ValueError(f"{case.name}: records depend on when a release lands")

    def write(self, root):
        directory = self.case.write_files(root)
        summary = f"{directory}/summary.txt"
        with open(summary) as handle:
            lines = handle.read().splitlines(True)
        lines[0] = (f"# generated by scripts/gen_top_random.py, build {self.build_name}, "
                    f"seed {self.seed}\n")
        with open(summary, "w") as handle:
            handle.writelines(lines)
        return directory


class StressCase(RandomCase):
    """A random case with its knobs pushed: slower and stalled memory, longer modulator holds,
    more jobs and payload read errors, longer resets, and a whole tick's descriptors held."""

    def __init__(self, build_name, seed, late_burst=True):
        super().__init__(build_name, seed)
        rng = self.rng
        self.case.name = f"top_stress_{build_name}_{seed}"
        low = chance(rng, 0.5)
        self.settings = dict(
            arready_percent=draw(rng, 10, 100), rvalid_percent=draw(rng, 15, 100),
            awready_percent=draw(rng, 5, 100) if low else draw(rng, 40, 100),
            wready_percent=draw(rng, 5, 100) if low else draw(rng, 40, 100),
            bvalid_percent=draw(rng, 5, 100) if low else draw(rng, 40, 100),
            llr_percent=draw(rng, 25, 100),
            axil_percent=draw(rng, 20, 100), enc_ready_percent=draw(rng, 10, 100),
            read_latency_min=draw(rng, 2, 30), read_latency_max=draw(rng, 30, 160),
            write_latency_min=draw(rng, 2, 40), write_latency_max=draw(rng, 40, 200))
        self.case.cfg.update(self.settings)
        self.case.set_stretch()
        self.late_burst = late_burst and chance(rng, 0.6)
        self.held = None
        self.decode_total = 0

    # more candidates per tick, up to about 60 decode jobs in the run
    SLOT = dict(uci_group=(3, 7), uci_search_chance=0.6, uci_search=(2, 10), dci_search=(8, 24),
                bch_chance=0.5, bch_864=0.6, bad=(0, 3), missing=0.3)

    def limit_jobs(self, descs):
        descs = descs[:max(4, 58 - self.decode_total)]
        self.decode_total += len(descs) + 2
        return descs

    # decisions with the held batch's descriptors arriving after the hold
    def windows(self):
        result = []
        for number, batch in enumerate(self.plan.batches):
            first, last = batch.cycle, batch.ready
            if self.held is not None:
                held_number, hold, hold_end = self.held
                if number == held_number:
                    first, last = hold, hold_end
                elif batch.cycle < hold_end + 200 and number > held_number:
                    first, last = batch.cycle, max(batch.ready, hold_end + batch.ready - batch.cycle)
            result.append((first, last))
        return result

    def place_hold(self):
        """A whole tick's descriptors arrive after the last of their scheduled decisions."""
        plan = self.plan
        rng = self.rng
        choices = list(range(1, len(plan.batches)))
        rng.shuffle(choices)
        decisions = self.decide()[0]
        for number in choices:
            batch = plan.batches[number]
            first_index = sum(len(b.descs) for b in plan.batches[:number])
            mine = decisions[first_index:first_index + len(batch.descs)]
            scheduled = [d.scheduled for d in mine if d.scheduled is not None]
            if not scheduled:
                continue
            tick = plan.strobes[number][0]
            hold = max(scheduled) + draw(rng, 100, 2500)
            hold_end = hold + READY_MARGIN + sum(self.figure_cost(d) for d in batch.descs)
            following = [c for c, _ in plan.strobes if c > tick]
            if following and hold_end + 2000 > following[0]:
                continue
            later = [b.cycle for b in plan.batches[number + 1:]]
            if later and min(later) < hold_end + 300:
                continue
            earlier = [d.produced for d in decisions[:first_index] if d.produced is not None]
            if earlier and max(earlier) + 500 > hold:
                continue
            self.held = (number, hold, hold_end)
            self.end = max(self.end, hold_end + 3000)
            return

    def place_encodes(self):
        if self.late_burst:
            self.place_hold()
        super().place_encodes()
        rng = self.rng
        # more encode jobs per tick and more modulator stalls
        for batch in self.plan.enc_batches:
            slots = sorted({item[0].start for item in batch.items})
            top = slots[-1]
            if top in self.slot_values and top == max(self.slot_values[:]) or chance(rng, 0.7):
                for _ in range(draw(rng, 0, 4)):
                    latest = pick(rng, (self.far, self.far, 0, 1, draw(rng, 2, min(20000, self.far))))
                    batch.items.append(self.encode_job(top, latest))
        self.draw_holds(max(c for c, _ in self.plan.strobes) + 3000, (1, 4), 8000)
        if self.held is None:
            return
        number, hold, hold_end = self.held
        submit = self.plan.batches[number].cycle
        slot = self.slot_values[number]
        kept = []
        for batch in self.plan.enc_batches:
            if submit - READY_MARGIN - 1000 <= batch.cycle <= hold_end + 500:
                continue
            batch.items = [item for item in batch.items if item[0].start != slot]
            if batch.items:
                kept.append(batch)
        self.plan.enc_batches = kept

    def encode_job(self, start, latest):
        item = super().encode_job(start, latest)
        if not item[2] and job.check_encode(item[0])[0] is None and chance(self.rng, 0.2):
            item[2] = True
        return item

    def settle_encodes(self):
        results = super().settle_encodes()
        if self.held is not None:
            number, hold, hold_end = self.held
            submit = self.plan.batches[number].cycle
            for result in results:
                times = [c for c in list(result.start or ()) if c is not None]
                if times and max(times) > submit - 200 and min(times) < hold_end + 500:
                    raise ValueError(f"{self.case.name}: an encode job runs in the held window")
        return results

    def place_cpl_pause(self, submissions, events):
        before = list(self.plan.cpl_pauses)
        super().place_cpl_pause(submissions, events)
        if self.held is not None and len(self.plan.cpl_pauses) > len(before):
            number, hold, hold_end = self.held
            submit = self.plan.batches[number].cycle
            first, last = self.plan.cpl_pauses[-1]
            if first < hold_end + 500 and last > submit - 200:
                self.plan.cpl_pauses.pop()

    def place_registers(self, events):
        if self.held is not None:
            number, hold, hold_end = self.held
            submit = self.plan.batches[number].cycle
            events += list(range(submit - 4000, hold_end + 600, 150))
        super().place_registers(events)

    def generate(self):
        case = self.case
        original = case.submit

        def submit(descs, cycle, ready=None, holds=None):
            if self.held is not None and self.plan.batches[self.held[0]].descs is descs:
                number, hold, hold_end = self.held
                return original(descs, cycle, ready=(hold, hold_end), holds={0: hold})
            for batch, window in zip(self.plan.batches, self.windows()):
                if batch.descs is descs:
                    return original(descs, cycle, ready=window, holds=holds)
            return original(descs, cycle, ready=ready, holds=holds)

        case.submit = submit
        return super().generate()

    def reset_in_traffic(self, begin):
        original = self.case.reset

        def reset(cycles=5, window=None):
            return original(draw(self.rng, 2, 64), window)

        self.case.reset = reset
        try:
            super().reset_in_traffic(begin)
        finally:
            self.case.reset = original

    def write(self, root):
        directory = super().write(root)
        summary = f"{directory}/summary.txt"
        with open(summary) as handle:
            lines = handle.read().splitlines(True)
        lines[0] = lines[0].replace(", build", " --stress, build")
        with open(summary, "w") as handle:
            handle.writelines(lines)
        if self.held is not None:
            with open(f"{directory}/summary.txt", "a") as handle:
                handle.write(f"# held batch {self.held[0]} hold {self.held[1]} end {self.held[2]}\n")
        return directory


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="dv/tests/cases")
    parser.add_argument("--build", choices=sorted(BUILDS), help="one build only")
    parser.add_argument("--seed", type=int, action="append", help="these seeds instead of the listed ones")
    parser.add_argument("--stress", action="store_true",
                        help="write top_stress_<build>_<seed> cases with the knobs pushed (needs --seed)")
    args = parser.parse_args()
    if args.stress and not args.seed:
        parser.error("--stress needs --seed")
    failed = 0
    for build_name, seeds in SEEDS.items():
        if args.build and build_name != args.build:
            continue
        for seed in args.seed or seeds:
            generator = (StressCase if args.stress else RandomCase)(build_name, seed)
            try:
                case = generator.generate()
            except ValueError as error:
                print(f"{generator.case.name}: {error}", file=sys.stderr)
                failed += 1
                continue
            directory = generator.write(args.out)
            print(f"{directory}: " + status_summary(case.phases, case.enc_phases))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

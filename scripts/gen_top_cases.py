#!/usr/bin/env python3
"""Writes the top-level cases dv/tests/cases/top_<name>/ from the job model."""

import argparse
import math
import sys

from fslmodel import job
from fslmodel import nr
from fslmodel import schedule
from fslmodel import topcase
from fslmodel.scramble import pdcch_c_init
from fslmodel.topcase import (CPL_BASE, DEC_BASE, ERROR_LLR_OVERFLOW, REG_STATUS, REG_CPL_FREE, REG_CPL_PROD, REG_CREDITS,
                              REG_CTRL, REG_DEC_CONS, REG_DEC_PROD, REG_ERROR, REG_ID,
                              REG_OCC_DROPS, REG_OCC_STATUS, REG_OCC_WATERMARK, ID_VALUE, CREDITS_RESET, TopCase,
                              REG_CPL_BASE_LO, REG_CPL_SIZE, CTRL_CPL_EN, CTRL_DEC_EN, STATUS_CPL_BUSY,
                              REG_SLOT_TIME, REG_STROBE_CYCLE)

UE_RNTI = 0x4601
CS_RNTI = 0x7A13
OTHER_RNTI = 0x2222
N_ID = 0x01A5
C_INIT = pdcch_c_init(UE_RNTI, N_ID)
BIG_BUDGET = 200000


def dci(a, al_log2, first_cce, coreset_cces, start, budget, occasion, tag, last=False,
        duration=1, offset=0, rntis=(UE_RNTI, CS_RNTI), c_init=C_INIT, **mapping):
    return job.DecodeDescriptor(mode=0, a=a, e=108 << al_log2, start=start, budget=budget,
                                occasion=occasion, tag=tag, last_of_occasion=last, descramble=True,
                                pdcch=True, rnti_count=len(rntis),
                                rntis=tuple(rntis) + (0,) * (4 - len(rntis)), llr_offset=offset,
                                first_cce=first_cce, coreset_cces=coreset_cces, al_log2=al_log2,
                                duration=duration, c_init=c_init, **mapping)


def bch(start, budget, occasion, tag, offset=0, last=False):
    return job.DecodeDescriptor(mode=1, a=32, e=864, start=start, budget=budget, occasion=occasion,
                                tag=tag, last_of_occasion=last, llr_offset=offset)


def idle_latency(desc):
    status, code = job.check_decode(desc)
    timing = job.job_timing(code, desc)
    return job.D_ADM + timing.t_load + timing.t_exec


def mark_last(descs):
    descs[-1].last_of_occasion = True
    return descs


def one_occasion(case, probe, size=8 * 108, rnti=UE_RNTI, es_n0_db=4.0, present=100, **program):
    case.program(**program)
    llrs = case.noise(size)
    case.transmit(llrs, probe, rnti=rnti, es_n0_db=es_n0_db)
    case.occasion(probe.occasion, llrs, present=present)
    return llrs


# cases

def single_dci():
    case = TopCase("top_single_dci", 11)
    desc = dci(40, 1, 2, 8, start=10, budget=20000, occasion=1, tag=0x0101, last=True)
    one_occasion(case, desc, present=200)
    case.ticks_every(1000, 2000, 8, 7)
    case.submit([desc], 300)
    case.consume(1)
    case.finish()
    return case


def bch_decode():
    case = TopCase("top_bch", 12)
    desc = bch(start=3, budget=20000, occasion=9, tag=0x0B0C, offset=101, last=True)
    one_occasion(case, desc, 1200, rnti=None, es_n0_db=1.0)
    case.ticks_every(2000, 3000, 4, 2)
    case.submit([desc], 300)
    case.consume(1)
    case.finish()
    return case


def blind_search():
    case = TopCase("top_blind_search_48", 13)
    case.program()
    coreset = 64
    llrs = case.noise(coreset * 108)
    descs = []
    for a in (64, 136):
        for al_log2, step in ((2, 4), (3, 8), (4, 16)):
            limit = 48 if al_log2 == 2 else coreset
            for first in range(0, limit, step):
                descs.append(dci(a, al_log2, first, coreset, start=20, budget=72000, occasion=1,
                                 tag=len(descs)))
    assert len(descs) == 48
    mark_last(descs)
    wanted = [d for d in descs if d.a == 64 and d.al_log2 == 3 and d.first_cce == 8][0]
    case.transmit(llrs, wanted, rnti=UE_RNTI, es_n0_db=2.0)
    wanted = [d for d in descs if d.a == 136 and d.al_log2 == 2 and d.first_cce == 44][0]
    case.transmit(llrs, wanted, rnti=CS_RNTI, es_n0_db=3.0)
    case.occasion(1, llrs, present=100)
    case.ticks_every(5000, 7000, 14, 19)
    case.submit(descs, 300)
    case.consume(48)
    case.measure(72000)
    case.finish()
    return case


def deadline_boundary():
    case = TopCase("top_deadline_boundary", 14)
    probe = dci(40, 1, 0, 8, start=0, budget=0, occasion=1, tag=0)
    exact = idle_latency(probe)
    one_occasion(case, probe)
    case.ticks_every(4000, 8000, 6, 10)
    descs = [dci(40, 1, 0, 8, start=10, budget=exact, occasion=1, tag=0x10),
             dci(40, 1, 0, 8, start=11, budget=exact - 1, occasion=1, tag=0x11),
             dci(40, 1, 0, 8, start=12, budget=exact, occasion=1, tag=0x12, last=True)]
    case.submit(descs, 300)
    case.consume(3)
    case.finish()
    return case


def refuse_then_admit():
    case = TopCase("top_refuse_then_admit", 15)
    probe = dci(40, 1, 0, 8, start=0, budget=0, occasion=1, tag=0)
    exact = idle_latency(probe)
    one_occasion(case, probe)
    case.ticks_every(4000, 8000, 4, 10)
    # job 1 fits only when its load starts D_ADM after its own decision, not after the tick
    descs = [dci(40, 1, 0, 8, start=10, budget=exact - 1, occasion=1, tag=0x20),
             dci(40, 1, 0, 8, start=10, budget=exact + job.C_SCH, occasion=1, tag=0x21),
             dci(40, 1, 0, 8, start=10, budget=exact + job.C_SCH, occasion=1, tag=0x22),
             dci(40, 1, 0, 8, start=10, budget=BIG_BUDGET, occasion=1, tag=0x23, last=True)]
    case.submit(descs, 300)
    case.consume(4)
    case.finish()
    return case


def sixty_four():
    case = TopCase("top_64_one_tick", 16)
    case.program()
    coreset = 16
    llrs = case.noise(coreset * 108)
    descs = []
    for a in (12, 20, 28, 36):
        for first in range(coreset):
            descs.append(dci(a, 0, first, coreset, start=5, budget=9000, occasion=1,
                             tag=0x4000 + len(descs)))
    mark_last(descs)
    case.transmit(llrs, descs[3], rnti=UE_RNTI, es_n0_db=6.0)
    case.transmit(llrs, descs[16 + 9], rnti=CS_RNTI, es_n0_db=6.0)
    case.occasion(1, llrs, present=100)
    case.ticks_every(5000, 6000, 6, 5)
    case.submit(descs, 300)
    case.consume(64)
    case.finish()
    return case


def all_fail_crc():
    case = TopCase("top_all_fail_crc", 17)
    case.program()
    llrs = case.noise(16 * 108 + 1000)
    wrong_rnti = dci(40, 2, 0, 16, start=4, budget=BIG_BUDGET, occasion=1, tag=0x30,
                     rntis=(OTHER_RNTI, CS_RNTI))
    case.transmit(llrs, wrong_rnti, rnti=UE_RNTI, es_n0_db=6.0)
    noise_only = dci(40, 2, 8, 16, start=4, budget=BIG_BUDGET, occasion=1, tag=0x31)
    wrong_seed = dci(40, 1, 4, 16, start=4, budget=BIG_BUDGET, occasion=1, tag=0x32,
                     c_init=C_INIT ^ 0x55)
    case.transmit(llrs, dci(40, 1, 4, 16, start=4, budget=0, occasion=1, tag=0), rnti=UE_RNTI,
                  es_n0_db=6.0)
    noise_bch = bch(start=4, budget=BIG_BUDGET, occasion=1, tag=0x33, offset=16 * 108, last=True)
    case.occasion(1, llrs, present=100)
    case.ticks_every(4000, 5000, 5, 4)
    case.submit([wrong_rnti, noise_only, wrong_seed, noise_bch], 300)
    case.consume(4)
    case.finish()
    return case


def tick_passed():
    case = TopCase("top_tick_passed", 18)
    one_occasion(case, dci(40, 1, 2, 8, start=0, budget=0, occasion=1, tag=0))
    # slot 10 never strobes
    for cycle, slot in ((1000, 7), (9000, 8), (17000, 9), (25000, 11), (33000, 12), (41000, 13)):
        case.tick(cycle, slot)
    case.submit([dci(40, 1, 2, 8, start=7, budget=BIG_BUDGET, occasion=1, tag=0x50)], 9500)
    case.submit([dci(40, 1, 2, 8, start=9, budget=BIG_BUDGET, occasion=1, tag=0x51)], 17100)
    case.submit([dci(40, 1, 2, 8, start=10, budget=BIG_BUDGET, occasion=1, tag=0x52)], 20000)
    case.submit([dci(40, 1, 2, 8, start=12, budget=BIG_BUDGET, occasion=1, tag=0x53, last=True)],
                27000)
    case.consume(4)
    case.finish()
    return case


def idle_gap():
    bits = 16
    build = job.Build(2, 512, False, 8, bits)
    case = TopCase("top_idle_gap", 19, build, timeout=400000)
    probe = dci(40, 1, 2, 8, start=0, budget=0, occasion=1, tag=0)
    exact = idle_latency(probe)
    one_occasion(case, probe)
    half = 1 << (bits - 1)
    budget = 4000
    tick = 5000
    slot = 1
    consumed = 0
    for offset in (1, -1, 0):
        case.tick(tick, slot)
        case.submit([dci(40, 1, 2, 8, start=slot, budget=budget, occasion=1, tag=0x60 + slot)],
                    tick - 4000)
        consumed += 1
        case.consume(consumed)
        # the next tick lies half the counter range after this job's done, give or take one
        tick = tick + exact + half + offset
        slot += 1
    # a refused job leaves only its decision stamp behind
    submit = tick
    case.submit([job.DecodeDescriptor(opcode=0, tag=0x6F)], submit)
    consumed += 1
    case.consume(consumed)
    tick = submit + 3000 + job.C_ADM + half + 101
    case.tick(tick, slot)
    case.submit([dci(40, 1, 2, 8, start=slot, budget=budget, occasion=1, tag=0x60 + slot,
                     last=True)], tick - 4000)
    consumed += 1
    case.consume(consumed)
    case.finish()
    return case


def reset_mid_search():
    case = TopCase("top_reset_mid_search", 20, arready_percent=70, rvalid_percent=70,
                   llr_percent=70, read_latency_min=4, read_latency_max=30, reset_in_traffic=1)
    case.set_stretch()
    case.program()
    coreset = 32
    llrs = case.noise(coreset * 108)
    descs = []
    for al_log2, step in ((2, 4), (3, 8)):
        for first in range(0, coreset, step):
            descs.append(dci(64, al_log2, first, coreset, start=3, budget=BIG_BUDGET, occasion=1,
                             tag=0x7000 + len(descs)))
    mark_last(descs)
    case.transmit(llrs, descs[2], rnti=UE_RNTI, es_n0_db=3.0)
    case.occasion(1, llrs, present=100)
    case.ticks_every(6000, 20000, 3, 3)
    case.submit(descs, 300)
    case.solve()
    done = sorted(r.decision.produced for r in case.records(0))
    reset_at = done[7] + 5
    # a second occasion streams and more descriptors are read while the reset hits
    case.occasion(2, case.noise(800 * 16), present=reset_at - 200)
    later = [dci(64, 2, 4 * i, coreset, start=4, budget=BIG_BUDGET, occasion=2, tag=0x7100 + i)
             for i in range(8)]
    case.consume(4)
    case.submit(later, reset_at - 12, ready=(reset_at - 12, reset_at + 3000))
    case.wait(reset_at)
    case.reset(5)

    # first cycle after reset: a register read and an LLR beat
    case.expect_reg(REG_ID, ID_VALUE)
    for address, value in ((REG_CTRL, 0), (REG_DEC_PROD, 0), (REG_DEC_CONS, 0), (REG_CPL_PROD, 0),
                           (REG_ERROR, 0), (REG_CREDITS, CREDITS_RESET), (REG_OCC_DROPS, 0),
                           (REG_CPL_FREE, 0)):
        case.expect_reg(address, value)
    llrs = case.noise(8 * 108)
    again = [dci(40, 1, 2 * i, 8, start=2, budget=BIG_BUDGET, occasion=5, tag=0x7200 + i)
             for i in range(4)]
    mark_last(again)
    case.transmit(llrs, again[1], rnti=UE_RNTI, es_n0_db=4.0)
    case.occasion(5, llrs, present=0)
    case.program()
    case.ticks_every(5000, 6000, 3, 1)
    case.submit(again, 400)
    case.consume(4)
    case.finish()
    return case


def full_completion_ring():
    case = TopCase("top_full_cpl_ring", 21)
    one_occasion(case, dci(40, 1, 2, 8, start=0, budget=0, occasion=1, tag=0), dec_size_log=4,
                 cpl_size_log=2)
    for cycle, slot in ((6000, 1), (8000, 2), (20000, 3), (22000, 4)):
        case.tick(cycle, slot)
    descs = []
    for k in range(8):
        slot = 1 + k // 2
        descs.append(dci(40, 1, 2, 8, start=slot, budget=BIG_BUDGET, occasion=1, tag=0x80 + k,
                         last=k == 7))
    case.submit(descs[:4], 300)
    case.submit(descs[4:], 400, ready=(14000, 17000))
    case.poll(REG_DEC_CONS, 4)
    case.wait(14000)
    # four records wait in a full ring, and no fifth descriptor was fetched
    for address, value in ((REG_CPL_PROD, 4), (REG_CPL_FREE, 0), (REG_DEC_CONS, 4)):
        case.expect_reg(address, value)
    case.consume(8)
    case.finish()
    return case


def overflow_then_normal():
    case = TopCase("top_overflow_then_normal", 22, allowed_errors=ERROR_LLR_OVERFLOW,
                   required_errors=ERROR_LLR_OVERFLOW)
    case.program()
    case.occasion(1, case.noise(1030 * 16), present=100)
    first = case.noise(1000)
    bch_desc = bch(start=6, budget=BIG_BUDGET, occasion=2, tag=0x91, offset=16, last=True)
    case.transmit(first, bch_desc, es_n0_db=2.0)
    case.occasion(2, first, present=100)
    second = case.noise(8 * 108)
    dci_desc = dci(40, 2, 4, 8, start=6, budget=BIG_BUDGET, occasion=3, tag=0x92, last=True)
    case.transmit(second, dci_desc, rnti=UE_RNTI, es_n0_db=4.0)
    case.occasion(3, second, present=100)
    case.ticks_every(6000, 4000, 4, 6)
    overflowed = bch(start=6, budget=BIG_BUDGET, occasion=1, tag=0x90, offset=0, last=True)
    case.submit([overflowed, bch_desc, dci_desc], 300)
    case.consume(3)
    case.expect_reg(REG_OCC_DROPS, 0)
    case.finish()
    return case


def backpressured_occasion():
    case = TopCase("top_backpressured_occasion", 23)
    case.program()
    descs = []
    for seq in (1, 2, 3):
        llrs = case.noise(8 * 108)
        pair = [dci(40, 2, 0, 8, start=4, budget=BIG_BUDGET, occasion=seq, tag=0xA0 + 2 * seq),
                dci(64, 2, 4, 8, start=4, budget=BIG_BUDGET, occasion=seq, tag=0xA1 + 2 * seq,
                    last=True)]
        case.transmit(llrs, pair[0], rnti=UE_RNTI, es_n0_db=4.0)
        case.transmit(llrs, pair[1], rnti=CS_RNTI, es_n0_db=4.0)
        case.occasion(seq, llrs, present=100)
        descs.append(pair)
    order = [descs[0][0], descs[1][0], descs[0][1], descs[1][1], descs[2][0], descs[2][1]]
    case.ticks_every(5000, 6000, 5, 4)
    case.submit(order, 300)
    # an occasion that no job names, below the watermark, is dropped; one above it is
    # held until firmware releases it
    case.occasion(1, case.noise(8 * 108), present=20000)
    case.occasion(7, case.noise(8 * 108), present=22000)
    case.consume(6)
    case.wait(24000)
    case.expect_reg(REG_OCC_DROPS, 1)
    case.expect_reg(REG_OCC_WATERMARK, 0x80000003)
    case.release(25000, 7)
    case.poll(REG_OCC_STATUS, 0)
    case.expect_reg(REG_OCC_WATERMARK, 0x80000007)
    case.expect_reg(REG_OCC_DROPS, 1)
    case.finish()
    return case


def two_symbol_coreset():
    case = TopCase("top_two_symbol_coreset", 24)
    case.program()
    llrs = case.noise(2 * 12 * 108)
    plain = dict(coreset_cces=12, start=8, budget=BIG_BUDGET, occasion=1)
    descs = [
        dci(40, 2, 4, duration=2, offset=0, tag=0xB0, **plain),
        dci(40, 3, 0, duration=2, offset=0, tag=0xB1, **plain),
        dci(57, 1, 2, duration=2, offset=0, tag=0xB2, **plain),
        dci(40, 2, 6, duration=3, offset=1296, tag=0xB3, **plain),
        dci(57, 3, 4, duration=3, offset=1296, tag=0xB4, **plain),
    ]
    mark_last(descs)
    case.transmit(llrs, descs[0], rnti=UE_RNTI, es_n0_db=4.0)
    case.transmit(llrs, descs[4], rnti=CS_RNTI, es_n0_db=4.0)
    case.occasion(1, llrs, present=100)
    case.ticks_every(5000, 5000, 4, 8)
    case.submit(descs, 300)
    case.consume(5)
    case.finish()
    return case


def interleaved_coreset():
    case = TopCase("top_interleaved_coreset", 27)
    case.program()
    llrs = case.noise(2 * 12 * 108)
    plain = dict(coreset_cces=12, start=8, budget=BIG_BUDGET, occasion=1, interleaved=True)
    descs = [
        dci(57, 2, 0, duration=2, offset=0, tag=0xE0, bundle=0, il_size=1, shift=7, **plain),
        dci(57, 1, 2, duration=2, offset=0, tag=0xE1, bundle=0, il_size=1, shift=7, **plain),
        dci(40, 2, 8, duration=3, offset=1296, tag=0xE2, bundle=1, il_size=0, shift=3, **plain),
        dci(40, 2, 4, duration=1, offset=1296, tag=0xE3, bundle=2, il_size=0, shift=0, **plain),
    ]
    mark_last(descs)
    case.transmit(llrs, descs[0], rnti=CS_RNTI, es_n0_db=4.0)
    case.transmit(llrs, descs[2], rnti=UE_RNTI, es_n0_db=4.0)
    case.occasion(1, llrs, present=100)
    case.ticks_every(5000, 5000, 4, 8)
    case.submit(descs, 300)
    case.consume(4)
    case.finish()
    return case


def random_backpressure():
    case = TopCase("top_random_backpressure", 25, arready_percent=40, rvalid_percent=50,
                   awready_percent=40, wready_percent=50, bvalid_percent=50, llr_percent=50,
                   axil_percent=50, read_latency_min=2, read_latency_max=40, write_latency_min=2,
                   write_latency_max=40)
    case.set_stretch()
    case.program()
    refused = [job.DecodeDescriptor(opcode=1, mode=3, tag=0xC0),
               job.DecodeDescriptor(mode=2, a=40, e=400, start=1, budget=BIG_BUDGET, tag=0xC1)]
    case.submit(refused, 300)
    descs = []
    for seq in (1, 2, 3):
        llrs = case.noise(16 * 108 + 900)
        group = [dci(40 + 8 * seq, 2, 4 * i, 16, start=seq + 1, budget=BIG_BUDGET, occasion=seq,
                     tag=0xC100 + 16 * seq + i) for i in range(3)]
        group.append(bch(start=seq + 1, budget=BIG_BUDGET, occasion=seq, tag=0xC10F + 16 * seq,
                         offset=16 * 108, last=True))
        case.transmit(llrs, group[seq - 1], rnti=UE_RNTI, es_n0_db=4.0)
        case.transmit(llrs, group[3], es_n0_db=2.0)
        case.occasion(seq, llrs, present=100 + 3000 * seq)
        descs.extend(group)
    case.ticks_every(8000, 9000, 5, 2)
    case.submit(descs[:8], 4000)
    case.submit(descs[8:], 9000)
    case.consume(14)
    case.finish()
    return case


def bus_errors():
    case = TopCase("top_bus_errors", 26, allowed_errors=0x5, required_errors=0x5,
                   read_latency_min=10, read_latency_max=30)
    one_occasion(case, dci(40, 1, 2, 8, start=0, budget=0, occasion=1, tag=0), dec_size_log=3)
    case.tick(8000, 1)
    case.tick(16000, 2)
    descs = [dci(40, 1, 2, 8, start=1 if k < 2 else 2, budget=BIG_BUDGET, occasion=1, tag=0xD0 + k,
                 last=k == 5) for k in range(6)]
    # descriptor slot 2 reads back SLVERR and record 1 is answered DECERR
    case.fw.append(f"J r {DEC_BASE + 64 * 2:x} 2")
    case.fw.append(f"J w {CPL_BASE + 64 * 1:x} 3")
    case.submit(descs[:2], 300)
    case.submit(descs[2:], 310, ready=(3000, 6000))
    case.poll(REG_STATUS, 1, 1)
    case.expect_reg(REG_DEC_CONS, 2)
    case.expect_reg(REG_ERROR, 1, 1)
    case.wait(3000)
    case.write(REG_CTRL, 4)
    case.expect_reg(REG_STATUS, 0, 1)
    case.write(REG_CTRL, 5)
    case.consume(6)
    case.finish()
    return case


def cpl_resize():
    case = TopCase("top_cpl_resize", 27)
    one_occasion(case, dci(40, 1, 2, 8, start=0, budget=0, occasion=1, tag=0), dec_size_log=4,
                 cpl_size_log=3)
    for cycle, slot in ((6000, 1), (8000, 2), (26000, 3), (28000, 4), (46000, 5), (48000, 6)):
        case.tick(cycle, slot)
    descs = [dci(40, 1, 2, 8, start=1 + k // 2, budget=BIG_BUDGET, occasion=1, tag=0xE0 + k,
                 last=k == 11) for k in range(12)]
    new_base = CPL_BASE + 0x10000

    # fetched jobs waiting for their ticks hold completion slots, so the ring is busy
    # and a size write is ignored even with CPL_EN clear
    case.submit(descs[:4], 300)
    case.poll(REG_DEC_CONS, 4)
    case.write(REG_CTRL, CTRL_CPL_EN)
    case.expect_reg(REG_STATUS, STATUS_CPL_BUSY, STATUS_CPL_BUSY)
    case.write(REG_CTRL, 0)
    case.fw.append(f"B {REG_CPL_SIZE:03x} 2 0")
    case.expect_reg(REG_CPL_SIZE, 3)
    case.expect_reg(REG_STATUS, STATUS_CPL_BUSY, STATUS_CPL_BUSY)
    case.write(REG_CTRL, CTRL_CPL_EN)

    # busy reads clear only after every record is written
    case.poll(REG_STATUS, 0, STATUS_CPL_BUSY)
    case.expect_reg(REG_CPL_PROD, 4)
    case.consume(4)

    # move and shrink the idle ring, then run two batches that wrap it
    case.write(REG_CTRL, 0)
    case.expect_reg(REG_STATUS, 0, STATUS_CPL_BUSY)
    case.write(REG_CPL_BASE_LO, new_base)
    case.write(REG_CPL_SIZE, 2)
    case.expect_reg(REG_CPL_BASE_LO, new_base)
    case.expect_reg(REG_CPL_SIZE, 2)
    case.write(REG_CTRL, CTRL_CPL_EN)
    case.write(REG_CTRL, CTRL_CPL_EN | CTRL_DEC_EN)
    case.submit(descs[4:8], 20000)
    case.consume(8)
    case.submit(descs[8:], 40000)
    case.poll(REG_DEC_CONS, 12)
    case.expect_reg(REG_STATUS, STATUS_CPL_BUSY, STATUS_CPL_BUSY)
    case.consume(12)
    case.expect_reg(REG_STATUS, 0, STATUS_CPL_BUSY)
    case.expect_reg(REG_CPL_PROD, 12)
    case.finish()
    return case


def passed_tick(name="top_passed_tick", build=job.UE_BUILD):
    """Jobs that reach the head after their scheduled decision cycle, behind nothing, behind a
    BAD_DESCRIPTOR and behind a DEADLINE refusal, each followed by a job of a later tick."""
    case = TopCase(name, 50, build)
    tag = iter(range(0x5100, 0x5200))

    def job_at(start, budget=BIG_BUDGET, first=0):
        return dci(40, 1, first, 8, start=start, budget=budget, occasion=1, tag=next(tag))

    admitted = job_at(8, first=2)
    one_occasion(case, admitted, present=100)
    ticks = {7: 1000, 8: 7000, 9: 13000, 10: 19000, 11: 25000, 12: 31000, 13: 31002,
             14: 40000, 15: 46000, 16: 52000, 17: 58000, 19: 64000}
    for slot, cycle in ticks.items():
        case.tick(cycle, slot)
    # two and then three jobs of a passed tick, and a job of the next tick behind them
    case.submit([job_at(7), job_at(7, first=4), admitted], 2000)
    case.submit([job_at(9), job_at(9, first=4), job_at(9, first=6), job_at(10)], 13500)
    # a passed-tick job behind a BAD_DESCRIPTOR
    case.submit([job.DecodeDescriptor(opcode=0, start=10, tag=next(tag)), job_at(10, first=4),
                 job_at(11)], 21000)
    # The job behind the DEADLINE refusal is scheduled on 31032, and the strobe of slot 13
    # on 31002 makes it LATE there, so the job of slot 13 behind it runs from 31064.
    case.submit([job_at(12, budget=0), job_at(12, first=4), job_at(13, first=6)], 25500)
    # a passed-tick job that reaches the head after a DEADLINE refusal
    case.submit([job_at(14, budget=0)], 34000)
    case.submit([job_at(14, first=2), job_at(15, first=6)], 40500)
    # a job that fails its checks inside a run keeps the schedule of the jobs around it
    case.submit([job_at(16), job.DecodeDescriptor(opcode=0, start=16, tag=next(tag)),
                 job_at(16, first=4)], 47500)
    # slot 18 is never strobed: its job is LATE on the strobe of slot 19, which runs the
    # job behind it C_SCH cycles later
    last = job_at(19, first=6)
    last.last_of_occasion = True
    case.submit([job_at(17), job_at(18, first=2), last], 53500)
    case.consume(len(case.phase.submissions))
    case.finish()
    return case


def strobe_reads():
    """Reads of the held strobe with their handshake on chosen cycles around strobes on
    consecutive cycles, and DEADLINE refusals produced on a strobe's cycle and the one before."""
    case = TopCase("top_strobe_reads", 90)
    early = dci(40, 1, 2, 8, start=40, budget=0, occasion=1, tag=0x5A00)
    late = dci(40, 1, 2, 8, start=42, budget=0, occasion=1, tag=0x5A01, last=True)
    one_occasion(case, early)
    case.submit([early, late], 300)

    # the first strobe since reset, read on its own cycle and after it
    case.strobe(2000, 6)
    case.expect_strobe_read(2001, REG_STATUS)
    case.expect_strobe_read(2010, REG_STATUS)

    # two strobes on consecutive cycles, read on each cycle from the first port strobe on
    slot = 7
    for offset in range(4):
        for address in (REG_SLOT_TIME, REG_STROBE_CYCLE):
            base = 3000 + 1000 * (2 * offset + (address == REG_STROBE_CYCLE))
            case.strobe(base, slot)
            case.strobe(base + 1, slot + 1)
            case.expect_strobe_read(base + offset, address)
            slot += 2

    # DONE_SLOT of a refusal produced on a strobe's cycle, and of one produced a cycle before
    case.tick(15000, 40)
    case.tick(15000 + job.D_ADM, 41)
    case.tick(25000, 42)
    case.tick(25000 + job.D_ADM + 1, 43)
    case.consume(2)
    case.finish()
    case.solve()
    records = sorted(case.records(0), key=lambda r: r.index)
    assert [(r.status, r.decision.produced, r.record.done_slot) for r in records] == [
        (job.DEADLINE, 15000 + job.D_ADM, 41), (job.DEADLINE, 25000 + job.D_ADM, 42)]
    return case


# the bench raises the reset after the cycle that follows the wait, and strobes go on both
STROBE_RESET_AT = 4000


def strobe_reset():
    """Strobes on the two cycles before a reset, which the reset clears, on the last cycle with
    rst high, which is ignored, on the last cycle of the block's reset, with rst low, which is
    taken on cycle 0, and on the first cycle after it. The reads are four cycles apart, the
    closest that the bench's reads follow each other."""
    case = TopCase("top_strobe_reset", 91)
    case.program()
    case.strobe(1000, 5)
    case.expect_strobe_read(1100, REG_SLOT_TIME)
    case.strobe(STROBE_RESET_AT, 8)
    case.strobe(STROBE_RESET_AT + 1, 9)
    case.wait(STROBE_RESET_AT)
    case.reset(5)
    case.strobe(-2, 12)
    case.strobe(-1, 10)
    case.strobe(0, 11)
    case.expect_strobe_read(1, REG_STATUS)
    case.expect_strobe_read(5, REG_SLOT_TIME)
    case.expect_strobe_read(9, REG_STROBE_CYCLE)
    case.expect_strobe_read(13, REG_STATUS)
    case.program()
    case.finish()
    return case


CASES = [single_dci, bch_decode, blind_search, deadline_boundary, refuse_then_admit, sixty_four,
         all_fail_crc, tick_passed, idle_gap, reset_mid_search, full_completion_ring,
         overflow_then_normal, backpressured_occasion, two_symbol_coreset, random_backpressure,
         bus_errors, interleaved_coreset, cpl_resize, passed_tick, strobe_reads, strobe_reset]


# gNB build

GNB = job.GNB_BUILD
UCI = 2


def uci(a, e, start, budget, occasion, tag, offset=0, last=False):
    return job.DecodeDescriptor(mode=UCI, a=a, e=e, start=start, budget=budget, occasion=occasion,
                                tag=tag, last_of_occasion=last, llr_offset=offset)


def figures_ready(descs, cycle, after=0):
    """Latest cycle at which the last job has its latency figure, every job a cache miss."""
    ready = max(cycle + topcase.READY_MARGIN, after)
    for desc in descs:
        code = job.check_decode(desc, GNB)[1]
        ready += job.t_cons(code, schedule.decompose(code.leafmap)) + 5
    return ready


def submit_when_ready(case, descs, period, count, first_slot):
    """Strobes from after the last latency figure can be ready, then the jobs at cycle 300."""
    ready = figures_ready(descs, 300)
    case.ticks_every(ready + 1000, period, count, first_slot)
    case.submit(descs, 300, ready=(300, ready))
    case.consume(len(descs))


def uci_occasions(case, codes, start, budget, first_seq, tag, present=100):
    """UCI jobs for (A, E, Es/N0) in order, packed into occasions; None sends nothing."""
    groups = [[]]
    used = 0
    for a, e, es_n0_db in codes:
        if used + e > job.OCC_BUFFER_LLRS:
            groups.append([])
            used = 0
        groups[-1].append((a, e, es_n0_db, used))
        used += e
    descs = []
    for number, group in enumerate(groups):
        seq = first_seq + number
        size = group[-1][3] + group[-1][1]
        llrs = case.noise(-(-size // job.LLRS_PER_BEAT) * job.LLRS_PER_BEAT)
        for a, e, es_n0_db, offset in group:
            desc = uci(a, e, start, budget, seq, tag + len(descs), offset)
            if es_n0_db is not None:
                case.transmit(llrs, desc, es_n0_db=es_n0_db)
            descs.append(desc)
        descs[-1].last_of_occasion = True
        case.occasion(seq, llrs, present=present)
    return descs


def gnb_uci_rate_matching():
    case = TopCase("top_gnb_uci_rate_matching", 31, GNB)
    case.program()
    codes = [
        # CRC11 at N = 1024: puncturing, E = N, repetition, the maximum E
        (100, 600, 1.0), (100, 1023, 1.0), (100, 1024, 1.0), (100, 1025, 1.0), (100, 8192, -6.0),
        # CRC11 at N = 256: shortening, E = N, repetition
        (139, 200, 8.0), (139, 255, 6.0), (100, 256, 4.0), (100, 257, 4.0), (100, 288, 4.0),
        # CRC6 and parity-check bits at N = 32, 64 and 256
        (12, 24, 8.0), (12, 31, 6.0), (12, 32, 6.0), (12, 33, 6.0),
        (12, 45, 4.0), (12, 63, 4.0), (12, 64, 4.0), (12, 65, 4.0), (12, 2000, -8.0),
        (19, 8192, -10.0),
    ]
    descs = uci_occasions(case, codes, start=3, budget=BIG_BUDGET, first_seq=1, tag=0x3100)
    submit_when_ready(case, descs, 60000, 2, 3)
    case.finish()
    return case


def gnb_back_to_back():
    case = TopCase("top_gnb_back_to_back", 32, GNB)
    case.program()
    payloads = (189, 150, 189, 120, 189, 100, 189, 64)
    lengths = (1100, 1500, 2000, 3000)
    codes = [(payloads[i % 8], lengths[i % 4], 0.0) for i in range(20)]
    descs = uci_occasions(case, codes, start=2, budget=BIG_BUDGET, first_seq=1, tag=0x3200)
    assert all(nr.construct(UCI, d.a, d.e).N == 1024 for d in descs)
    submit_when_ready(case, descs, 60000, 2, 2)
    case.measure_interval(len(descs), 3000)
    case.finish()
    return case


def gnb_all_fail_crc():
    case = TopCase("top_gnb_all_fail_crc", 63, GNB)
    case.program()
    llrs = case.noise(6000)
    descs = [uci(12, 100, 4, BIG_BUDGET, 1, 0x3300, 0),
             uci(40, 300, 4, BIG_BUDGET, 1, 0x3301, 100),
             uci(100, 1500, 4, BIG_BUDGET, 1, 0x3302, 400),
             uci(101, 1024, 4, BIG_BUDGET, 1, 0x3303, 1900),
             uci(18, 2000, 4, BIG_BUDGET, 1, 0x3304, 2924, last=True)]
    # a code one payload bit off the transmitted one
    case.transmit(llrs, uci(100, 1024, 0, 0, 1, 0, 1900), es_n0_db=4.0)
    case.transmit(llrs, uci(19, 2000, 0, 0, 1, 0, 2924), es_n0_db=0.0)
    case.occasion(1, llrs, present=100)
    submit_when_ready(case, descs, 6000, 3, 4)
    case.finish()
    return case


def gnb_deadline_boundary():
    case = TopCase("top_gnb_deadline_boundary", 34, GNB)
    probe = uci(100, 1500, 0, 0, 1, 0)
    exact = idle_latency(probe)
    one_occasion(case, probe, 1504, es_n0_db=1.0)
    case.ticks_every(5000, 6000, 4, 1)
    descs = [uci(100, 1500, 1, exact - 1, 1, 0x3400),
             uci(100, 1500, 2, exact, 1, 0x3401),
             uci(100, 1500, 3, exact - 2, 1, 0x3402),
             uci(100, 1500, 4, exact + 1, 1, 0x3403, last=True)]
    case.submit(descs, 300)
    case.consume(4)
    case.finish()
    return case


def gnb_reset_mid_decode():
    case = TopCase("top_gnb_reset_mid_decode", 35, GNB)
    case.program()
    codes = [(40, 300, 3.0), (189, 1500, 0.0), (100, 8192, -6.0)]
    descs = uci_occasions(case, codes, start=1, budget=BIG_BUDGET, first_seq=1, tag=0x3500)
    descs[1].start = descs[2].start = 2
    case.ticks_every(5000, 5000, 2, 1)
    case.submit(descs, 300)
    case.solve()
    results = {r.desc.tag: r.decision for r in case.records(0)}
    decoding, walking = results[0x3501], results[0x3502]
    # the reset hits the walk of job 2 while job 1 decodes
    reset_at = walking.load_start + walking.t_rr // 2
    assert decoding.dec_start < reset_at < decoding.done
    assert walking.load_start < reset_at < walking.load_start + walking.t_rr
    case.consume(1)
    case.wait(reset_at)
    case.reset(5)

    # first cycle after reset: a register read and an LLR beat
    case.expect_reg(REG_ID, ID_VALUE)
    for address, value in ((REG_CTRL, 0), (REG_DEC_PROD, 0), (REG_DEC_CONS, 0), (REG_CPL_PROD, 0),
                           (REG_ERROR, 0), (REG_CREDITS, CREDITS_RESET), (REG_OCC_DROPS, 0),
                           (REG_CPL_FREE, 0)):
        case.expect_reg(address, value)
    again = uci(189, 1500, 2, BIG_BUDGET, 4, 0x3510, last=True)
    llrs = case.noise(1504)
    case.transmit(llrs, again, es_n0_db=0.0)
    case.occasion(4, llrs, present=0)
    case.program()
    case.ticks_every(5000, 5000, 2, 1)
    case.submit([again], 400)
    case.consume(1)
    case.finish()
    return case


def gnb_interleaver_banks():
    case = TopCase("top_gnb_interleaver_banks", 36, GNB)
    case.program(dec_size_log=7)
    # the last triangle row starts on bank (T - 1) mod 16, so T = 16 to 31 and 112 to 127
    # cover every bank with a full triangle and one cell short; one cell over starts a row of
    # one cell. From T = 112 on both walks outlast construction, so T_rr sets the load time.
    small = []
    for T in range(16, 32):
        full = T * (T + 1) // 2
        small += [(12 if T % 2 else 40, full - 1, 3.0), (12 if T % 2 else 40, full, 3.0)]
    large = []
    for T in range(112, 128):
        full = T * (T + 1) // 2
        large += [(150, full - 1, -2.0), (150, full, -2.0)]
    large += [(150, 6329, -2.0), (150, 7141, -2.0), (150, 8129, -2.0), (150, 8192, -2.0)]
    descs = uci_occasions(case, small, start=2, budget=BIG_BUDGET, first_seq=1, tag=0x3600)
    descs += uci_occasions(case, large, start=2, budget=BIG_BUDGET, first_seq=2, tag=0x3640)
    # the small jobs share a tick, and every large one has its own on an idle engine; an
    # occasion streams once the one two before it has been read
    ticks = [descs[:len(small)]] + [[desc] for desc in descs[len(small):]]
    tick = 0
    busy = 0
    for slot, group in enumerate(ticks, 2):
        for desc in group:
            desc.start = slot
        ready = figures_ready(descs[:descs.index(group[-1]) + 1], 300)
        tick = max(ready + 1000, tick + busy)
        case.tick(tick, slot)
        case.submit(group, 300, ready=(300, ready))
        busy = 100 if group[-1].last_of_occasion is False else 4000
        for desc in group:
            timing = job.job_timing(job.check_decode(desc, GNB)[1], desc)
            busy += timing.t_load + timing.t_exec
    case.consume(len(descs), timeout=1000000)
    case.finish()
    return case


def gnb_random_backpressure():
    case = TopCase("top_gnb_random_backpressure", 37, GNB, arready_percent=50, rvalid_percent=60,
                   awready_percent=30, wready_percent=40, bvalid_percent=50, llr_percent=40,
                   axil_percent=50, read_latency_min=2, read_latency_max=40, write_latency_min=2,
                   write_latency_max=60)
    case.set_stretch()
    case.program()
    first = uci_occasions(case, [(12, 40, 6.0), (189, 1100, 0.0), (60, 5000, -6.0), (19, 700, 0.0)],
                          start=2, budget=BIG_BUDGET, first_seq=1, tag=0x3700, present=200)
    second = uci_occasions(case, [(100, 1024, 1.0), (40, 130, 4.0), (150, 3000, -2.0)],
                           start=3, budget=BIG_BUDGET, first_seq=2, tag=0x3710, present=3000)
    ready = figures_ready(first, 300)
    later = figures_ready(second, 4000, ready)
    case.tick(ready + 1000, 2)
    case.tick(later + 20000, 3)
    case.submit(first, 300, ready=(300, ready))
    case.submit(second, 4000, ready=(4000, later))
    case.consume(len(first) + len(second))
    case.finish()
    return case


def gnb_uci_random():
    case = TopCase("top_gnb_uci_random", 39, GNB, llr_percent=70, wready_percent=70)
    case.set_stretch()
    case.program()
    codes = []
    while len(codes) < 30:
        a = int(case.rng.integers(12, 190))
        k = a + (6 if a <= 19 else 11)
        if case.rng.random() < 0.3:
            e = (1 << int(case.rng.integers(5, 11))) + int(case.rng.integers(-1, 2))
        else:
            e = int(round(math.exp(case.rng.uniform(math.log(k + 3), math.log(nr.E_MAX)))))
        try:
            nr.construct(UCI, a, e)
        except nr.ConstructionError:
            continue
        codes.append((a, e, 10 * math.log10(k / e) + 4.0))
    descs = uci_occasions(case, codes, start=2, budget=BIG_BUDGET, first_seq=1, tag=0x3900)
    tick = 0
    busy = 0
    for seq in range(1, descs[-1].occasion + 1):
        group = [d for d in descs if d.occasion == seq]
        for desc in group:
            desc.start = 1 + seq
        ready = figures_ready(descs[:descs.index(group[-1]) + 1], 300)
        tick = max(ready + 1000, tick + busy)
        case.tick(tick, 1 + seq)
        case.submit(group, 300, ready=(300, ready))
        busy = 6000
        for desc in group:
            timing = job.job_timing(job.check_decode(desc, GNB)[1], desc)
            busy += timing.t_load + timing.t_exec
    case.consume(len(descs), timeout=1000000)
    case.finish()
    return case


def ue_uci_unsupported():
    case = TopCase("top_ue_uci_unsupported", 38)
    case.program()
    coreset = 16
    llrs = case.noise(coreset * 108)
    descs = [dci(40, 2, first, coreset, start=3, budget=BIG_BUDGET, occasion=1, tag=0x3800 + first)
             for first in range(0, coreset, 4)]
    descs.insert(2, uci(100, 500, 3, BIG_BUDGET, 1, 0x38FF))
    descs += [dci(64, 3, first, coreset, start=3, budget=BIG_BUDGET, occasion=1,
                  tag=0x3810 + first) for first in (0, 8)]
    mark_last(descs)
    case.transmit(llrs, descs[0], rnti=UE_RNTI, es_n0_db=4.0)
    case.transmit(llrs, descs[6], rnti=CS_RNTI, es_n0_db=4.0)
    case.occasion(1, llrs, present=100)
    case.ticks_every(5000, 6000, 3, 2)
    case.submit(descs, 300)
    case.consume(len(descs))
    case.finish()
    return case


def gnb_passed_tick():
    return passed_tick("top_gnb_passed_tick", GNB)


GNB_CASES = [gnb_uci_rate_matching, gnb_back_to_back, gnb_all_fail_crc, gnb_deadline_boundary,
             gnb_reset_mid_decode, gnb_interleaver_banks, gnb_random_backpressure,
             gnb_uci_random, ue_uci_unsupported, gnb_passed_tick]


# late jobs and their reservations

HELD_READY = topcase.HELD_HIT_READY
FIGURE_MISS_EXTRA = 5


def job_timing(desc, build):
    return job.job_timing(job.check_decode(desc, build)[1], desc)


def miss_ready(desc, build):
    """Cycles from the hold of a read to the head for a job that misses the cache."""
    code = job.check_decode(desc, build)[1]
    figure = job.t_cons(code, schedule.decompose(code.leafmap)) + FIGURE_MISS_EXTRA
    return HELD_READY - topcase.FIGURE_HIT + figure


def held_windows(count, held, ready, early, slack=0):
    """Ready windows: the jobs ahead of the held one by early, it on ready, and each job
    queued behind it one figure later than the one ahead, each up to slack cycles earlier."""
    windows = []
    for k in range(count):
        at = ready + topcase.FIGURE_HIT * (k - held)
        windows.append(early if k < held else (at - slack, at))
    return windows


def on_schedule_records(case, phase=0):
    """Records by job index with every job of the phase ready at cycle 0, so on schedule."""
    jobs = [job.JobInput(s.desc, 0) for s in case.phases[phase].submissions]
    results, _ = job.run(jobs, case.phases[phase].strobes, case.phases[phase].occasions,
                         case.build, case.phases[phase].releases, case.stretch, (0, 60), True)
    return {r.index: r for r in results}


def check_late_run(case, late, phase=0):
    """The jobs in late are refused LATE and every other job has the record it has when all
    are on schedule."""
    reference = on_schedule_records(case, phase)
    for result in case.records(phase):
        if result.index in late:
            assert result.status == job.LATE and result.decision.late, (case.name, result.index)
        else:
            assert not result.decision.late, (case.name, result.index)
            assert result.record.words() == reference[result.index].record.words(), \
                (case.name, result.index, result.record, reference[result.index].record)
    return case


def check_pair(on_time, delayed):
    """Every job that is not late in the delayed run has the outcome and OBSERVED of the run
    with every descriptor on time."""
    before = {r.index: r for r in on_time.records(0)}
    for result in delayed.records(0):
        if not result.decision.late:
            early = before[result.index].record
            assert (result.record.status, result.record.observed) == (early.status, early.observed), \
                (delayed.name, result.index)
    return delayed


def late_job(start, budget, tag, first=0, last=False):
    return dci(40, 1, first, 8, start=start, budget=budget, occasion=1, tag=tag, last=last)


def late_reserve_gnb_pair(delay):
    """Strobes S, S + 1, S + 2 on 1000, 1100 and 1200, one UCI job each, with a budget that
    admits job 2 only when job 1 is refused. Job 0 ready on 990, or 11 cycles later as LATE,
    holds the engine either way. A refused job on an earlier strobe puts the configuration in
    the construction cache, so that job 0 is ready a cache hit's time after its read."""
    name = "top_late_reserve_gnb_pair_" + ("delayed" if delay else "ontime")
    case = TopCase(name, 60, GNB)
    case.program()
    warm, *descs = uci_occasions(case, [(100, 600, None)] + [(100, 600, 2.0)] * 3, start=1,
                                 budget=0, first_seq=1, tag=0x6100, present=0)
    timing = job_timing(descs[0], GNB)
    load, execute = timing.t_load, timing.t_exec
    assert load >= 200 and execute >= load
    for k, desc in enumerate(descs):
        desc.start = 2 + k
        desc.budget = load + 2 * execute - 146
    case.tick(940, 1)
    for k in range(3):
        case.tick(1000 + 100 * k, 2 + k)
    ready = 990 + delay
    case.submit([warm] + descs, 300, ready=held_windows(4, 1, ready, (300, 930)),
                holds={1: ready - HELD_READY})
    case.consume(4)
    case.finish()
    case.solve()
    check_late_run(case, {1} if delay else set())
    outcome = [r.decision.admitted for r in sorted(case.records(0), key=lambda r: r.index)]
    assert outcome == [False, not delay, False, True], outcome
    return check_pair(late_reserve_gnb_pair(0), case) if delay else case


def late_reserve_gnb_pair_ontime():
    return late_reserve_gnb_pair(0)


def late_reserve_gnb_pair_delayed():
    return late_reserve_gnb_pair(11)


def late_drain_48(delay):
    """The blind search of 48 candidates on one tick, with descriptor 3 answered just in time
    and, in the delayed runs, later by delay cycles. Six refused jobs ahead on an earlier tick
    put every configuration in the construction cache."""
    suffix = f"delayed{delay}" if delay else "ontime"
    case = TopCase(f"top_late_drain_48_ue_{suffix}", 61)
    case.program()
    coreset = 64
    llrs = case.noise(coreset * 108)
    descs = []
    warm = []
    for a in (64, 136):
        for al_log2, step in ((2, 4), (3, 8), (4, 16)):
            limit = 48 if al_log2 == 2 else coreset
            warm.append(dci(a, al_log2, 0, coreset, start=18, budget=0, occasion=1,
                            tag=0x62F0 + len(warm)))
            for first in range(0, limit, step):
                descs.append(dci(a, al_log2, first, coreset, start=20, budget=72000, occasion=1,
                                 tag=0x6200 + len(descs)))
    mark_last(descs)
    wanted = [d for d in descs if d.a == 64 and d.al_log2 == 3 and d.first_cce == 8][0]
    case.transmit(llrs, wanted, rnti=UE_RNTI, es_n0_db=2.0)
    wanted = [d for d in descs if d.a == 136 and d.al_log2 == 2 and d.first_cce == 44][0]
    case.transmit(llrs, wanted, rnti=CS_RNTI, es_n0_db=3.0)
    case.occasion(1, llrs, present=100)
    warm_tick = 3500
    tick = 6000
    case.tick(warm_tick, 18)
    case.ticks_every(tick, 7000, 12, 20)
    # job 3 is on schedule 8 cycles before its s_3, and late by delay - 8 cycles
    held = 3
    ready = tick + held * job.C_SCH - 8 + delay
    windows = held_windows(len(descs), held, ready, (300, tick - 100))
    case.submit(warm + descs, 300, ready=[(300, warm_tick - 100)] * len(warm) + windows,
                holds={len(warm) + held: ready - HELD_READY})
    case.consume(len(warm) + len(descs))
    case.finish()
    case.solve()
    lateness = delay - 8
    late = {len(warm) + held + i for i in range(-(-lateness // (job.C_SCH - job.C_ADM)))} \
        if lateness > 0 else set()
    check_late_run(case, late)
    return check_pair(late_drain_48(0), case) if delay else case


def late_drain_48_ue_ontime():
    return late_drain_48(0)


def late_drain_48_ue_delayed20():
    return late_drain_48(20)


def late_drain_48_ue_delayed100():
    return late_drain_48(100)


def late_tick_case(name, seed, build, budgets, late_by, tick=2000, held=1):
    """Jobs on one tick with job held made late by late_by cycles."""
    case = TopCase(name, seed, build)
    descs = [late_job(1, budget, 0x6300 + seed * 16 + k, first=2 * (k % 4))
             for k, budget in enumerate(budgets)]
    descs[-1].last_of_occasion = True
    one_occasion(case, descs[0], present=100)
    case.tick(tick, 1)
    ready = tick + held * job.C_SCH + late_by
    case.submit(descs, 300, ready=held_windows(len(descs), held, ready, (300, tick - 100)),
                holds={held: ready - HELD_READY})
    case.consume(len(descs))
    case.finish()
    return case.solve()


def done_on_schedule(build, budgets, tick=2000):
    """done - tick of jobs with these budgets on one tick when all are on schedule, None for
    a refusal."""
    jobs = []
    for budget in budgets:
        desc = late_job(1, budget, 0)
        jobs.append((desc, None, job_timing(desc, build), 0))
    decisions = job.decide_all_true_time(jobs, job.Timer([(tick, 1)]), build.engines,
                                         build.cycle_bits)
    return [d.done - tick if d.status is None else None for d in decisions]


def late_deadline(name, seed, build):
    """A late job that would be refused DEADLINE on its s_k reserves nothing, so the job
    behind it fits its budget exactly."""
    exact = done_on_schedule(build, [BIG_BUDGET] * 3)
    # job 2 fits exactly behind a refused job 1, and would not behind a reservation
    fit = done_on_schedule(build, [BIG_BUDGET, exact[1] - 1, BIG_BUDGET])[2]
    assert fit < exact[2]
    case = late_tick_case(name, seed, build, [BIG_BUDGET, exact[1] - 1, fit], late_by=10)
    records = {r.index: r for r in case.records(0)}
    assert records[1].status == job.LATE and records[1].decision.reserved is None
    assert records[2].decision.admitted and records[2].record.predicted == fit
    return check_late_run(case, {1})


def late_past(name, seed, build):
    """Two late jobs whose reservations end before they are decided set no busy flag, and
    the jobs of the next tick find the engines idle."""
    case = TopCase(name, seed, build)
    tick, later = 2000, 6000
    descs = [late_job(1, BIG_BUDGET, 0x6400 + 16 * seed + k, first=2 * k) for k in range(2)]
    descs += [late_job(2, BIG_BUDGET, 0x6402 + 16 * seed + k, first=2 * k, last=k == 1)
              for k in range(2)]
    one_occasion(case, descs[0], present=100)
    case.tick(tick, 1)
    case.tick(later, 2)
    case.tick(later + 30000, 3)
    ready = later - 600
    # the held job misses the construction cache, so its ready cycle is taken with slack
    case.submit(descs, 300, ready=held_windows(4, 0, ready, None, slack=2),
                holds={0: ready - miss_ready(descs[0], build)})
    case.consume(4)
    case.finish()
    case.solve()
    records = {r.index: r for r in case.records(0)}
    for k in (0, 1):
        assert records[k].decision.reserved[4] < records[k].decision.decision + job.D_ADM
    idle = done_on_schedule(build, [BIG_BUDGET] * 2, later)
    assert [records[k].record.predicted for k in (2, 3)] == idle
    return check_late_run(case, {0, 1})


def late_two(name, seed, build):
    """Job 1 late by 40 cycles makes job 2 late by 12, and both reserve."""
    case = late_tick_case(name, seed, build, [BIG_BUDGET] * 5, late_by=40)
    assert [r.decision.reserved is not None for r in sorted(case.records(0), key=lambda r: r.index)
            ][1:3] == [True, True]
    return check_late_run(case, {1, 2})


def late_drain_bound(name, seed, build):
    """Job 1 late by 2 (C_SCH - C_ADM) + 1 cycles leaves job 3 late by one cycle and job 4 on
    schedule; on the next tick, job 1 late by 2 (C_SCH - C_ADM) leaves job 3 ready exactly on
    its s_3."""
    case = TopCase(name, seed, build)
    drain = job.C_SCH - job.C_ADM
    first = [late_job(1, BIG_BUDGET, 0x6500 + 16 * seed + k, first=2 * (k % 4))
             for k in range(6)]
    second = [late_job(2, BIG_BUDGET, 0x6508 + 16 * seed + k, first=2 * (k % 4),
                       last=k == 5) for k in range(6)]
    one_occasion(case, first[0], present=100)
    ticks = (2000, 14000)
    case.tick(ticks[0], 1)
    case.tick(ticks[1], 2)
    case.tick(ticks[1] + 30000, 3)
    for descs, tick, late_by, cycle in ((first, ticks[0], 2 * drain + 1, 300),
                                        (second, ticks[1], 2 * drain, 10000)):
        ready = tick + job.C_SCH + late_by
        case.submit(descs, cycle, ready=held_windows(6, 1, ready, (cycle, tick - 100)),
                    holds={1: ready - HELD_READY})
    case.consume(12)
    case.finish()
    case.solve()
    lateness = {r.index: r.decision.r - r.decision.scheduled for r in case.records(0)}
    assert [lateness[k] for k in range(1, 5)] == [2 * drain + 1, drain + 1, 1, 1 - drain]
    assert [lateness[k] for k in range(7, 11)] == [2 * drain, drain, 0, -drain]
    return check_late_run(case, {1, 2, 3, 7, 8})


def late_strobes_lost(name, seed, build):
    """A job decided after three later strobes reserves nothing and leaves d_0 + C_SCH as the
    schedule term, so the job of the third strobe behind it is on schedule on that term; on
    s_0 + C_SCH it would have been LATE. On the next ticks a job two strobes late still
    reserves."""
    case = TopCase(name, seed, build)
    # a refused job ahead puts the configuration in the construction cache
    descs = [late_job(1, 0, 0x6A0F + 16 * seed),
             late_job(1, BIG_BUDGET, 0x6A00 + 16 * seed),
             late_job(4, BIG_BUDGET, 0x6A01 + 16 * seed, first=2),
             late_job(4, BIG_BUDGET, 0x6A02 + 16 * seed, first=4)]
    later = [late_job(5, BIG_BUDGET, 0x6A03 + 16 * seed),
             late_job(8, BIG_BUDGET, 0x6A04 + 16 * seed, first=2, last=True)]
    one_occasion(case, descs[0], present=100)
    for slot, cycle in ((1, 2000), (2, 2200), (3, 2400), (4, 2600), (5, 12000), (6, 12200),
                        (7, 12400), (8, 12600)):
        case.tick(cycle, slot)
    ready = 3000
    case.submit(descs, 300, ready=held_windows(4, 1, ready, (300, 1900)),
                holds={1: ready - HELD_READY})
    ready = 12500
    case.submit(later, 9000, ready=held_windows(2, 0, ready, None),
                holds={0: ready - HELD_READY})
    case.consume(6)
    case.finish()
    case.solve()
    records = {r.index: r for r in case.records(0)}
    first = records[1].decision
    assert first.status == job.LATE and first.strobes_lost and first.reserved is None
    assert [records[k].decision.scheduled for k in (2, 3)] == \
        [first.decision + job.C_SCH, first.decision + 2 * job.C_SCH]
    assert all(records[k].decision.admitted and records[k].decision.tick == 2600 for k in (2, 3))
    assert not records[4].decision.strobes_lost and records[4].decision.reserved is not None
    assert records[5].decision.admitted
    return case


def ready_boundary_hit(name, seed, build):
    """Jobs of a cached configuration whose held read makes them ready exactly on their s_k,
    which is on schedule, and one cycle after it, which is LATE."""
    case = TopCase(name, seed, build)
    descs = [late_job(1, 0, 0x6B00 + 16 * seed), late_job(2, BIG_BUDGET, 0x6B01 + 16 * seed),
             late_job(3, BIG_BUDGET, 0x6B02 + 16 * seed, first=2, last=True)]
    one_occasion(case, descs[1], present=100)
    for slot, cycle in ((1, 2000), (2, 4000), (3, 8000)):
        case.tick(cycle, slot)
    case.submit(descs[:1], 300, ready=(300, 1900))
    for desc, cycle, ready in ((descs[1], 3000, 4000), (descs[2], 7000, 8001)):
        case.submit([desc], cycle, ready=[(ready, ready)], holds={0: ready - HELD_READY})
    case.consume(3)
    case.finish()
    case.solve()
    statuses = [r.decision for r in sorted(case.records(0), key=lambda r: r.index)]
    assert statuses[1].admitted and not statuses[1].late
    assert statuses[2].late and statuses[2].reserved is not None
    return case


def ready_boundary_miss(name, seed, build):
    """The first job after reset misses the construction cache. Its held read makes it ready
    one cycle after its s_k (LATE) and, after a reset, exactly on it (admitted)."""
    case = TopCase(name, seed, build)
    for phase, (tag, ready, late) in enumerate(((0x6C00, 2001, True), (0x6C01, 2000, False))):
        if phase:
            case.reset(5)
        desc = late_job(1, BIG_BUDGET, tag + 16 * seed, last=True)
        one_occasion(case, desc, present=100)
        case.tick(2000, 1)
        case.submit([desc], 300, ready=[(ready, ready)],
                    holds={0: ready - miss_ready(desc, build)})
        case.consume(1)
        case.expect_reg(REG_DEC_CONS, 1)
    case.finish()
    case.solve()
    assert [case.records(p)[0].decision.late for p in (0, 1)] == [True, False]
    return case


def late_occasion_hold(name="top_late_occasion_hold_ue", seed=82):
    """A late job that is the last of its occasion reserves, and holds the occasion through
    its reserved rate recovery as it would have loaded on schedule. Occasion 2 waits for that
    buffer behind a held occasion that no job names, so the job behind, which loads on the
    cycle the reserved rate recovery ends, finds it missing, as it does with every job on
    schedule, and the next job, which loads on the reserved decode start, finds it."""
    case = TopCase(name, seed)
    case.program()

    def one_cce(start, occasion, tag, budget=BIG_BUDGET, last=False):
        return dci(40, 0, 0, 1, start=start, budget=budget, occasion=occasion, tag=tag, last=last)

    # a refused job on an earlier strobe puts the configuration in the construction cache
    warm = one_cce(1, 1, 0x6D00, budget=0)
    late = one_cce(2, 1, 0x6D01, last=True)
    behind = [one_cce(2, 2, 0x6D02), one_cce(2, 2, 0x6D03, last=True)]
    case.occasion(10, case.noise(108), present=100)
    for seq, probes in ((1, [late]), (2, behind)):
        llrs = case.noise(108)
        for probe in probes:
            case.transmit(llrs, probe, rnti=UE_RNTI, es_n0_db=4.0)
        case.occasion(seq, llrs, present=100 + 100 * seq)
    tick = 4000
    case.tick(1500, 1)
    case.tick(tick, 2)
    ready = tick + 5
    case.submit([warm, late] + behind, 300,
                ready=[(300, 1400)] + held_windows(3, 0, ready, None),
                holds={1: ready - HELD_READY})
    case.consume(4)
    case.expect_reg(REG_OCC_DROPS, 0)
    case.release(tick + 9000, 10)
    case.poll(REG_OCC_STATUS, 0)
    case.finish()
    case.solve()
    records = {r.index: r for r in case.records(0)}
    fates = {f.seq: f for f in case.phase.fates}
    held = records[1].decision
    assert held.status == job.LATE and held.reserved is not None
    end = held.reserved[2] + held.t_rr
    # the release on end + 1 frees the buffer for a first beat from the next cycle
    assert fates[1].released == end + 1 and fates[2].first_beat == end + 2
    assert records[2].status == job.INPUT_MISSING and records[2].decision.load_start == end
    assert records[3].status == job.FOUND
    assert records[3].decision.load_start == held.reserved[3]
    # released on d_k + D_ADM + 1 instead, occasion 2 would be complete before job 2 loads
    slowest = math.ceil(fates[2].length // job.LLRS_PER_BEAT * case.stretch[1])
    assert held.decision + job.D_ADM + 2 + slowest + job.BEAT_DELAY < end
    return check_late_run(case, {1})


LOAD_LIST_ENTRIES = 64


def load_list_count(results, cycle):
    """Entries of the load-start list on cycle: admitted jobs and reservations that entered
    by the commit at the end of d_k + 3 and whose load start is later than cycle."""
    count = 0
    for result in results:
        d = result.decision
        if d.reserved is not None:
            load_start = d.reserved[2]
        elif d.admitted and d.load_start is not None:
            load_start = d.load_start
        else:
            continue
        if d.decision + 3 < cycle < load_start:
            count += 1
    return count


def load_list_peak(results):
    """(entries, cycle) at the fullest point of the load-start list."""
    cycles = [r.decision.decision + 4 for r in results if r.decision.decision is not None]
    return max((load_list_count(results, c), c) for c in cycles)


def late_reserve_list_full_ue(name="top_late_reserve_list_full_ue", seed=86, count=160):
    """A doorbell 10,000 cycles after the tick makes every job of the tick late. Each one
    within its budget reserves its time on s_k, and the reserved load starts, half an N = 512
    decode apart, run up to 33,000 cycles ahead of the decisions. Each reservation keeps its
    result credit until its load start, so the reads of the later descriptors wait for those
    load starts and no more than 64 admitted jobs and reservations wait in the load-start list.
    Four jobs of the next strobe are then admitted on schedule behind all of them."""
    case = TopCase(name, seed)
    case.program(dec_size_log=8, cpl_size_log=8)
    coreset = 64
    llrs = case.noise(coreset * 108)
    late = [dci(12, 2, 4 * k % coreset, coreset, start=1, budget=45000, occasion=1,
                tag=0x7000 + k) for k in range(count)]
    ontime = [dci(12, 2, 4 * k, coreset, start=2, budget=BIG_BUDGET, occasion=1,
                  tag=0x7200 + k, last=k == 3) for k in range(4)]
    case.transmit(llrs, ontime[1], rnti=UE_RNTI, es_n0_db=4.0)
    case.occasion(1, llrs, present=100)
    tick = 2000
    doorbell = tick + 10000
    case.tick(tick, 1)
    case.tick(doorbell + 200000, 2)
    case.submit(late + ontime, doorbell)
    case.consume(count + 4)
    case.finish()

    # the second strobe comes 1,000 cycles after the last decision of the late jobs at either
    # end of their ready windows, which the credits held by the reservations push out
    phase = case.phases[0]
    case.credit_windows()
    last = max(r.decision.decision for end in (0, 1) for r in case.run_model(end, phase, False)[0]
               if r.index < count)
    second = last + 1000
    phase.strobes[-1] = (second - job.STROBE_DELAY, 2)
    case.credit_windows()
    case.solve()
    records = {r.index: r for r in case.records(0)}
    reserved = [k for k in range(count) if records[k].decision.reserved is not None]
    assert reserved == list(range(len(reserved))) and count - 8 <= len(reserved) < count
    assert all(records[count + k].decision.admitted for k in range(4))
    assert records[count + 1].status == job.FOUND

    # at both ends of the windows the list holds at most 64, and the reads of the last 40 jobs
    # that reserve each wait for a credit that a reservation holds past its record
    for end, answer in enumerate(record_answers(case)):
        results, _ = case.run_model(end, phase, False)
        assert load_list_peak(results)[0] <= LOAD_LIST_ENTRIES
        decisions = [r.decision for r in sorted(results, key=lambda r: r.index)]
        holds = {d.credit_hold for d in decisions
                 if d.credit_hold is not None and d.credit_hold > d.produced + answer}
        assert all(job.credit_bound(decisions, k, answer) in holds
                   for k in range(reserved[-1] - 39, reserved[-1] + 1))
    return check_late_run(case, set(range(count)))


# a register read's handshake falls on the cycle after its wait, and the credit count may show a
# credit returned on cycle X from X or from X + 1
REGISTER_SPAN = (-2, 8)


def record_answers(case):
    """Earliest and latest cycles from a record's production to its write response."""
    write = (case.cfg.get("write_latency_min", 4), case.cfg.get("write_latency_max", 4))
    return (topcase.RECORD_BEATS + write[0],
            topcase.RECORD_BEATS + write[1] + topcase.RECORD_ANSWER_MARGIN)


def credits_free(case, cycle, phase=0):
    """Free decode result credits on cycle at both ends of the ready windows and of the record
    answer, or an AssertionError when the ends differ."""
    counts = set()
    for end in (0, 1):
        results, _ = case.run_model(end, case.phases[phase], False)
        for answer in record_answers(case):
            for at in (cycle + REGISTER_SPAN[0], cycle + REGISTER_SPAN[1]):
                held = sum(1 for r in results if job.credit_return(r.decision, answer) > at)
                counts.add(job.DEC_CREDITS - held)
    assert len(counts) == 1, (case.name, cycle, counts)
    return counts.pop()


def expect_credits(case, cycle, free):
    """Reads CREDITS on cycle with every queue entry free and the encode ring idle."""
    assert credits_free(case, cycle) == free, (case.name, cycle, free)
    case.wait(cycle)
    case.expect_reg(REG_CREDITS, CREDITS_RESET & ~(0xFF << 16) | free << 16)


def late_reserve_credit_hold_ue(name="top_late_reserve_credit_hold_ue", seed=87):
    """Six jobs of one tick, read 200 cycles after it, are all late. Jobs 0 and 2 reserve load
    starts that have passed when they are refused, and job 1, which would be refused DEADLINE,
    reserves nothing, so their credits come back with their records. Jobs 3 to 5 keep theirs
    until their reserved load starts, one at a time, which CREDITS shows."""
    case = TopCase(name, seed)
    coreset = 16
    descs = [dci(140, 3, 8 * (k % 2), coreset, start=1, budget=0 if k == 1 else BIG_BUDGET,
                 occasion=1, tag=0x7400 + k, last=k == 5) for k in range(6)]
    case.program()
    case.occasion(1, case.noise(coreset * 108), present=100)
    tick = 2000
    case.tick(tick, 1)
    ready = tick + 200
    case.submit(descs, 300, ready=held_windows(6, 0, ready, None, slack=2),
                holds={0: ready - miss_ready(descs[0], job.UE_BUILD)})
    case.solve()
    records = {r.index: r for r in case.records(0)}
    assert all(r.status == job.LATE for r in records.values())
    passed = [0, 2]
    holding = [3, 4, 5]
    assert records[1].decision.reserved is None
    for k in passed:
        d = records[k].decision
        assert d.reserved[2] < d.decision + job.D_ADM and d.credit_hold == d.decision + job.D_ADM
    holds = [records[k].decision.credit_hold for k in holding]
    assert holds == sorted(holds) and all(h == records[k].decision.reserved[2]
                                          for h, k in zip(holds, holding))

    # every record answered, three credits held, then one back at each reserved load start
    latest, _ = case.run_model(1, case.phases[0], False)
    answered = max(r.decision.produced for r in latest) + topcase.RECORD_BEATS + \
        case.cfg.get("write_latency_max", 4) + topcase.RECORD_ANSWER_MARGIN - REGISTER_SPAN[0]
    assert answered + REGISTER_SPAN[1] < holds[0]
    expect_credits(case, answered, job.DEC_CREDITS - 3)
    for number, hold in enumerate(holds):
        expect_credits(case, hold - REGISTER_SPAN[0] + 1, job.DEC_CREDITS - 2 + number)
    case.consume(6)
    case.finish()
    return check_late_run(case, set(range(6)))


# late jobs with the test counter width CYCLE_W = 16

W16 = job.Build(2, 512, False, 8, 16)
W16_BUDGET = 4000


def w16_job(start, tag, budget=W16_BUDGET, last=False):
    return dci(40, 0, 0, 1, start=start, budget=budget, occasion=1, tag=tag, last=last)


def late_idle_gap(name="top_late_idle_gap_ue_w16", seed=83, budgets=None):
    """After an idle gap of half the counter range plus one cycle, and one of the whole range
    less 100 cycles, a job ready 1 and 10 cycles after its tick is refused LATE and reserves,
    and the job behind it on schedule fits a budget of exactly its predicted latency."""
    bits = W16.cycle_bits
    case = TopCase(name, seed, W16, timeout=600000)
    case.program()
    first = w16_job(1, 0x6E00)
    llrs = case.noise(108)
    case.transmit(llrs, first, rnti=UE_RNTI, es_n0_db=4.0)
    case.occasion(1, llrs, present=100)
    tick = 2000
    case.tick(tick, 1)
    case.submit([first], 300, ready=(300, 1900))
    case.consume(1)
    done = tick + idle_latency(first)
    consumed = 1
    exact = budgets or [W16_BUDGET, W16_BUDGET]
    for number, (gap, late_by) in enumerate((((1 << (bits - 1)) + 1, 1),
                                             ((1 << bits) - 100, 10))):
        tick = done + gap
        slot = 2 + number
        pair = [w16_job(slot, 0x6E01 + 2 * number),
                w16_job(slot, 0x6E02 + 2 * number, budget=exact[number], last=number == 1)]
        case.tick(tick, slot)
        ready = tick + late_by
        case.submit(pair, tick - 4000, ready=held_windows(2, 0, ready, None),
                    holds={0: ready - HELD_READY})
        consumed += 2
        case.consume(consumed)
        done = tick + exact[number] if budgets else tick + 2 * idle_latency(first)
    case.finish()
    case.solve()
    records = sorted(case.records(0), key=lambda r: r.index)
    if budgets is None:
        # the exact latency of each job on schedule, from the model
        return late_idle_gap(name, seed, [records[2].record.predicted,
                                          records[4].record.predicted])
    assert [r.status for r in records[1::2]] == [job.LATE, job.LATE]
    assert all(r.decision.reserved is not None for r in records[1::2])
    assert [r.record.predicted for r in records[2::2]] == budgets
    # with the stamps compared in plain serial order both pairs would end otherwise
    jobs = []
    for submission in case.phase.submissions:
        status, code = job.check_decode(submission.desc, W16)
        timing = job.job_timing(code, submission.desc) if status is None else job.Timing()
        jobs.append((submission.desc, status, timing, submission.ready[0]))
    plain_serial = job.decide_all(jobs, job.Timer.from_port(case.phase.strobes), W16.engines, bits,
                                  flagged=False)
    assert all(d.status == job.DEADLINE for d in plain_serial[1:])
    return check_late_run(case, {1, 3})


def late_old_term(name="top_late_old_term_ue_w16", seed=84):
    """A job ready more than 2^(W-2) cycles after the schedule term left by the job ahead
    finds that term absent, takes the first strobe of its START since reset as its s_k, and
    with three strobes after it reserves nothing and leaves d_k + C_SCH. The two jobs of the
    latest strobe behind it are then on schedule and admitted, where a term kept in true
    time would have made them LATE."""
    bits = W16.cycle_bits
    quarter = 1 << (bits - 2)
    case = TopCase(name, seed, W16)
    case.program()
    ahead = [w16_job(2, 0x6F00), w16_job(2, 0x6F01), w16_job(2, 0x6F02)]
    old = w16_job(2, 0x6F03)
    behind = [w16_job(5, 0x6F04), w16_job(5, 0x6F05, last=True)]
    llrs = case.noise(108)
    case.transmit(llrs, behind[0], rnti=UE_RNTI, es_n0_db=4.0)
    case.occasion(1, llrs, present=100)
    # the third job of slot 2 is decided after the strobe of slot 3 (LATE on schedule)
    strobes = ((2000, 2), (2050, 3), (10000, 4), (2096 + quarter - 180, 5))
    for cycle, slot in strobes:
        case.tick(cycle, slot)
    term = 2000 + 3 * job.C_SCH
    ready = term + quarter + 100
    case.submit(ahead + [old] + behind, 300,
                ready=[(300, 1900)] * 3 + held_windows(3, 0, ready, None),
                holds={3: ready - HELD_READY})
    case.consume(6)
    case.finish()
    case.solve()
    records = sorted(case.records(0), key=lambda r: r.index)
    late = records[3].decision
    assert records[0].decision.admitted and records[1].decision.admitted
    assert records[2].status == job.LATE and not records[2].decision.late
    assert late.status == job.LATE and late.scheduled == strobes[0][0] and late.strobes_lost
    assert late.reserved is None
    assert all(r.decision.admitted and r.decision.scheduled == late.decision + (k + 1) * job.C_SCH
               for k, r in enumerate(records[4:]))
    # with the term kept in true time (a 32-bit counter) both would be LATE
    jobs = [job.JobInput(s.desc, s.ready[0]) for s in case.phase.submissions]
    wide, _ = job.run(jobs, case.phase.strobes, case.phase.occasions,
                      job.Build(2, 512, False, 8, 32), decode=False)
    assert [r.status for r in sorted(wide, key=lambda r: r.index)][4:] == [job.LATE, job.LATE]
    return case


def late_old_tick(name="top_late_old_tick_ue_w16", seed=85, chain=24, second=2000):
    """A job of slot 1 ready 2^(W-2) + 1 cycles after its tick reserves nothing, and after a
    reset the same job ready 2^(W-2) cycles after it reserves. The late jobs of slot 2 behind
    it reserve from a strobe that lies inside that reservation, so without it their chain
    starts earlier and one more of them fits its budget, and the job of slot 3 behind them,
    on schedule, finds engine 0 busy for longer and completes later."""
    quarter = 1 << (W16.cycle_bits - 2)
    budget = quarter - 384
    case = TopCase(name, seed, W16)
    outcomes = []
    for phase, extra in enumerate((1, 0)):
        if phase:
            case.reset(5)
        case.program()
        coreset = 8
        descs = [dci(136, 3, 0, coreset, start=1, budget=budget, occasion=1,
                     tag=0x7000 + 64 * phase + k) for k in range(3)]
        descs += [dci(136, 3, 0, coreset, start=2, budget=budget, occasion=1,
                      tag=0x7003 + 64 * phase + k) for k in range(chain)]
        descs.append(dci(136, 3, 0, coreset, start=3, budget=budget, occasion=1,
                         tag=0x7003 + 64 * phase + chain, last=True))
        llrs = case.noise(coreset * 108)
        case.transmit(llrs, descs[0], rnti=UE_RNTI, es_n0_db=3.0)
        case.occasion(1, llrs, present=100)
        tick = 2000
        ready = tick + quarter + extra
        case.tick(tick, 1)
        case.tick(tick + second, 2)
        case.tick(ready + 4 * (chain + 2) + 200, 3)
        case.submit(descs, 300,
                    ready=[(300, 1900)] * 2 + held_windows(len(descs) - 2, 0, ready, None),
                    holds={2: ready - HELD_READY})
        case.consume(len(descs))
        case.expect_reg(REG_DEC_CONS, len(descs))
    case.finish()
    case.solve()
    for phase in (0, 1):
        outcomes.append(sorted(case.records(phase), key=lambda r: r.index))
    held = [records[2].decision for records in outcomes]
    assert [d.reserved is not None for d in held] == [False, True]
    assert all(d.status == job.LATE and not d.strobes_lost for d in held)
    assert held[1].reserved[4] > tick + second
    reserved = [sum(1 for r in records[3:-1] if r.decision.reserved) for records in outcomes]
    assert reserved[0] == reserved[1] + 1, reserved
    last = [records[-1] for records in outcomes]
    assert all(r.decision.admitted and not r.decision.late for r in last)
    assert last[0].decision.done - last[0].decision.tick > last[1].decision.done - last[1].decision.tick
    return case


LATE_SCENARIOS = (("deadline", late_deadline), ("past", late_past), ("two", late_two),
                  ("drain_bound", late_drain_bound), ("strobes_lost", late_strobes_lost))


def late_scenario(kind, build_name):
    builder = dict(LATE_SCENARIOS)[kind]
    seed = 64 + [k for k, _ in LATE_SCENARIOS].index(kind) * 2 + (build_name == "gnb")
    build = GNB if build_name == "gnb" else job.UE_BUILD
    return lambda: builder(f"top_late_{kind}_{build_name}", seed, build)


LATE_CASES = [late_reserve_gnb_pair_ontime, late_reserve_gnb_pair_delayed,
              late_drain_48_ue_ontime, late_drain_48_ue_delayed20, late_drain_48_ue_delayed100]
LATE_CASES += [lambda: ready_boundary_hit("top_ready_boundary_hit_ue", 80, job.UE_BUILD),
               lambda: ready_boundary_miss("top_ready_boundary_miss_ue", 81, job.UE_BUILD)]
LATE_CASES[-2].__name__ = "ready_boundary_hit_ue"
LATE_CASES[-1].__name__ = "ready_boundary_miss_ue"
LATE_CASES += [late_occasion_hold, late_reserve_list_full_ue, late_reserve_credit_hold_ue,
               late_idle_gap, late_old_term, late_old_tick]
for _kind, _ in LATE_SCENARIOS:
    for _build in ("ue", "gnb"):
        _builder = late_scenario(_kind, _build)
        _builder.__name__ = f"late_{_kind}_{_build}"
        LATE_CASES.append(_builder)


# encode cases

from fslmodel import nr as nrmod
from fslmodel.topcase import EncodeTopCase, REG_ENC_CONS

FAR_START = 1_000_000


def encode_case(name, seed, dec_size_log=6, build=job.UE_BUILD, **settings):
    case = EncodeTopCase(name, seed, build, encode=1, **settings)
    case.program(dec_size_log=dec_size_log)
    case.program_encode()
    return case


def plain(case, mode, a, e, start, tag, rnti=0, latest=FAR_START, **fields):
    return (case.enc_desc(mode, a, e, start, latest, tag, rnti, **fields), None, False)


def enc_dci_levels(name="top_enc_dci_levels", build=job.UE_BUILD):
    case = encode_case(name, 40, build=build, enc_ready_percent=60, arready_percent=50,
                       rvalid_percent=60, read_latency_min=2, read_latency_max=30)
    case.tick(5000, 3)
    items = []
    rntis = (UE_RNTI, CS_RNTI, 0xFFFF, 0x0001, OTHER_RNTI, 0x8000)
    for number, (al_log2, a) in enumerate(((0, 12), (0, 57), (1, 40), (2, 64), (3, 99),
                                           (4, 140), (2, 12), (4, 36))):
        items.append(plain(case, 0, a, 108 << al_log2, 3, 0xE100 + number,
                           rnti=rntis[number % len(rntis)]))
    items.append(plain(case, 1, 32, 864, 3, 0xE1B0))
    case.submit_encode(items, 300)
    case.consume_encode(len(items))
    case.finish_encode()
    case.finish()
    return case


UCI_STRADDLE = [
    (12, 31), (12, 32), (12, 33), (12, 63), (12, 64), (12, 65), (19, 255), (19, 256), (19, 257),
    (110, 255), (110, 256), (110, 257), (189, 1023), (189, 1024), (189, 1025), (40, 511),
    (12, 300), (12, 1000), (20, 40), (40, 300), (189, 8192), (100, 8127), (100, 8128),
    (100, 8129),
]


def enc_uci_straddle(name="top_enc_uci_straddle", build=job.UE_BUILD):
    case = encode_case(name, 41, build=build, enc_ready_percent=70)
    # one strobe only: a job that reached the head after a later strobe would be LATE
    case.tick(5000, 3)
    kinds = set()
    items = []
    for number, (a, e) in enumerate(UCI_STRADDLE):
        code = nrmod.construct("UCI", a, e)
        kinds.add((code.crc_len, code.rate, code.n_pc_wm))
        items.append(plain(case, 2, a, e, 3, 0xE200 + number))
    assert {(6, nrmod.RATE_SHORTENING, 0), (6, nrmod.RATE_PUNCTURING, 1),
            (11, nrmod.RATE_SHORTENING, 0), (11, nrmod.RATE_PUNCTURING, 0),
            (11, nrmod.RATE_REPETITION, 0), (6, nrmod.RATE_REPETITION, 0)} <= kinds
    case.submit_encode(items, 300)
    case.consume_encode(len(items))
    case.finish_encode()
    case.finish()
    return case


def enc_rate_32():
    # Encode timing holds the interval with payload data two cycles after its address
    case = encode_case("top_enc_rate_32", 42, read_latency_min=2, read_latency_max=2)
    case.tick(5000, 3)
    items = [plain(case, 0, 40, 216, 3, 0xE300 + k, rnti=(UE_RNTI, CS_RNTI)[k % 2])
             for k in range(36)]
    case.submit_encode(items, 300)
    case.consume_encode(len(items))
    # the first four fill the pipeline, the 32 after them run back to back
    case.measure_encode(0xE304, 32, job.encode_interval(nrmod.construct("DCI", 40, 216)))
    case.finish_encode()
    case.finish()
    return case


def enc_rate_n64():
    # at N = 64 the encoder's own pace is 6 cycles a pair, so the read data channel's 2R paces
    # a run whose descriptors are read while it streams
    case = encode_case("top_enc_rate_n64", 49, read_latency_min=2, read_latency_max=2)
    case.tick(5000, 3)
    items = [plain(case, 0, 12, 60, 3, 0xE500 + k, rnti=(UE_RNTI, CS_RNTI)[k % 2])
             for k in range(40)]
    case.submit_encode(items, 300)
    case.consume_encode(len(items))
    case.measure_encode(0xE504, 36, job.encode_interval(nrmod.construct("DCI", 12, 60)))
    case.finish_encode()
    case.finish()
    return case


def enc_stall_blind_search():
    case = encode_case("top_enc_stall_blind_search", 43)
    coreset = 64
    llrs = case.noise(coreset * 108)
    descs = []
    for a in (64, 136):
        for al_log2, step in ((2, 4), (3, 8), (4, 16)):
            limit = 48 if al_log2 == 2 else coreset
            for first in range(0, limit, step):
                descs.append(dci(a, al_log2, first, coreset, start=20, budget=72000, occasion=1,
                                 tag=len(descs)))
    mark_last(descs)
    wanted = [d for d in descs if d.a == 64 and d.al_log2 == 3 and d.first_cce == 8][0]
    case.transmit(llrs, wanted, rnti=UE_RNTI, es_n0_db=2.0)
    case.occasion(1, llrs, present=100)
    case.ticks_every(5000, 7000, 14, 19)
    # the modulator stalls before the first encode can stream and lets go after the search
    case.hold(200, True)
    encodes = [plain(case, 0, 40, 432, 20, 0xE400, rnti=UE_RNTI),
               plain(case, 2, 150, 2000, 27, 0xE401)]
    case.submit_encode(encodes, 250)
    case.submit(descs, 300)
    # decodes only: the encodes are worked out once the release is known
    topcase.TopCase.solve(case)
    release = max(r.decision.produced for r in case.records(0)) + 2000
    case.consume(48)
    case.measure(72000)
    case.expect_reg(REG_ENC_CONS, 2)
    case.hold(release, False)
    case.consume_encode(2)
    case.finish_encode()
    case.finish()
    return case


def full_decode_queue(coreset, start, tag_base, budget):
    """64 candidates of slot start over four aggregation levels, then eight of slot start + 1
    that wait behind the full decode queue, all of occasion 1; budget(index) per job."""
    descs = []
    for number, a in enumerate((12, 20, 28, 36, 12)):
        for first in range(coreset if number < 4 else 8):
            index = len(descs)
            descs.append(dci(a, 0, first, coreset, start=start if number < 4 else start + 1,
                             budget=budget(index), occasion=1, tag=tag_base + index))
    mark_last(descs)
    return descs


def enc_full_decode_queue():
    case = encode_case("top_enc_full_decode_queue", 44, dec_size_log=7)
    coreset = 16
    llrs = case.noise(coreset * 108)
    # the eight behind a full queue wait for result credits, so they start on the next tick
    descs = full_decode_queue(coreset, 5, 0x4400, lambda index: BIG_BUDGET)
    case.transmit(llrs, descs[5], rnti=UE_RNTI, es_n0_db=6.0)
    case.occasion(1, llrs, present=100)
    case.ticks_every(5000, 6000, 12, 5)
    case.submit(descs, 300)
    # decode queue full with eight more descriptors waiting: the encode must still start near its tick
    case.poll(REG_CREDITS, 0, 0xFF)
    case.submit_encode([plain(case, 0, 64, 432, 6, 0xE500, rnti=CS_RNTI, latest=600)], 3000,
                       ready=(3000, 6000))
    case.consume_encode(1)
    case.consume(72)
    case.finish_encode()
    case.finish()
    return case


def enc_payload_read_decode_queue_full():
    case = encode_case("top_enc_payload_read_decode_queue_full", 53, dec_size_log=7)
    coreset = 16
    llrs = case.noise(coreset * 108)
    # 64 jobs of slot 7 fill the decode queue and hold every decode result credit until their
    # tick, and eight more descriptors wait in the ring; one job in eight is admitted
    descs = full_decode_queue(coreset, 7, 0x4500,
                              lambda index: BIG_BUDGET if index % 8 == 5 else 0)
    case.transmit(llrs, descs[5], rnti=UE_RNTI, es_n0_db=6.0)
    case.occasion(1, llrs, present=100)
    for cycle, slot in ((6000, 6), (12000, 7), (20000, 8)):
        case.tick(cycle, slot)
    ahead = [(300, 5900)] * 64
    behind = [(300, 19000)] * 8
    case.submit(descs, 300, ready=ahead + behind)
    # reads reserve at issue, so the consumer index reaches 64 once the last of them is in
    case.poll(REG_CREDITS, 0, 0x00FF00FF)
    case.poll(REG_DEC_CONS, 64)
    # the encode tick comes while the decode ring cannot reserve, and the payload read must
    # still be presented on tick + 2, the latest start
    case.submit_encode([plain(case, 0, 64, 432, 6, 0xE800, rnti=CS_RNTI, latest=2)], 3000,
                       ready=(3000, 5900))
    case.consume_encode(1)
    case.expect_reg(REG_CREDITS, 0, 0x00FF00FF)
    case.expect_reg(REG_DEC_CONS, 64)
    case.consume(72)
    case.finish_encode()
    case.finish()
    case.solve()
    records = {r.index: r for r in case.records(0)}
    assert [k for k in records if records[k].decision.admitted] == list(range(5, 72, 8))
    assert records[5].status == job.FOUND
    assert min(r.decision.decision for r in records.values()) == 12000
    start = case.enc_phases[0].results[0].start
    assert case.enc_phases[0].results[0].record.status == job.DONE and start == (6000, 6000)
    return case


def enc_late():
    case = encode_case("top_enc_late", 45)
    # one strobe a long way from the next, so that a refusal's slot does not hang on the encoder
    case.ticks_every(5000, 35000, 4, 5)
    case.hold(4000, True)
    # twelve jobs ahead fill the encoder's bound on jobs in flight while the stream is held,
    # so the thirteenth cannot start by its latest start
    items = [plain(case, 2, 189, 8192, 5, 0xE600)]
    items += [plain(case, 0, 12, 108, 5, 0xE601 + k, rnti=UE_RNTI, latest=40000)
              for k in range(job.ENC_IN_FLIGHT - 1)]
    items.append(plain(case, 0, 40, 216, 5, 0xE60C, rnti=UE_RNTI, latest=2000))
    items.append(plain(case, 1, 32, 864, 5, 0xE60D, latest=40000))
    case.submit_encode(items, 300)
    case.hold(12000, False)
    case.consume_encode(len(items))
    # slot 6 strobed at 40000: a job for slot 5 at the head now is LATE there, one for slot 6
    # within its latest start still streams
    case.submit_encode([plain(case, 0, 12, 108, 5, 0xE60E, rnti=UE_RNTI),
                        plain(case, 0, 12, 108, 6, 0xE60F, rnti=UE_RNTI, latest=20000)], 41000,
                       ready=(41000, 44000))
    case.consume_encode(len(items) + 2)
    case.finish_encode()
    case.finish()
    return case


def enc_bad_and_bus_error():
    case = encode_case("top_enc_bad_and_bus_error", 46, read_latency_min=5, read_latency_max=25)
    case.ticks_every(5000, 6000, 4, 3)
    bad = [
        dict(mode=0, a=40, e=216, opcode=0x01),
        dict(mode=3, a=40, e=216),
        dict(mode=0, a=11, e=216),
        dict(mode=0, a=141, e=432),
        dict(mode=0, a=40, e=60),
        dict(mode=1, a=31, e=864),
        dict(mode=2, a=12, e=20),
        dict(mode=2, a=190, e=1000),
        dict(mode=2, a=100, e=8193),
        dict(mode=0, a=40, e=216, address=PAYLOAD_SLOT_MISALIGNED),
    ]
    items = []
    for number, fields in enumerate(bad):
        mode, a, e = fields.pop("mode"), fields.pop("a"), fields.pop("e")
        desc = case.enc_desc(mode, a, e, 3, FAR_START, 0xE700 + number, UE_RNTI, **fields)
        assert job.check_encode(desc)[0] == job.BAD_DESCRIPTOR
        items.append((desc, None, False))
    failing = case.enc_desc(0, 40, 216, 3, FAR_START, 0xE70A, UE_RNTI)
    items.append((failing, None, True))
    items.append(plain(case, 0, 40, 216, 3, 0xE70B, rnti=UE_RNTI))
    items.append(plain(case, 2, 19, 300, 3, 0xE70C))
    case.submit_encode(items, 300)
    case.consume_encode(len(items))
    case.finish_encode()
    case.finish()
    return case


PAYLOAD_SLOT_MISALIGNED = 0x0004_F010


def enc_order_behind_stall():
    case = encode_case("top_enc_order_behind_stall", 51, read_latency_min=5, read_latency_max=25)
    case.ticks_every(5000, 20000, 2, 3)
    # the first job streams into a held modulator, and the refusal and the failed payload
    # read behind it are recorded before its DONE
    case.hold(4000, True)
    items = [plain(case, 2, 100, 4000, 3, 0xE900),
             (case.enc_desc(0, 40, 216, 3, FAR_START, 0xE901, UE_RNTI), None, True),
             plain(case, 0, 40, 216, 3, 0xE902, rnti=UE_RNTI, latest=0),
             plain(case, 1, 32, 864, 3, 0xE903)]
    case.submit_encode(items, 300)
    case.hold(9000, False)
    case.consume_encode(len(items))
    case.finish_encode()
    case.finish()
    return case




def enc_reset_mid_stream():
    case = encode_case("top_enc_reset_mid_stream", 47, enc_ready_percent=50, reset_in_stream=1)
    case.ticks_every(3000, 6000, 3, 3)
    case.submit_encode([plain(case, 2, 189, 8192, 3, 0xE800),
                        plain(case, 0, 40, 216, 3, 0xE801, rnti=UE_RNTI)], 300)
    case.fw.append("V 40 60000")
    case.reset(5)

    # first cycle after reset: a register read, an LLR beat and a ready modulator
    case.expect_reg(REG_ID, ID_VALUE)
    for address, value in ((REG_CTRL, 0), (REG_ENC_CONS, 0), (REG_CPL_PROD, 0), (REG_ERROR, 0),
                           (REG_CREDITS, CREDITS_RESET)):
        case.expect_reg(address, value)
    llrs = case.noise(8 * 108)
    desc = dci(40, 1, 2, 8, start=2, budget=BIG_BUDGET, occasion=5, tag=0x7800, last=True)
    case.transmit(llrs, desc, rnti=UE_RNTI, es_n0_db=4.0)
    case.occasion(5, llrs, present=0)
    case.program()
    case.program_encode()
    case.ticks_every(5000, 6000, 3, 1)
    case.submit([desc], 400)
    case.submit_encode([plain(case, 2, 189, 8192, 1, 0xE810),
                        plain(case, 0, 40, 216, 2, 0xE811, rnti=CS_RNTI)], 500)
    case.consume(1)
    case.consume_encode(2)
    case.finish_encode()
    case.finish()
    return case


def enc_loopback():
    case = encode_case("top_enc_loopback", 48)
    case.ticks_every(3000, 10000, 4, 3)
    dci_payload = case.random_bits(40)
    bch_payload = case.random_bits(32)
    sent_dci = case.enc_desc(0, 40, 432, 3, FAR_START, 0xE900, CS_RNTI)
    sent_bch = case.enc_desc(1, 32, 864, 3, FAR_START, 0xE901)
    case.submit_encode([(sent_dci, case.payload(dci_payload), False),
                        (sent_bch, case.payload(bch_payload), False)], 300)
    # the bench turns each job's coded bits into noiseless LLRs and streams them back
    case.loopback(3, 0xE900, sent_dci, magnitude=20, offset=0)
    case.loopback(4, 0xE901, sent_bch, magnitude=31, offset=37, length=37 + 864 + 11)
    back_dci = job.DecodeDescriptor(mode=0, a=40, e=432, start=5, budget=BIG_BUDGET, occasion=3,
                                    tag=0x7900, last_of_occasion=True, rnti_count=2,
                                    rntis=(UE_RNTI, CS_RNTI, 0, 0))
    back_bch = bch(start=5, budget=BIG_BUDGET, occasion=4, tag=0x7901, offset=37, last=True)
    case.submit([back_dci, back_bch], 300)
    case.consume_encode(2)
    case.consume(2)
    case.finish_encode()
    case.finish()
    case.solve()
    expected = {r.desc.tag: r.record for r in case.records(0)}
    assert expected[0x7900].status == job.FOUND and expected[0x7900].rnti_index == 1
    assert expected[0x7900].payload == sum(b << j for j, b in enumerate(dci_payload))
    assert expected[0x7901].status == job.FOUND
    assert expected[0x7901].payload == sum(b << j for j, b in enumerate(bch_payload))
    return case


CASES += [enc_dci_levels, enc_uci_straddle, enc_rate_32, enc_rate_n64, enc_stall_blind_search,
          enc_full_decode_queue, enc_late, enc_bad_and_bus_error, enc_reset_mid_stream,
          enc_loopback, enc_order_behind_stall, enc_payload_read_decode_queue_full]


# The reduced UE build of the gate-level run (one engine, N up to 128, L = 2) with one encode
# streamed back into one decode at AL1, the smallest DCI code (N = 128).
GATES = job.Build(1, 128, False, 2)


def gates_loopback():
    case = encode_case("top_gates_loopback", 52, build=GATES)
    case.ticks_every(3000, 2000, 4, 3)
    dci_payload = case.random_bits(40)
    sent = case.enc_desc(0, 40, 108, 3, FAR_START, 0xEA00, CS_RNTI)
    case.submit_encode([(sent, case.payload(dci_payload), False)], 300)
    case.loopback(3, 0xEA00, sent, magnitude=20, offset=0)
    back = job.DecodeDescriptor(mode=0, a=40, e=108, start=5, budget=BIG_BUDGET, occasion=3,
                                tag=0x7A00, last_of_occasion=True, rnti_count=2,
                                rntis=(UE_RNTI, CS_RNTI, 0, 0))
    case.submit([back], 300)
    case.consume_encode(1)
    case.consume(1)
    case.finish_encode()
    case.finish()
    case.solve()
    record = case.records(0)[0].record
    assert record.status == job.FOUND and record.rnti_index == 1
    assert record.payload == sum(b << j for j, b in enumerate(dci_payload))
    return case


CASES += [gates_loopback]


# One record with the record count of the interrupt at four, so the interrupt can only come
# from the strobe time-out, and the bench's consume waits for it.
def irq_timer():
    case = TopCase("top_irq_timer", 64)
    desc = dci(40, 1, 2, 8, start=10, budget=20000, occasion=1, tag=0x0164, last=True)
    one_occasion(case, desc, present=200, irq_count=4)
    case.write(topcase.REG_IRQ_TIMEOUT, 2)
    case.expect_reg(topcase.REG_IRQ_TIMEOUT, 2)
    case.ticks_every(1000, 2000, 10, 7)
    case.submit([desc], 300)
    case.consume(1)
    case.finish()
    return case


CASES += [irq_timer]


# the encoder is the same unit in the gNB build
def gnb_enc_dci_levels():
    return enc_dci_levels("top_gnb_enc_dci_levels", GNB)


def gnb_enc_uci_straddle():
    return enc_uci_straddle("top_gnb_enc_uci_straddle", GNB)


GNB_CASES += [gnb_enc_dci_levels, gnb_enc_uci_straddle]


# an occasion's last beat next to a load start

LAST_BEAT_BEATS = 8
LAST_BEAT_E = 36


def last_beat_at_load(name, seed, build, shift, occasion, tag):
    """Two jobs of one tick read the same 36 LLRs, which end an occasion of eight beats.
    The block takes the occasion's last beat on the cycle after its handshake. That beat's
    cycle is the cycle before the first job's load start (shift 0), where both jobs decode
    it, the load start itself (shift 1), or the cycle after it (shift 2), where the first job
    finds the occasion incomplete and is cancelled INPUT_MISSING and the second job, which
    loads later, still decodes it."""
    case = TopCase(name, seed, build)
    case.program()
    llrs = case.noise(LAST_BEAT_BEATS * job.LLRS_PER_BEAT)
    offset = len(llrs) - LAST_BEAT_E
    if build.uplink:
        descs = [uci(12, LAST_BEAT_E, 10, BIG_BUDGET, occasion, tag + k, offset, last=k == 1)
                 for k in range(2)]
        rnti = None
    else:
        descs = [job.DecodeDescriptor(mode=0, a=12, e=LAST_BEAT_E, start=10, budget=BIG_BUDGET,
                                      occasion=occasion, tag=tag + k, last_of_occasion=k == 1,
                                      rnti_count=2, rntis=(UE_RNTI, CS_RNTI, 0, 0),
                                      llr_offset=offset)
                 for k in range(2)]
        rnti = UE_RNTI
    payload = case.transmit(llrs, descs[0], rnti=rnti, es_n0_db=6.0)
    case.occasion(occasion, llrs)
    case.ticks_every(5000, 8000, 2, 10)
    case.submit(descs, 300)
    case.pin_stream()

    # the decisions do not depend on the stream, so the first load start places it
    first = min(case.run_model(0, case.phase, False)[0], key=lambda r: r.index).decision
    last_beat = first.load_start - 1 - job.BEAT_DELAY + shift
    case.phase.occasions[0].present = last_beat - LAST_BEAT_BEATS + 1
    case.consume(2)
    case.expect_last_beat(occasion, last_beat)
    case.expect_reg(REG_OCC_DROPS, 0)
    case.poll(REG_OCC_STATUS, 0)
    case.finish()

    case.solve()
    records = {r.index: r for r in case.records(0)}
    assert all(r.decision.admitted and not r.decision.late for r in records.values())
    assert case.phase.fates[0].last_beat == last_beat
    assert records[0].decision.load_start == first.load_start
    assert records[1].decision.load_start > last_beat
    assert records[0].status == (job.INPUT_MISSING if shift else job.FOUND)
    assert records[1].status == job.FOUND and records[1].record.payload == payload
    assert shift or records[0].record.payload == payload
    return case


def occ_last_beat_before_load_ue():
    return last_beat_at_load("top_occ_last_beat_before_load_ue", 90, job.UE_BUILD, 0, 31, 0x7B00)


def occ_last_beat_on_load_ue():
    return last_beat_at_load("top_occ_last_beat_on_load_ue", 91, job.UE_BUILD, 1, 32, 0x7B10)


def occ_last_beat_before_load_gnb():
    return last_beat_at_load("top_occ_last_beat_before_load_gnb", 92, GNB, 0, 33, 0x7B20)


def occ_last_beat_on_load_gnb():
    return last_beat_at_load("top_occ_last_beat_on_load_gnb", 93, GNB, 1, 34, 0x7B30)


CASES += [occ_last_beat_before_load_ue, occ_last_beat_on_load_ue]
GNB_CASES += [occ_last_beat_before_load_gnb, occ_last_beat_on_load_gnb]


# cancellations before any load

MISSING_SEQ = 40
FOUND_SEQ = 41


def plain_dci(a, e, tag, occasion, offset=0, last=False):
    return job.DecodeDescriptor(mode=0, a=a, e=e, start=10, budget=BIG_BUDGET,
                                occasion=occasion, tag=tag, last_of_occasion=last, rnti_count=2,
                                rntis=(UE_RNTI, CS_RNTI, 0, 0), llr_offset=offset)


def missing_first(name, seed, build, codes):
    """Jobs of one tick whose occasion never arrives, so that every engine's first decode
    after power-up and reset is of a job cancelled INPUT_MISSING at its load start, and the
    engine decodes a shadow buffer that no load has written. One job per engine behind them
    reads an occasion that does arrive and must decode it. codes gives (mode, A, E) of the
    cancelled jobs in ring order."""
    case = TopCase(name, seed, build)
    case.program()
    tag = 0x7C00 if build.uplink else 0x7B80
    descs = []
    for index, (mode, a, e) in enumerate(codes):
        if mode == UCI:
            descs.append(uci(a, e, 10, BIG_BUDGET, MISSING_SEQ, tag + index))
        else:
            descs.append(plain_dci(a, e, tag + index, MISSING_SEQ))
    descs[-1].last_of_occasion = True

    llrs = case.noise(build.engines * 512)
    found = []
    for engine in range(build.engines):
        tag_found = tag + 0x40 + engine
        if build.uplink:
            desc = uci(40, 400, 10, BIG_BUDGET, FOUND_SEQ, tag_found, offset=512 * engine)
            payload = case.transmit(llrs, desc, es_n0_db=6.0)
        else:
            desc = plain_dci(40, 400, tag_found, FOUND_SEQ, offset=512 * engine)
            payload = case.transmit(llrs, desc, rnti=UE_RNTI, es_n0_db=6.0)
        found.append((desc, payload))
    found[-1][0].last_of_occasion = True
    case.occasion(FOUND_SEQ, llrs, present=100)

    # the tick comes after the last figure can be ready, every configuration a cache miss
    ready = 300 + topcase.READY_MARGIN
    for desc in descs + [d for d, _ in found]:
        code = job.check_decode(desc, build)[1]
        ready += job.t_cons(code, schedule.decompose(code.leafmap)) + 5
    case.tick(ready + 1000, 10)
    case.submit(descs + [d for d, _ in found], 300, ready=(300, ready))
    case.consume(len(descs) + len(found))
    case.expect_reg(REG_OCC_DROPS, 0)
    case.poll(REG_OCC_STATUS, 0)
    case.finish()

    case.solve()
    records = by_index(case)
    assert all(r.decision.admitted and not r.decision.late for r in records.values())
    assert all(records[k].status == job.INPUT_MISSING for k in range(len(descs)))
    first = {}
    for k in sorted(records):
        first.setdefault(records[k].record.engine, k)
    assert sorted(first) == list(range(build.engines))
    assert all(k < len(descs) for k in first.values())
    for engine in range(build.engines):
        lengths = {descs[k].e for k in range(len(descs)) if records[k].record.engine == engine}
        assert lengths == {d.e for d in descs}, f"{name}: engine {engine} misses an E"
    for index, (desc, payload) in enumerate(found):
        record = records[len(descs) + index]
        assert record.status == job.FOUND and record.record.payload == payload
    assert sorted({records[len(descs) + i].record.engine for i in range(len(found))}) \
        == list(range(build.engines))
    return case


MISSING_FIRST_UE = [(0, 12, 40), (0, 12, 40), (0, 20, 100), (0, 20, 100), (0, 40, 216),
                    (0, 40, 216), (0, 64, 432), (0, 64, 432), (0, 136, 1728), (0, 136, 1728)]
MISSING_FIRST_GNB = [(0, 12, 40), (0, 20, 100), (0, 40, 216), (0, 64, 432), (0, 136, 1728),
                     (UCI, 100, 3000)]


def missing_first_ue():
    return missing_first("top_missing_first_ue", 170, job.UE_BUILD, MISSING_FIRST_UE)


def missing_first_gnb():
    return missing_first("top_missing_first_gnb", 172, GNB, MISSING_FIRST_GNB)


CASES += [missing_first_ue]
GNB_CASES += [missing_first_gnb]


# the radio timer at its cycle boundaries

TIMER_GAP = 20000
REG_SLOT_TIME = 0x0C0
REG_STROBE_CYCLE = 0x0C4
STATUS_STROBE_SEEN = 1 << 5


def timer_job(start, tag, budget=BIG_BUDGET, first=0, last=False):
    return dci(40, 1, first, 8, start=start, budget=budget, occasion=1, tag=tag, last=last)


def timer_case(name, seed, build, probe_first=2):
    """A case of one occasion that every timer job decodes, one of them transmitted."""
    case = TopCase(name, seed, build)
    one_occasion(case, timer_job(1, 0, first=probe_first), present=100)
    return case


def by_index(case, phase=0):
    return {r.index: r for r in case.records(phase)}


def timer_head_on_tick(name, seed, build):
    """Jobs of a cached configuration whose held read puts them at the head of the queue one
    cycle before their tick, on it, and one cycle after it. The first two are decided on the
    tick and admitted, the third is LATE and reserves."""
    case = timer_case(name, seed, build)
    warm = timer_job(1, 0x7C00 + 16 * seed, budget=0)
    case.tick(2000, 1)
    case.submit([warm], 300, ready=(300, 1900))
    offsets = (-1, 0, 1)
    ticks = []
    for number, offset in enumerate(offsets):
        slot = 2 + number
        tick = 2000 + TIMER_GAP * (number + 1)
        ticks.append(tick)
        case.tick(tick, slot)
        ready = tick + offset
        desc = timer_job(slot, 0x7C01 + 16 * seed + number, first=2 * number,
                         last=number == len(offsets) - 1)
        case.submit([desc], tick - 2000, ready=[(ready, ready)], holds={0: ready - HELD_READY})
    case.consume(1 + len(offsets))
    case.finish()
    case.solve()
    records = by_index(case)
    assert records[0].status == job.DEADLINE
    for number, offset in enumerate(offsets):
        d = records[1 + number].decision
        assert d.r == ticks[number] + offset and d.scheduled == ticks[number]
        if offset <= 0:
            assert d.admitted and d.decision == ticks[number] and d.tick == ticks[number]
        else:
            assert d.status == job.LATE and d.decision == ticks[number] + 1
            assert d.reserved is not None and d.reserved[0] == ticks[number]
    return case


def timer_term_strobe(name, seed, build):
    """Two jobs of slot X on their tick T fill the engines, and a third job waits for the next
    slot on its schedule term c = T + 2 C_SCH. The strobe of that slot comes one cycle before
    c, on c and one cycle after it, which makes the job's tick c - 1, c and c + 1 while it is
    decided on c, c and c + 1. In two more rounds a third job of slot X meets a strobe of the
    next slot on c, which it counts (LATE on schedule on c), and one cycle after c, which it
    does not (admitted on c with tick T)."""
    case = timer_case(name, seed, build)
    tag = iter(range(0x7D00 + 16 * seed, 0x7D00 + 16 * seed + 16))
    descs = []
    expect = []
    slot = 1
    tick = 4000
    for offset in (-1, 0, 1):
        case.tick(tick, slot)
        term = tick + 2 * job.C_SCH
        case.tick(term + offset, slot + 1)
        descs += [timer_job(slot, next(tag)), timer_job(slot, next(tag), first=2),
                  timer_job(slot + 1, next(tag), first=4)]
        expect.append(("next", term, term + offset, max(term, term + offset)))
        slot += 2
        tick += TIMER_GAP
    for offset in (0, 1):
        case.tick(tick, slot)
        term = tick + 2 * job.C_SCH
        case.tick(term + offset, slot + 1)
        descs += [timer_job(slot, next(tag)), timer_job(slot, next(tag), first=2),
                  timer_job(slot, next(tag), first=4)]
        expect.append(("same", term, None if offset == 0 else tick, term))
        slot += 2
        tick += TIMER_GAP
    descs[-1].last_of_occasion = True
    case.submit(descs, 300)
    case.consume(len(descs))
    case.finish()
    case.solve()
    records = by_index(case)
    for number, (kind, term, tick_k, decided) in enumerate(expect):
        d = records[3 * number + 2].decision
        assert d.scheduled == decided and d.decision == decided and not d.late
        if tick_k is None:
            assert d.status == job.LATE
        else:
            assert d.admitted and d.tick == tick_k
    return case


def timer_consecutive(name, seed, build):
    """Strobes on two consecutive cycles. Round 1: of two jobs of slot X, the first is
    admitted with tick T and the second, on its term, sees the strobe of X + 1 and is refused
    LATE, and the job of slot X + 1 behind them takes T + 1 as its tick. Round 2: a job waiting for
    the second of the pair is decided on it, not on the first. Round 3: a held job of slot X
    reaches the head on the cycle of the second strobe, so it is LATE and reserves with
    tick T, and the job of the second strobe behind it is admitted with tick T + 1. The
    strobe registers are read after each pair."""
    case = timer_case(name, seed, build)
    tag = iter(range(0x7E00 + 16 * seed, 0x7E00 + 16 * seed + 16))
    first_round = [timer_job(1, next(tag)), timer_job(1, next(tag), first=2),
                   timer_job(2, next(tag), first=4)]
    second_round = [timer_job(4, next(tag), first=6)]
    third_round = [timer_job(5, next(tag)), timer_job(6, next(tag), first=2, last=True)]
    ticks = (4000, 4000 + TIMER_GAP, 4000 + 2 * TIMER_GAP)
    for slot, tick in ((1, ticks[0]), (3, ticks[1]), (5, ticks[2])):
        case.tick(tick, slot)
        case.tick(tick + 1, slot + 1)
    case.submit(first_round + second_round, 300)
    case.wait(ticks[0] + 1000)
    case.expect_reg(REG_SLOT_TIME, 2)
    case.expect_reg(REG_STROBE_CYCLE, ticks[0] + 1)
    case.expect_reg(REG_STATUS, STATUS_STROBE_SEEN, STATUS_STROBE_SEEN)
    ready = ticks[2] + 1
    case.submit(third_round, ticks[2] - 2000, ready=held_windows(2, 0, ready, None),
                holds={0: ready - HELD_READY})
    case.consume(6)
    case.expect_reg(REG_SLOT_TIME, 6)
    case.expect_reg(REG_STROBE_CYCLE, ticks[2] + 1)
    case.finish()
    case.solve()
    records = by_index(case)
    assert records[0].decision.tick == ticks[0]
    # the second strobe is the latest on the term of the second job of slot X
    assert records[1].status == job.LATE and records[1].decision.decision == ticks[0] + job.C_SCH
    assert not records[1].decision.late
    assert records[2].decision.admitted and records[2].decision.tick == ticks[0] + 1
    assert records[3].decision.admitted and records[3].decision.decision == ticks[1] + 1
    assert records[3].decision.tick == ticks[1] + 1
    late = records[4].decision
    assert late.status == job.LATE and late.late and late.r == ticks[2] + 1
    assert late.reserved is not None and late.reserved[0] == ticks[2]
    behind = records[5].decision
    assert behind.admitted and behind.tick == ticks[2] + 1 and not behind.late
    return case


def timer_kept_strobes(name, seed, build):
    """A held job of slot X reaches the head R cycles after its tick, with strobes of X + 1
    and X + 2 between. In round 1 the strobe of X + 3 falls on R itself and is not counted,
    so the job's strobes are kept: it reserves and leaves s + C_SCH as the schedule term, and
    the job of X + 3 behind it is late on that strobe and refused LATE. In round 2 that strobe
    falls one cycle before R, which makes three strobes between: nothing is reserved, the
    term becomes d + C_SCH, and the job behind is on schedule and admitted with that strobe
    as its tick."""
    case = timer_case(name, seed, build)
    warm = timer_job(1, 0x7F00 + 16 * seed, budget=0)
    case.tick(2000, 1)
    case.submit([warm], 300, ready=(300, 1900))
    rounds = []
    for number, third in enumerate((0, -1)):
        slot = 2 + 5 * number
        tick = 2000 + TIMER_GAP * (number + 1)
        ready = tick + 300
        for step, cycle in enumerate((tick, tick + 100, tick + 200, ready + third)):
            case.tick(cycle, slot + step)
        case.tick(tick + 2000, slot + 4)
        pair = [timer_job(slot, 0x7F01 + 16 * seed + 3 * number),
                timer_job(slot + 3, 0x7F02 + 16 * seed + 3 * number, first=2),
                timer_job(slot + 4, 0x7F03 + 16 * seed + 3 * number, first=4,
                          last=number == 1)]
        case.submit(pair, tick - 2000, ready=held_windows(3, 0, ready, None),
                    holds={0: ready - HELD_READY})
        rounds.append((tick, ready, third))
    case.consume(7)
    case.finish()
    case.solve()
    records = by_index(case)
    for number, (tick, ready, third) in enumerate(rounds):
        late, behind, after = (records[1 + 3 * number + k].decision for k in range(3))
        assert late.status == job.LATE and late.r == ready and late.scheduled == tick
        if third == 0:
            assert not late.strobes_lost and late.reserved is not None
            assert behind.status == job.LATE and behind.late and behind.scheduled == ready
        else:
            assert late.strobes_lost and late.reserved is None
            assert behind.admitted and not behind.late and behind.tick == ready - 1
            assert behind.scheduled == late.decision + job.C_SCH
        assert after.admitted and after.tick == tick + 2000
    return case


def timer_slot_steps(name, seed, build):
    """slot_time values that do not step by one. Round 1: X is strobed twice, and the second
    job of slot X, decided on its schedule term after the repeat, takes the repeat as its
    tick. Round 2: slot_time steps back after Y is strobed, so the second job of slot Y no
    longer sees its slot, waits for the next strobe, which carries Y + 1, and is refused LATE
    on that strobe's cycle; the job of Y + 1 behind it is admitted. Round 3: slot_time skips
    Z + 1, whose job is refused LATE on the strobe of Z + 2. The strobe registers follow the
    latest strobe."""
    case = timer_case(name, seed, build)
    tag = iter(range(0x7A80 + 16 * seed, 0x7A80 + 16 * seed + 16))
    ticks = (4000, 4000 + TIMER_GAP, 4000 + 2 * TIMER_GAP)
    case.tick(ticks[0], 3)
    case.tick(ticks[0] + 20, 3)
    case.tick(ticks[1], 8)
    case.tick(ticks[1] + 20, 5)
    case.tick(ticks[1] + 5000, 9)
    case.tick(ticks[2], 12)
    case.tick(ticks[2] + 5000, 14)
    descs = [timer_job(3, next(tag)), timer_job(3, next(tag), first=2),
             timer_job(8, next(tag), first=4), timer_job(8, next(tag), first=6),
             timer_job(9, next(tag)),
             timer_job(12, next(tag), first=2), timer_job(13, next(tag), first=4),
             timer_job(14, next(tag), first=6, last=True)]
    case.submit(descs, 300)
    case.wait(ticks[0] + 1000)
    case.expect_reg(REG_SLOT_TIME, 3)
    case.expect_reg(REG_STROBE_CYCLE, ticks[0] + 20)
    case.wait(ticks[1] + 1000)
    case.expect_reg(REG_SLOT_TIME, 5)
    case.expect_reg(REG_STROBE_CYCLE, ticks[1] + 20)
    case.consume(len(descs))
    case.finish()
    case.solve()
    records = by_index(case)
    assert records[0].decision.tick == ticks[0]
    assert records[1].decision.admitted and records[1].decision.tick == ticks[0] + 20
    assert records[2].decision.admitted and records[2].decision.tick == ticks[1]
    assert records[3].status == job.LATE and records[3].decision.decision == ticks[1] + 5000
    assert not records[3].decision.late
    assert records[4].decision.admitted and records[4].decision.tick == ticks[1] + 5000
    assert records[5].decision.admitted and records[5].decision.tick == ticks[2]
    assert records[6].status == job.LATE and records[6].decision.decision == ticks[2] + 5000
    assert records[7].decision.admitted and records[7].decision.tick == ticks[2] + 5000
    return case


def timer_deadline_on_term(name, seed, build, exact=None):
    """The third job of a tick waits for the next slot, whose strobe falls on its schedule
    term, and its budget is exactly its done - tick in round 1 (admitted) and one cycle less
    in round 2 (refused DEADLINE on the strobe cycle). The budgets come from a first pass with
    large budgets."""
    case = timer_case(name, seed, build)
    tag = iter(range(0x7B80 + 16 * seed, 0x7B80 + 16 * seed + 8))
    descs = []
    terms = []
    for number in range(2):
        slot = 1 + 2 * number
        tick = 4000 + TIMER_GAP * number
        term = tick + 2 * job.C_SCH
        case.tick(tick, slot)
        case.tick(term, slot + 1)
        budget = BIG_BUDGET if exact is None else exact - number
        descs += [timer_job(slot, next(tag)), timer_job(slot, next(tag), first=2),
                  timer_job(slot + 1, next(tag), budget=budget, first=4, last=number == 1)]
        terms.append(term)
    case.submit(descs, 300)
    case.consume(len(descs))
    case.finish()
    case.solve()
    records = by_index(case)
    if exact is None:
        predicted = {records[2].record.predicted, records[5].record.predicted}
        assert len(predicted) == 1
        return timer_deadline_on_term(name, seed, build, predicted.pop())
    assert records[2].decision.admitted and records[2].record.predicted == exact
    refused = records[5]
    assert refused.status == job.DEADLINE and refused.decision.decision == terms[1]
    assert refused.decision.tick == terms[1] and refused.record.predicted == exact
    return case


def timer_done_slot(name, seed, build):
    """Strobes on the production cycle of a record, and one cycle either side of it: an
    admitted job's done, and a DEADLINE refusal's d + D_ADM. DONE_SLOT counts a strobe on the
    production cycle."""
    case = timer_case(name, seed, build)
    tag = iter(range(0x7B40 + 16 * seed, 0x7B40 + 16 * seed + 8))
    latency = idle_latency(timer_job(1, 0))
    descs = []
    produced = []
    slot = 1
    for number, offset in enumerate((-1, 0, 1)):
        tick = 4000 + TIMER_GAP * number
        case.tick(tick, slot)
        case.tick(tick + latency + offset, slot + 1)
        descs.append(timer_job(slot, next(tag), first=2 * number))
        produced.append((tick + latency, offset, slot))
        slot += 2
    for number, offset in enumerate((-1, 0, 1)):
        tick = 4000 + TIMER_GAP * (3 + number)
        case.tick(tick, slot)
        case.tick(tick + job.D_ADM + offset, slot + 1)
        descs.append(timer_job(slot, next(tag), budget=0))
        produced.append((tick + job.D_ADM, offset, slot))
        slot += 2
    descs[2].last_of_occasion = True
    case.submit(descs, 300)
    case.consume(len(descs))
    case.finish()
    case.solve()
    records = by_index(case)
    for k, (cycle, offset, slot) in enumerate(produced):
        assert records[k].decision.produced == cycle
        assert records[k].record.done_slot == (slot if offset > 0 else slot + 1)
        assert records[k].status == (job.DEADLINE if k >= 3 else job.FOUND if k == 1
                                     else records[k].status)
    return case


ERROR_DOORBELL = 1 << 3
IRQ_TIMEOUT_STROBES = 3
# no strobe falls this close to a record write, a consumer write or a register read
IRQ_MARGIN = 500


def timer_irq_strobes(name, seed, build):
    """The completion interrupt from the strobe time-out alone (IRQ_COUNT 0, IRQ_TIMEOUT 3).
    Strobes before the first record are not counted. With a record pending, IRQ_STATUS.CPL
    is clear after two strobes and set after the third, a consumer write that consumes
    nothing clears the timer, and strobes on consecutive cycles count one each. Consuming
    the record clears the timer, strobes without a pending record are not counted, and an
    illegal consumer write (DOORBELL) clears it as a legal one does."""
    case = TopCase(name, seed, build, allowed_errors=ERROR_DOORBELL,
                   required_errors=ERROR_DOORBELL)
    first = timer_job(3, 0x7A40 + seed)
    second = timer_job(11, 0x7A41 + seed, first=2, last=True)
    one_occasion(case, first, present=100, irq_count=0)
    case.write(topcase.REG_IRQ_TIMEOUT, IRQ_TIMEOUT_STROBES)
    case.expect_reg(topcase.REG_IRQ_TIMEOUT, IRQ_TIMEOUT_STROBES)
    strobes = [(1000, 1), (3000, 2), (5000, 3), (8000, 4), (10000, 5), (12000, 6), (12001, 7),
               (14000, 8), (17000, 9), (19000, 10), (21000, 11), (24000, 12), (26000, 13),
               (28000, 14), (30000, 15), (32000, 16)]
    for cycle, slot in strobes:
        case.tick(cycle, slot)
    case.submit([first, second], 300)
    case.solve()
    answer = topcase.RECORD_BEATS + case.cfg.get("write_latency_max", 4) + \
        topcase.RECORD_ANSWER_MARGIN
    produced = sorted(r.decision.produced for r in case.records(0))
    # the bench consumes the first record right after the read at 15000
    consumed = 15000 + IRQ_MARGIN // 2
    pending = [(produced[0] + answer, 1), (consumed, 0), (produced[1] + answer, 1)]
    writes = [11400, consumed, 27200]
    reads = [11000, 13000, 15000, 16000, 23000, 27000, 31000, 33000]
    quiet = [(p - answer, p) for p, _ in pending[::2]] + [(c, c) for c in writes + reads]
    for cycle, _ in strobes:
        assert all(cycle < low - IRQ_MARGIN or cycle > high + IRQ_MARGIN for low, high in quiet), \
            (cycle, quiet)
    expected = []
    for read in reads:
        outstanding = ([0] + [value for at, value in pending if at <= read])[-1]
        timer = job.coalescing_timer([c for c, _ in strobes], pending, writes, read)
        expected.append(int(job.cpl_interrupt(outstanding, timer, 0, IRQ_TIMEOUT_STROBES)))
    assert expected == [0, 0, 1, 0, 0, 0, 0, 1], expected
    # a consumer write that consumes nothing, and one past the producer that is ignored
    script = {11400: 0, 27200: 5}
    for read, value in zip(reads, expected):
        for cycle in sorted(script):
            if cycle < read:
                case.wait(cycle)
                case.write(topcase.REG_CPL_CONS, script.pop(cycle))
        case.wait(read)
        case.expect_reg(topcase.REG_IRQ_STATUS, value, topcase.IRQ_CPL)
        if read == 15000:
            case.consume(1)
    case.consume(2)
    case.finish()
    return case


# a held encode descriptor's second beat comes a cycle after the hold, the job enters the empty
# queue three cycles after that handshake and is at the head two cycles later
ENC_HELD_HEAD = 6


def timer_enc_tick_on_head(name, seed, build):
    """Encode jobs whose held descriptor read puts them at the head on cycle h, each with
    its own tick: a strobe on h with LATEST_START 2 starts on h + 2; a strobe on h - 1 with
    LATEST_START 2 is refused LATE on h + 2, and with LATEST_START 3 starts on its latest
    start; a strobe on h + 1 with LATEST_START 2 starts on h + 3. A job's descriptor enters
    the empty queue three cycles after the handshake of its second beat, and is at the head
    two cycles later."""
    case = encode_case(name, seed, build=build)
    rounds = ((0, 2), (-1, 2), (-1, 3), (1, 2))
    expect = []
    for number, (offset, latest) in enumerate(rounds):
        slot = 3 + number
        head = 6000 + 8000 * number
        tick = head + offset
        case.tick(tick, slot)
        address = topcase.ENC_BASE + 64 * (case.enc_producer % (1 << case.enc_size_log))
        case.fw.append(f"J h {address:x} {head - ENC_HELD_HEAD}")
        case.submit_encode([plain(case, 0, 40, 216, slot, 0xEB00 + 16 * seed + number,
                                  rnti=UE_RNTI, latest=latest)], head - 3000, ready=(head, head))
        refused = tick + latest < head + job.ENC_START_DELAY
        expect.append((job.LATE, max(tick + latest + 1, head + 1)) if refused else
                      (job.DONE, max(tick, head) + job.ENC_START_DELAY))
    case.consume_encode(len(rounds))
    case.finish_encode()
    case.finish()
    case.solve()
    for result, (status, cycle) in zip(case.enc_phases[0].results, expect):
        assert result.record.status == status
        if status == job.DONE:
            assert result.start == (cycle - job.ENC_START_DELAY, cycle - job.ENC_START_DELAY)
        else:
            assert result.produced == (cycle, cycle)
    assert [r.record.status for r in case.enc_phases[0].results] == \
        [job.DONE, job.LATE, job.DONE, job.DONE]
    return case


def timer_strobe_after_reset(name, seed, build):
    """A strobe on the first cycle after reset counts: the block takes it on cycle 1, it is the
    held strobe, so a job of its slot read later is LATE against tick 1 and reserves, and the
    strobe registers show it.
    After a reset in mid-case they read their reset values until the next strobe."""
    case = TopCase(name, seed, build)
    tag = iter(range(0x7A60 + 16 * seed, 0x7A60 + 16 * seed + 8))
    first = [timer_job(5, next(tag)), timer_job(6, next(tag), first=2, last=True)]
    one_occasion(case, first[1], present=100)
    case.tick(1, 5)
    case.tick(4000, 6)
    case.submit(first, 300)
    case.wait(3800)
    case.expect_reg(REG_SLOT_TIME, 5)
    case.expect_reg(REG_STROBE_CYCLE, 1)
    case.expect_reg(REG_STATUS, STATUS_STROBE_SEEN, STATUS_STROBE_SEEN)
    case.consume(2)
    case.reset(5)

    # first cycle after reset
    case.expect_reg(REG_SLOT_TIME, 0)
    case.expect_reg(REG_STROBE_CYCLE, 0)
    case.expect_reg(REG_STATUS, 0, STATUS_STROBE_SEEN)
    again = timer_job(7, next(tag), first=2, last=True)
    one_occasion(case, again, present=100)
    case.tick(5000, 7)
    case.submit([again], 300)
    case.wait(6000)
    case.expect_reg(REG_SLOT_TIME, 7)
    case.expect_reg(REG_STROBE_CYCLE, 5000)
    case.expect_reg(REG_STATUS, STATUS_STROBE_SEEN, STATUS_STROBE_SEEN)
    case.consume(1)
    case.finish()
    case.solve()
    records = by_index(case)
    late = records[0].decision
    assert late.status == job.LATE and late.late and late.scheduled == 1
    assert late.reserved is not None and late.reserved[0] == 1 and records[0].record.done_slot == 5
    assert records[1].decision.admitted and records[1].decision.tick == 4000
    assert case.records(1)[0].decision.admitted and case.records(1)[0].decision.tick == 5000
    return case


TIMER_BUILDS = (("ue", job.UE_BUILD), ("gnb", GNB))
TIMER_SCENARIOS = (("head_on_tick", timer_head_on_tick), ("term_strobe", timer_term_strobe),
                   ("consecutive", timer_consecutive), ("kept_strobes", timer_kept_strobes),
                   ("slot_steps", timer_slot_steps), ("deadline_on_term", timer_deadline_on_term),
                   ("done_slot", timer_done_slot), ("irq_strobes", timer_irq_strobes),
                   ("enc_tick_on_head", timer_enc_tick_on_head),
                   ("strobe_after_reset", timer_strobe_after_reset))


def timer_scenario(number, kind, builder, build_name, build):
    def make():
        return builder(f"top_timer_{kind}_{build_name}", 100 + 2 * number + (build_name == "gnb"),
                       build)
    make.__name__ = f"timer_{kind}_{build_name}"
    return make


for _number, (_kind, _builder) in enumerate(TIMER_SCENARIOS):
    for _build_name, _build in TIMER_BUILDS:
        (GNB_CASES if _build_name == "gnb" else CASES).append(
            timer_scenario(_number, _kind, _builder, _build_name, _build))


# cycles that the registered inputs at the block's edge moved, each aimed at from one cycle
# early, on it and one cycle late

EDGE_E = 36
OCC_STATUS_HELD = 1
OCC_STATUS_COMPLETE = 2
REG_OCC_SEQ = 0x0B0
REG_IRQ_COUNT = 0x01C


def small_dci(start, occasion, tag, offset, last=False, budget=BIG_BUDGET):
    """A DCI job of A = 12 and E = 36 without the PDCCH mapping, the cheapest decode."""
    return job.DecodeDescriptor(mode=0, a=12, e=EDGE_E, start=start, budget=budget,
                                occasion=occasion, tag=tag, last_of_occasion=last, rnti_count=2,
                                rntis=(UE_RNTI, CS_RNTI, 0, 0), llr_offset=offset)


def fates_by_seq(case, phase=0):
    """Fates of a phase's occasions at the exact stream, by sequence number, the last of each."""
    return {f.seq: f for f in case.phases[phase].fates}


def edge_reset_first_cycle(name="top_edge_reset_first_cycle_ue", seed=120):
    """Accesses on the last cycle of the block's reset, on which rst is already low. A strobe
    with rst high is ignored and one on that last cycle is taken on cycle 0. A read of CYCLE
    presented then is accepted on cycle 0 and performed on cycle 1, and an occasion presented
    then has its first beat accepted on cycle 0. After a reset of one cycle a write presented
    on the last cycle in reset lands, and the register master sends the address after the
    data on about half of the writes."""
    case = TopCase(name, seed, axil_order=1)
    case.program()
    case.tick(1000, 3)
    case.expect_strobe_read(1100, REG_SLOT_TIME)
    case.wait(2000)
    case.reset(6)

    case.strobe(-2, 9)
    case.strobe(-1, 7)
    case.expect_reg(topcase.REG_CYCLE, 1)
    case.pin_stream()
    case.occasion(5, case.noise(2 * job.LLRS_PER_BEAT), present=-1)
    case.expect_last_beat(5, 1)
    case.expect_strobe_read(5, REG_SLOT_TIME)
    case.expect_strobe_read(9, REG_STROBE_CYCLE)
    case.expect_strobe_read(13, REG_STATUS)
    case.expect_read_on(17, REG_OCC_STATUS, OCC_STATUS_HELD | OCC_STATUS_COMPLETE, 0x77)
    case.expect_reg(REG_OCC_SEQ, 5, 0xFFFF)
    case.expect_strobe_read(30, topcase.REG_CYCLE)
    case.wait(200)
    case.reset(1)

    case.write(REG_IRQ_COUNT, 0x77)
    case.expect_reg(REG_IRQ_COUNT, 0x77)
    case.expect_strobe_read(20, topcase.REG_CYCLE)
    case.expect_reg(REG_OCC_STATUS, 0)
    case.expect_reg(REG_STATUS, 0, STATUS_STROBE_SEEN)
    case.program()
    case.finish()
    case.solve()
    fates, _ = job.simulate_occasions(case.phases[1].occasions, [], [], (), 1.0, 0)
    assert (fates[0].first_beat, fates[0].last_beat, fates[0].stored) == (0, 1, True)
    assert job.Timer.from_port(case.phases[1].strobes).strobes == [(0, 7)]
    return case


def edge_llr_watermark(name="top_edge_llr_watermark_ue", seed=121):
    """A decode job that is the last of occasion 10 r + 10 moves the release watermark on its
    d_k + D_ADM, and the first beat of occasion 10 r + 5, which no job names, is accepted one
    cycle before that cycle (stored, then released), on it (dropped) and one cycle after it
    (dropped). The beat is judged on the cycle after its handshake against the watermark at the
    start of that cycle. OCC_DROPS and OCC_SEQ show each outcome."""
    case = TopCase(name, seed)
    case.program()
    offsets = (-1, 0, 1)
    descs = []
    for number, offset in enumerate(offsets):
        held = 10 * number + 10
        llrs = case.noise(LAST_BEAT_BEATS * job.LLRS_PER_BEAT)
        desc = small_dci(number + 1, held, 0x7C80 + 16 * seed + number, len(llrs) - EDGE_E,
                         last=True)
        case.transmit(llrs, desc, rnti=UE_RNTI, es_n0_db=10.0)
        tick = 5000 + 20000 * number
        case.occasion(held, llrs, present=tick - 3000)
        case.occasion(held - 5, case.noise(job.LLRS_PER_BEAT), present=tick)
        case.tick(tick, number + 1)
        descs.append(desc)
    case.submit(descs, 300)
    case.pin_stream()
    first = {r.index: r.decision for r in case.run_model(0, case.phase, False)[0]}
    marks = []
    for number, offset in enumerate(offsets):
        mark = first[number].decision + job.D_ADM
        case.phase.occasions[2 * number + 1].present = mark + offset
        marks.append(mark)
    drops = 0
    for number, offset in enumerate(offsets):
        case.wait(marks[number] + 1000)
        drops += offset >= 0
        case.expect_reg(REG_OCC_DROPS, drops)
        case.expect_reg(REG_OCC_SEQ, (10 * number + 10) | 5 << 16)
    case.consume(len(descs))
    case.poll(REG_OCC_STATUS, 0)
    case.finish()
    case.solve()
    fates = case.phase.fates
    for number, offset in enumerate(offsets):
        probe = fates[2 * number + 1]
        assert probe.seq == 10 * number + 5 and probe.first_beat == marks[number] + offset
        assert probe.stored == (offset < 0), (number, probe)
        assert {r.index: r.status for r in case.records(0)}[number] == job.FOUND, case.records(0)
    return case


def edge_llr_status(name="top_edge_llr_status_ue", seed=122):
    """Occasion buffer registers read on the cycles around the cycle of a beat, one after its
    handshake: HELD of a first beat and COMPLETE of a last beat read on the beat's cycle and on
    the next, OCC_DROPS of two duplicates read on the cycle of the first beat and on the next.
    Then a release while an occasion arrives frees its buffer for a first beat presented right
    after its last beat only on the cycle after that last beat's cycle."""
    case = TopCase(name, seed)
    case.program()
    case.pin_stream()
    length = 20
    both = OCC_STATUS_HELD | OCC_STATUS_COMPLETE

    # read cycles h + 1 and last + 1 see neither beat, h + 2 and last + 2 see them
    case.occasion(1, case.noise(length * job.LLRS_PER_BEAT), present=2000)
    case.expect_read_on(2001, REG_OCC_STATUS, 0, 0x77)
    case.expect_read_on(2000 + length, REG_OCC_STATUS, OCC_STATUS_HELD, 0x77)
    case.occasion(8, case.noise(length * job.LLRS_PER_BEAT), present=3000)
    case.expect_read_on(3002, REG_OCC_STATUS, both | OCC_STATUS_HELD << 4, 0x77)
    case.expect_read_on(3001 + length, REG_OCC_STATUS, both | both << 4, 0x77)

    # two duplicates of 8 after 1 is released, dropped on the cycle after their handshakes
    case.write_on(4000, topcase.REG_OCC_RELEASE, 1)
    case.occasion(8, case.noise(4 * job.LLRS_PER_BEAT), present=5000)
    case.expect_read_on(5001, REG_OCC_DROPS, 0)
    case.occasion(8, case.noise(4 * job.LLRS_PER_BEAT), present=6000)
    case.expect_read_on(6002, REG_OCC_DROPS, 2)

    # occasion 3 released while it arrives, and occasion 9 presented right after its last beat
    long = 40
    case.occasion(3, case.noise(long * job.LLRS_PER_BEAT), present=7000)
    case.write_on(7010, topcase.REG_OCC_RELEASE, 3)
    last = 7000 + long - 1
    case.occasion(9, case.noise(job.LLRS_PER_BEAT), present=last + 1)
    case.wait(8000)
    case.expect_last_beat(9, last + 2)
    case.expect_reg(REG_OCC_DROPS, 2)
    case.write(topcase.REG_OCC_RELEASE, 9)
    case.poll(REG_OCC_STATUS, 0)
    case.expect_reg(REG_OCC_SEQ, 9 | 8 << 16)
    case.finish()
    case.solve()
    fates, _ = job.simulate_occasions(case.phase.occasions, [], [], case.phase.releases, 1.0, 0)
    assert [f.stored for f in fates] == [True, True, False, False, True, True]
    assert fates[4].released == 7011 and fates[5].first_beat == last + 2
    assert job.occasion_drops(fates) == 2
    return case


def edge_llr_one_beat(name="top_edge_llr_one_beat_ue", seed=123):
    """One-beat occasions, each judged on the cycle after its handshake while the stream is
    already between occasions. With one buffer held, a one-beat occasion takes the other, and
    the one presented on the next cycle waits for a release. With both buffers free, two
    one-beat occasions are accepted on consecutive cycles and a third waits."""
    case = TopCase(name, seed)
    case.program()
    case.pin_stream()
    beat = job.LLRS_PER_BEAT
    case.occasion(1, case.noise(4 * beat), present=1000)
    case.occasion(2, case.noise(beat), present=2000)
    case.occasion(3, case.noise(beat), present=2001)
    case.write_on(3000, topcase.REG_OCC_RELEASE, 1)
    case.wait(3500)
    case.expect_last_beat(2, 2000)
    case.expect_last_beat(3, 3002)
    case.write_on(4000, topcase.REG_OCC_RELEASE, 3)
    for seq, cycle in ((4, 5000), (5, 5001), (6, 5002)):
        case.occasion(seq, case.noise(beat), present=cycle)
    case.write_on(6000, topcase.REG_OCC_RELEASE, 5)
    case.wait(6500)
    case.expect_last_beat(4, 5000)
    case.expect_last_beat(5, 5001)
    case.expect_last_beat(6, 6002)
    case.write_on(7000, topcase.REG_OCC_RELEASE, 6)
    case.poll(REG_OCC_STATUS, 0)
    case.expect_reg(REG_OCC_DROPS, 0)
    case.finish()
    case.solve()
    fates, _ = job.simulate_occasions(case.phase.occasions, [], [], case.phase.releases, 1.0, 0)
    assert [(f.seq, f.first_beat) for f in fates] == [(1, 1000), (2, 2000), (3, 3002), (4, 5000),
                                                       (5, 5001), (6, 6002)]
    assert all(f.stored for f in fates)
    return case


def edge_llr_last_beat_late_ue():
    return last_beat_at_load("top_edge_llr_last_beat_late_ue", 124, job.UE_BUILD, 2, 35, 0x7B40)


def edge_llr_last_beat_late_gnb():
    return last_beat_at_load("top_edge_llr_last_beat_late_gnb", 125, GNB, 2, 36, 0x7B50)


EDGE_HOLD = 100


def edge_bus_error_slot(name="top_edge_bus_error_slot_ue", seed=126):
    """Encode jobs whose payload reads are answered SLVERR, each held so that its two beats are
    accepted on X and X + 1. The BUS_ERROR record is produced on X + 2, the cycle after the last
    beat's handshake, and a strobe taken on X + 1, X + 2 or X + 3 is counted in its DONE_SLOT
    for the first two only. The bench takes X from the port and checks DONE_SLOT."""
    case = encode_case(name, seed)
    items = []
    for number, offset in enumerate((1, 2, 3)):
        slot = 10 + 10 * number
        tick = 5000 + 10000 * number
        case.tick(tick, slot)
        held = tick + EDGE_HOLD
        case.tick(held + offset, slot + 1)
        desc, data, _ = plain(case, 0, 40, 216, slot, 0xEC00 + 16 * seed + number, rnti=UE_RNTI)
        case.fw.append(f"J h {desc.payload_address:x} {held}")
        items.append((desc, data, True))
    case.submit_encode(items, 300)
    case.consume_encode(len(items))
    case.finish_encode()
    case.finish()
    case.solve()
    assert [r.record.status for r in case.enc_phases[0].results] == [job.BUS_ERROR] * 3
    return case


IRQ_EDGE_TIMEOUT = 2


def edge_coalesce_write(name="top_edge_coalesce_write_ue", seed=127):
    """The coalescing timer with IRQ_COUNT 0 and IRQ_TIMEOUT 2 and one record pending. A
    completion consumer write that consumes nothing clears the timer on its write cycle w,
    and a strobe taken on w + 1, w or w - 1 then counts, is not counted, or is cleared. With
    one more strobe after it, CPL reads set only in the first round."""
    case = TopCase(name, seed)
    probe = timer_job(3, 0x7CC0 + seed, last=True)
    one_occasion(case, probe, present=100, irq_count=0)
    case.write(topcase.REG_IRQ_TIMEOUT, IRQ_EDGE_TIMEOUT)
    case.tick(5000, 3)
    case.submit([probe], 300)
    case.solve()
    produced = case.records(0)[0].decision.produced
    answer = topcase.RECORD_BEATS + case.cfg.get("write_latency_max", 4) + \
        topcase.RECORD_ANSWER_MARGIN
    pending = [(produced + answer, 1)]
    strobes = []
    writes = []
    reads = []
    base = produced + 2000
    for number, offset in enumerate((1, 0, -1)):
        write = base + 3000 * number + 1000
        strobes += [write - 500, write + offset, write + 500]
        writes.append(write)
        reads.append(write + 1000)
    for cycle in strobes:
        case.tick(cycle, 3)
    expected = []
    for write, read in zip(writes, reads):
        case.write_on(write, topcase.REG_CPL_CONS, 0)
        timer = job.coalescing_timer(strobes, pending, writes, read)
        expected.append(int(job.cpl_interrupt(1, timer, 0, IRQ_EDGE_TIMEOUT)))
        case.wait(read)
        case.expect_reg(topcase.REG_IRQ_STATUS, expected[-1], topcase.IRQ_CPL)
    assert expected == [1, 0, 0], expected
    # two more strobes raise the interrupt for the record to be collected
    case.tick(reads[-1] + 500, 3)
    case.tick(reads[-1] + 1000, 3)
    case.consume(1)
    case.finish()
    return case


EDGE_RELEASE_DELAY = 6


def edge_done_slot(name="top_edge_done_slot_ue", seed=128):
    """One-beat encode jobs whose beat the modulator holds and then takes on a cycle t that the
    bench chooses, with a strobe taken on t - 1, t or t + 1. The DONE record is produced on
    t + 1 and counts OBSERVED and DONE_SLOT on t, so its DONE_SLOT carries the added strobe's
    slot_time for the first two and the job's own for the third. The bench takes t from the
    port and checks both fields and that the record is written after t + 1."""
    case = encode_case(name, seed)
    items = []
    rounds = (-1, 0, 1)
    for number, offset in enumerate(rounds):
        slot = 10 + 10 * number
        tick = 5000 + 10000 * number
        case.tick(tick, slot)
        items.append(plain(case, 0, 12, 48, slot, 0xED00 + 16 * seed + number, rnti=UE_RNTI))
    case.submit_encode(items, 300)
    for number, offset in enumerate(rounds):
        tick = 5000 + 10000 * number
        case.hold(tick - 1000, True)
        case.fw.append(f"N {items[number][0].tag:x} {EDGE_RELEASE_DELAY} {offset} "
                       f"{10 + 10 * number + 1}")
        # the model sees the stream held from the hold to a bound past the release
        case.enc_phase.stall.append((tick - 1000, tick + 2000))
        case.hold_from = None
    case.consume_encode(len(items))
    case.finish_encode()
    case.finish()
    case.solve()
    results = case.enc_phases[0].results
    assert [r.record.status for r in results] == [job.DONE] * 3
    assert all(len(r.beats) == 1 for r in results)
    return case


def edge_read_beside_write(name="top_edge_read_beside_write_ue", seed=129):
    """A write of IRQ_TIMEOUT performed on write cycle w and a read of it performed on w - 1, w
    and w + 1, presented side by side. A read on the write cycle returns the value before the
    write (Concurrent requests), and only the read after it sees the new value."""
    case = TopCase(name, seed)
    case.program()
    value = 0
    for number, offset in enumerate((-1, 0, 1)):
        write = 1000 + 100 * number
        new = 0x100 + number
        case.write_beside_read(write, topcase.REG_IRQ_TIMEOUT, new, write + offset,
                               new if offset > 0 else value)
        value = new
    case.expect_reg(topcase.REG_IRQ_TIMEOUT, value)
    case.write(topcase.REG_IRQ_TIMEOUT, 0)
    case.finish()
    return case


def edge_llr_overflow(name="top_edge_llr_overflow_ue", seed=130):
    """Two occasions one beat longer than a buffer. The beat that does not fit is taken on the
    cycle after its handshake h, and LLR_OVERFLOW is set on the cycle after that, so ERROR read
    with h + 2 as its read cycle shows it clear and with h + 3 set."""
    case = TopCase(name, seed, allowed_errors=ERROR_LLR_OVERFLOW)
    case.program()
    case.pin_stream()
    beats = job.OCC_BUFFER_LLRS // job.LLRS_PER_BEAT + 1
    for number, offset in enumerate((2, 3)):
        present = 2000 + 4000 * number
        case.occasion(number + 1, [0] * (beats * job.LLRS_PER_BEAT), present=present)
        overflow = present + beats - 1
        case.expect_read_on(overflow + offset, REG_ERROR, ERROR_LLR_OVERFLOW if offset == 3 else 0,
                            ERROR_LLR_OVERFLOW)
        case.write(REG_ERROR, ERROR_LLR_OVERFLOW)
        case.write(topcase.REG_OCC_RELEASE, number + 1)
    case.poll(REG_OCC_STATUS, 0)
    case.finish()
    case.solve()
    fates, _ = job.simulate_occasions(case.phase.occasions, [], [], case.phase.releases, 1.0, 0)
    assert all(f.bad and f.stored for f in fates)
    assert [f.last_beat for f in fates] == [2000 + beats - 1, 6000 + beats - 1]
    return case


def edge_busy_index_write(name="top_edge_busy_index_write_ue", seed=131):
    """A descriptor read held so that its beats are accepted on X to X + 3, with the decode ring
    disabled behind it. The ring stays busy through X + 5, two cycles after the last beat's
    handshake, so a DEC_PROD write performed on X + 4 or X + 5 is ignored and one on X + 6
    takes its value. Each job is refused DEADLINE on its later tick."""
    case = TopCase(name, seed)
    case.program()
    for number, offset in enumerate((-1, 0, 1)):
        base = 2000 + 10000 * number
        hold = base + 1000
        case.tick(base + 5000, 1 + number)
        desc = timer_job(1 + number, 0x7CE0 + 16 * seed + number, budget=0)
        case.submit([desc], base, holds={0: hold})
        case.wait(base + 200)
        case.write(REG_CTRL, CTRL_CPL_EN)
        write = hold + topcase.DESC_BEATS - 1 + 2 + offset
        probe = 0x40 + number
        case.write_on(write, REG_DEC_PROD, probe)
        case.wait(write + 50)
        case.expect_reg(REG_DEC_PROD, probe if offset > 0 else case.producer)
        if offset > 0:
            case.write(REG_DEC_PROD, case.producer)
        case.write(REG_CTRL, CTRL_CPL_EN | CTRL_DEC_EN)
    case.consume(3)
    case.finish()
    case.solve()
    assert [r.status for r in case.records(0)] == [job.DEADLINE] * 3
    return case


EDGE_CASES = [edge_reset_first_cycle, edge_llr_watermark, edge_llr_status, edge_llr_one_beat,
              edge_llr_last_beat_late_ue, edge_bus_error_slot, edge_coalesce_write,
              edge_done_slot, edge_read_beside_write, edge_llr_overflow,
              edge_busy_index_write]
EDGE_GNB_CASES = [edge_llr_last_beat_late_gnb]
CASES += EDGE_CASES
GNB_CASES += EDGE_GNB_CASES



# rules at their limits: single-beat read errors, races of register writes with the block's
# own updates, index wrap and stray responses

ERROR_DEC_FETCH = 1
ERROR_ENC_FETCH = 2
ERROR_RECORD_WRITE = 4
ERROR_DOORBELL = 8
STATUS_DEC_HALTED = 1
STATUS_ENC_HALTED = 2
CTRL_ALL = CTRL_CPL_EN | CTRL_DEC_EN | topcase.CTRL_ENC_EN
DECERR = 3
WRITE_CYCLE_DELAY = topcase.WRITE_CYCLE_DELAY


def beat_error(case, address, beat, resp=topcase.SLVERR):
    """The next read of address answers resp on one beat and OKAY on the others."""
    case.fw.append(f"J b {address:x} {beat} {resp}")


def read_error(case, address, resp=topcase.SLVERR):
    case.fw.append(f"J r {address:x} {resp}")


def put_descriptor(case, desc, window):
    """A descriptor written into the next decode slot without a doorbell."""
    slot = case.producer % (1 << case.dec_size_log)
    case.fw.append(f"M {DEC_BASE + 64 * slot:x} " + " ".join(f"{w:x}" for w in desc.words()))
    case.producer = (case.producer + 1) % (1 << 16)
    case.phase.submissions.append(topcase.Submission(desc, window))
    return DEC_BASE + 64 * slot


def fetch_beat_errors(name="top_fetch_beat_errors_ue", seed=140):
    """A decode descriptor read answered SLVERR on its second beat alone and an encode
    descriptor read answered SLVERR on its first beat alone each halt their ring with the
    consumer index on the failed descriptor. A W1C write clears ERROR while the HALTED bits
    stay, a CTRL write with both enables clear clears them, and both rings resume and read the
    failed descriptors again. Payload reads answered SLVERR on their first or their second
    beat alone end BUS_ERROR, and the jobs around them encode."""
    errors = ERROR_DEC_FETCH | ERROR_ENC_FETCH
    case = EncodeTopCase(name, seed, encode=1, allowed_errors=errors)
    probe = timer_job(2, 0, first=2)
    llrs = case.noise(8 * 108)
    case.transmit(llrs, probe, rnti=UE_RNTI, es_n0_db=4.0)
    case.occasion(1, llrs, present=100)
    case.program(dec_size_log=3)
    case.program_encode(enc_size_log=3)
    case.tick(4000, 1)
    case.tick(9000, 2)
    case.tick(10000, 3)
    resume = 5000
    window = (resume, resume + topcase.READY_MARGIN)

    descs = [timer_job(1, 0x7E00)] + [timer_job(2, 0x7E01 + k, first=2 * k, last=k == 2)
                                      for k in range(3)]
    beat_error(case, DEC_BASE + 64 * 1, 1)
    case.submit(descs, 300, ready=[None, window, window, window])

    beat_error(case, topcase.ENC_BASE, 0)
    items = [plain(case, 0, 40, 216, 3, 0xEA00, rnti=UE_RNTI),
             (case.enc_desc(0, 40, 216, 3, FAR_START, 0xEA01, UE_RNTI), None, True),
             (case.enc_desc(1, 32, 864, 3, FAR_START, 0xEA02), None, True),
             plain(case, 2, 19, 300, 3, 0xEA03)]
    case.submit_encode(items, 320, ready=window)
    for desc, beat in ((items[1][0], 0), (items[2][0], 1)):
        line = case.fw.index(f"J r {desc.payload_address:x} {topcase.SLVERR}")
        case.fw[line] = f"J b {desc.payload_address:x} {beat} {topcase.SLVERR}"

    halted = STATUS_DEC_HALTED | STATUS_ENC_HALTED
    case.poll(REG_STATUS, halted, halted)
    case.expect_reg(REG_DEC_CONS, 1)
    case.expect_reg(REG_ENC_CONS, 0)
    case.expect_reg(REG_ERROR, errors, errors)
    case.write(REG_ERROR, errors)
    case.expect_reg(REG_ERROR, 0, errors)
    case.expect_reg(REG_STATUS, halted, halted)
    case.wait(resume)
    case.write(REG_CTRL, CTRL_CPL_EN)
    case.expect_reg(REG_STATUS, 0, halted)
    case.write(REG_CTRL, CTRL_ALL)
    case.consume(4)
    case.consume_encode(4)
    case.finish_encode()
    case.finish()
    case.solve()
    assert [r.record.status for r in case.enc_phases[0].results] == [job.DONE, job.BUS_ERROR,
                                                                   job.BUS_ERROR, job.DONE]
    return case


def ring_races(name="top_ring_races_ue", seed=141):
    """Register writes on the cycle of the block's own update of the same state, with each
    descriptor read held so that its beats are accepted on X to X + 3 and the block acts on
    it on X + 5. A doorbell to a full four-entry ring on X + 5, where the consumer index
    advances, is checked against the old index and refused DOORBELL, and one on X + 6 is
    legal. A CTRL write clearing DEC_EN on the X + 5 of a failed read leaves DEC_HALTED set,
    so firmware clears the enable once more, and one on X + 6 clears it. A doorbell on the
    X + 5 of a failed read takes effect, and the ring halts with the new producer index.
    A completion consumer write that consumes a record, performed on the cycle after the
    handshake of that record's write response, where the producer index advances past it,
    is checked against the old producer index and refused DOORBELL, and one a cycle later
    lands."""
    errors = ERROR_DEC_FETCH | ERROR_DOORBELL
    case = TopCase(name, seed, allowed_errors=errors)
    one_occasion(case, timer_job(1, 0, first=2), present=100, dec_size_log=2)
    acted = topcase.DESC_BEATS - 1 + 2
    size_log = 2
    ticks = (8000, 18000, 30000, 40000, 50000)
    for slot, cycle in enumerate(ticks):
        case.tick(cycle, slot + 1)

    def round_jobs(slot, count, tag, last=False):
        return [timer_job(slot, tag + k, first=2 * (k % 4), last=last and k == count - 1)
                for k in range(count)]

    # doorbell on the cycle the consumer index of a full ring advances
    hold = 3000
    case.submit(round_jobs(1, 4, 0x7E10), 2000, holds={0: hold})
    producer, consumer = case.producer, 0
    assert job.ring_count(producer, consumer) == 1 << size_log
    assert not job.doorbell_legal(producer + 1, producer, consumer, size_log)
    case.write_on(hold + acted, REG_DEC_PROD, producer + 1)
    case.expect_reg(REG_DEC_PROD, producer)
    case.expect_reg(REG_ERROR, ERROR_DOORBELL, ERROR_DOORBELL)
    case.write(REG_ERROR, ERROR_DOORBELL)

    # and on the cycle after it
    hold = 13000
    case.submit(round_jobs(2, 4, 0x7E20), 12000, holds={0: hold})
    consumer = case.producer - 4
    assert job.doorbell_legal(case.producer + 1, case.producer, consumer + 1, size_log)
    # the slot is written on the cycle the consumer index passes it: a wait for cycle t
    # returns on t + 1
    case.wait(hold + acted - 1)
    put_descriptor(case, timer_job(2, 0x7E24, first=2), (hold, hold + topcase.READY_MARGIN))
    case.write_on(hold + acted + 1, REG_DEC_PROD, case.producer)
    case.wait(hold + 200)
    case.expect_reg(REG_DEC_PROD, case.producer)
    case.expect_reg(REG_DEC_CONS, case.producer)

    # CTRL clearing the enable on the cycle a failed read halts the ring, and the cycle after
    for number, (offset, base) in enumerate(((0, 22000), (1, 32000))):
        hold = base + 1000
        address = DEC_BASE + 64 * (case.producer % (1 << size_log))
        read_error(case, address)
        window = (hold, hold + topcase.READY_MARGIN)
        case.submit(round_jobs(3 + number, 1, 0x7E30 + 16 * number), base, ready=window,
                    holds={0: hold})
        case.write_on(hold + acted + offset, REG_CTRL, CTRL_CPL_EN)
        case.wait(hold + 100)
        case.expect_reg(REG_STATUS, STATUS_DEC_HALTED if offset == 0 else 0, STATUS_DEC_HALTED)
        case.expect_reg(REG_ERROR, ERROR_DEC_FETCH, ERROR_DEC_FETCH)
        case.expect_reg(REG_DEC_CONS, case.producer - 1)
        case.write(REG_ERROR, ERROR_DEC_FETCH)
        case.write(REG_CTRL, CTRL_CPL_EN)
        case.expect_reg(REG_STATUS, 0, STATUS_DEC_HALTED)
        case.write(REG_CTRL, CTRL_CPL_EN | CTRL_DEC_EN)

    # doorbell on the cycle a failed read halts the ring
    hold = 43000
    address = DEC_BASE + 64 * (case.producer % (1 << size_log))
    read_error(case, address)
    window = (hold, hold + topcase.READY_MARGIN)
    case.submit(round_jobs(5, 1, 0x7E50), 42000, ready=window, holds={0: hold})
    failed = case.producer - 1
    put_descriptor(case, timer_job(5, 0x7E51, first=2, last=True), window)
    case.write_on(hold + acted, REG_DEC_PROD, case.producer)
    case.wait(hold + 100)
    case.expect_reg(REG_STATUS, STATUS_DEC_HALTED, STATUS_DEC_HALTED)
    case.expect_reg(REG_DEC_PROD, case.producer)
    case.expect_reg(REG_DEC_CONS, failed)
    case.write(REG_ERROR, ERROR_DEC_FETCH)
    case.write(REG_CTRL, CTRL_CPL_EN)
    case.write(REG_CTRL, CTRL_CPL_EN | CTRL_DEC_EN)
    case.consume(13)

    # a completion consumer write on the cycle the producer index advances past a record,
    # the cycle after the handshake of its write response held to cycle c, and the cycle after
    record_advance = 1
    for number, (offset, legal) in enumerate(((0, False), (1, True))):
        tick = 56000 + 6000 * number
        case.tick(tick, 6 + number)
        raced = timer_job(6 + number, 0x7E70 + number, first=2 * number)
        descs = [raced]
        if legal:
            # the write consumes the raced record, so a record behind it raises the interrupt
            # on which firmware reads both
            case.tick(tick + 3000, 8)
            descs.append(timer_job(8, 0x7E72, first=4))
        case.submit(descs, tick - 3000)
        case.solve()
        index = [r.desc.tag for r in case.records(0)].index(raced.tag)
        answer = case.records(0)[index].decision.produced + 400
        case.fw.append(f"J a {CPL_BASE + 64 * index:x} {answer}")
        assert job.completion_consumer_legal(index + 1, index + 1, index)
        assert not job.completion_consumer_legal(index + 1, index, index)
        case.write_on(answer + record_advance + offset, topcase.REG_CPL_CONS, index + 1)
        case.expect_reg(topcase.REG_CPL_CONS, index + 1 if legal else index)
        case.expect_reg(REG_ERROR, 0 if legal else ERROR_DOORBELL, ERROR_DOORBELL)
        case.write(REG_ERROR, ERROR_DOORBELL)
        case.consume(len(case.records(0)))
    case.finish()
    case.solve()
    assert len(case.records(0)) == 16
    assert all(r.status in (job.FOUND, job.NOT_FOUND, job.INPUT_MISSING)
               for r in case.records(0))
    return case


def error_w1c_race(name="top_error_w1c_race_ue", seed=142):
    """W1C writes of ERROR on the cycles around a new error of the same bit. Three occasions
    one beat longer than a buffer each have the beat that does not fit accepted on h, and
    LLR_OVERFLOW is set on h + 2. Three record writes are answered DECERR with their
    responses held to a cycle c, and RECORD_WRITE is set on c + 1. A W1C write of the bit
    performed on the cycle it is set loses to the new error and the bit stays set, one on
    the cycle before clears the old error before the new one sets it again, and one on the
    cycle after clears it."""
    errors = ERROR_LLR_OVERFLOW | ERROR_RECORD_WRITE
    case = TopCase(name, seed, allowed_errors=errors)
    case.program()
    case.pin_stream()
    beats = job.OCC_BUFFER_LLRS // job.LLRS_PER_BEAT + 1
    rounds = ((0, True), (-1, True), (1, False))
    releases = []
    for number in range(len(rounds)):
        present = 2000 + 4000 * number
        case.occasion(number + 1, [0] * (beats * job.LLRS_PER_BEAT), present=present)
        releases.append((present + beats + 300 + WRITE_CYCLE_DELAY, number + 1))
    fates, _ = job.simulate_occasions(case.phase.occasions, [], [], releases, 1.0, 0)
    overflow_set = 2
    for number, (offset, stays) in enumerate(rounds):
        overflow = fates[number].last_beat
        case.write_on(overflow + overflow_set + offset, REG_ERROR, ERROR_LLR_OVERFLOW)
        case.expect_reg(REG_ERROR, ERROR_LLR_OVERFLOW if stays else 0, ERROR_LLR_OVERFLOW)
        case.release(releases[number][0] - WRITE_CYCLE_DELAY, number + 1)
    case.poll(REG_OCC_STATUS, 0)
    case.write(REG_ERROR, ERROR_LLR_OVERFLOW)

    # record writes answered DECERR on a held cycle
    probe = timer_job(1, 0, first=2)
    llrs = case.noise(8 * 108)
    case.transmit(llrs, probe, rnti=UE_RNTI, es_n0_db=4.0)
    case.occasion(4, llrs, present=14000)
    descs = []
    for number in range(len(rounds)):
        desc = timer_job(1 + number, 0x7E60 + number, first=2 * number, last=number == 2)
        desc.occasion = 4
        case.tick(20000 + 6000 * number, 1 + number)
        descs.append(desc)
    case.submit(descs, 15000)
    case.solve()
    produced = [r.decision.produced for r in case.records(0)]
    record_set = 1
    for number, (offset, stays) in enumerate(rounds):
        address = CPL_BASE + 64 * number
        answer = produced[number] + 400
        case.fw.append(f"J w {address:x} {DECERR}")
        case.fw.append(f"J a {address:x} {answer}")
    for number, (offset, stays) in enumerate(rounds):
        answer = produced[number] + 400
        case.write_on(answer + record_set + offset, REG_ERROR, ERROR_RECORD_WRITE)
        case.expect_reg(REG_ERROR, ERROR_RECORD_WRITE if stays else 0, ERROR_RECORD_WRITE)
    case.write(REG_ERROR, ERROR_RECORD_WRITE)
    case.consume(3)
    case.finish()
    case.solve()
    assert all(f.bad and f.stored for f in fates)
    assert [f.last_beat for f in fates] == [2000 + 4000 * n + beats - 1 for n in range(3)]
    assert sorted(r.status for r in case.records(0)) == [job.FOUND, job.NOT_FOUND, job.NOT_FOUND]
    return case


FAR_PAYLOAD = 0x0040_0000


def ring_index_wrap(name="top_ring_index_wrap_ue", seed=143):
    """Indices written while the rings are disabled and idle take any value, so the decode,
    encode and completion rings start two to five entries short of 2^16 and their indices
    wrap. A doorbell past the decode ring's size across the wrap is refused DOORBELL, the
    legal ones fill it, records land at slot P mod 2^S of an eight-entry completion ring
    from index 0xFFFB, and a consumer write past the producer across the wrap is refused.
    CPL_FREE reads zero while the ring is disabled and the free slots once it is enabled.
    The rings then run at the smallest and largest sizes: one-entry decode and completion
    rings, so one job at a time is in flight, and an encode ring of 2^15 entries whose index
    wraps from its last slot to slot 0."""
    case = EncodeTopCase(name, seed, encode=1, allowed_errors=ERROR_DOORBELL)
    probe = timer_job(1, 0, first=2)
    llrs = case.noise(8 * 108)
    case.transmit(llrs, probe, rnti=UE_RNTI, es_n0_db=4.0)
    case.occasion(1, llrs, present=100)
    dec_log, enc_log, cpl_log = 2, 2, 3
    case.program(dec_size_log=dec_log, cpl_size_log=cpl_log)
    case.program_encode(enc_size_log=enc_log)
    case.tick(6000, 1)
    case.tick(7000, 2)

    start = {topcase.REG_DEC_PROD: 0xFFFE, topcase.REG_ENC_PROD: 0xFFFD,
             topcase.REG_CPL_PROD: 0xFFFB}
    case.write(REG_CTRL, 0)
    for producer, value in start.items():
        case.write(producer, value)
        case.write(producer + 4, value)
        case.expect_reg(producer, value)
        case.expect_reg(producer + 4, value)
    case.expect_reg(REG_CPL_FREE, 0)
    case.write(REG_CTRL, CTRL_CPL_EN)
    case.expect_reg(REG_CPL_FREE, 1 << cpl_log)
    case.write(REG_CTRL, CTRL_ALL)
    case.producer = start[topcase.REG_DEC_PROD]
    case.enc_producer = start[topcase.REG_ENC_PROD]

    over = (case.producer + (1 << dec_log) + 1) % (1 << 16)
    assert not job.doorbell_legal(over, case.producer, case.producer, dec_log)
    case.write(REG_DEC_PROD, over)
    case.expect_reg(REG_DEC_PROD, case.producer)
    case.expect_reg(REG_ERROR, ERROR_DOORBELL, ERROR_DOORBELL)
    case.write(REG_ERROR, ERROR_DOORBELL)

    descs = [timer_job(1, 0x7F00 + k, first=2 * k, last=k == 3) for k in range(4)]
    case.submit(descs, 2000)
    assert case.producer == 2
    items = [plain(case, 0, 40, 216, 2, 0xEB00, rnti=UE_RNTI),
             plain(case, 1, 32, 864, 2, 0xEB01),
             plain(case, 2, 19, 300, 2, 0xEB02)]
    case.submit_encode(items, 2100)
    assert case.enc_producer == 0
    case.poll(REG_DEC_CONS, case.producer)
    case.poll(topcase.REG_ENC_CONS, 0)
    case.consume(4)
    case.consume_encode(3)
    produced = (start[topcase.REG_CPL_PROD] + 7) % (1 << 16)
    case.expect_reg(REG_CPL_PROD, produced)
    case.expect_reg(topcase.REG_CPL_CONS, produced)
    case.expect_reg(REG_CPL_FREE, 1 << cpl_log)
    assert not job.completion_consumer_legal(produced + 1, produced, produced)
    case.write(topcase.REG_CPL_CONS, produced + 1)
    case.expect_reg(topcase.REG_CPL_CONS, produced)
    case.expect_reg(REG_ERROR, ERROR_DOORBELL, ERROR_DOORBELL)
    case.write(REG_ERROR, ERROR_DOORBELL)

    # the smallest and largest sizes: one-entry decode and completion rings, and an encode
    # ring of 2^15 entries whose index wraps from slot 2^15 - 1 to slot 0
    dec_log, enc_log, cpl_log = 0, 15, 0
    case.write(REG_CTRL, 0)
    case.poll(REG_STATUS, 0, 0x1C)
    case.write(topcase.REG_DEC_SIZE, dec_log)
    case.write(topcase.REG_ENC_SIZE, enc_log)
    case.write(REG_CPL_SIZE, cpl_log)
    start = {topcase.REG_DEC_PROD: 0x1234, topcase.REG_ENC_PROD: 0xFFFF,
             topcase.REG_CPL_PROD: 0x8000}
    for producer, value in start.items():
        case.write(producer, value)
        case.write(producer + 4, value)
    case.write(REG_CTRL, CTRL_CPL_EN)
    case.expect_reg(REG_CPL_FREE, 1 << cpl_log)
    case.write(REG_CTRL, CTRL_ALL)
    case.dec_size_log, case.enc_size_log = dec_log, enc_log
    case.producer = start[topcase.REG_DEC_PROD]
    case.enc_producer = start[topcase.REG_ENC_PROD]
    assert not job.doorbell_legal(case.producer + 2, case.producer, case.producer, dec_log)
    case.write(REG_DEC_PROD, case.producer + 2)
    case.expect_reg(REG_DEC_PROD, case.producer)
    case.expect_reg(REG_ERROR, ERROR_DOORBELL, ERROR_DOORBELL)
    case.write(REG_ERROR, ERROR_DOORBELL)

    # one job in flight at a time, each waiting for the record ahead to be consumed
    base = 12000
    llrs = case.noise(8 * 108)
    second = timer_job(3, 0, first=4)
    case.transmit(llrs, second, rnti=UE_RNTI, es_n0_db=4.0)
    second.occasion = 2
    case.occasion(2, llrs, present=base)
    # slots 3, 5 and 6 for the decode jobs and 4 for the encode jobs, in strobe order
    for number, slot in enumerate((3, 5, 6)):
        tick = base + 4000 + 8000 * number
        desc = timer_job(slot, 0x7F10 + number, first=2 * number, last=number == 2)
        desc.occasion = 2
        case.tick(tick, slot)
        case.submit([desc], tick - 3000, ready=(tick - 3000, tick - 1000))
        case.consume(5 + number)
        if number == 0:
            # payloads above the 2 MB of the large encode ring
            items = [plain(case, 0, 40, 216, 4, 0xEB10, rnti=UE_RNTI, address=FAR_PAYLOAD),
                     plain(case, 2, 19, 300, 4, 0xEB11, address=FAR_PAYLOAD + 64)]
            case.tick(tick + 2000, 4)
            case.submit_encode(items, tick + 1500, ready=(tick + 1500, tick + 6000))
            case.consume_encode(5)
            case.poll(topcase.REG_ENC_CONS, 0x0001)
    assert case.producer == 0x1237 and case.enc_producer == 0x0001
    case.expect_reg(REG_CPL_PROD, 0x8005)
    case.expect_reg(REG_CPL_FREE, 1 << cpl_log)
    case.finish_encode()
    case.finish()
    case.solve()
    return case


def stray_responses(name="top_stray_responses_ue", seed=144):
    """Read beats and write responses with no transaction outstanding are accepted and
    ignored: an OKAY and a SLVERR read beat and a SLVERR and an OKAY write response between
    jobs, and, after a reset that hits a record write between its W beats, a SLVERR read beat
    and a DECERR write response presented on the last cycle of the reset, as a memory that
    was not reset would answer the abandoned transactions. ERROR, CREDITS, the producer
    indices and STATUS keep their values, and the jobs after them run normally. Read and
    write response IDs are random, and register addresses with bits [1:0] set reach their
    registers."""
    case = EncodeTopCase(name, seed, encode=1, response_ids=1, reset_in_write=1,
                         awready_percent=60, wready_percent=40, bvalid_percent=50)
    case.program()
    case.program_encode()
    for phase in (0, 1):
        if phase == 1:
            # a batch whose records are being written when the reset comes
            batch = [timer_job(3, 0x7FC0 + k, first=2 * (k % 4)) for k in range(8)]
            case.submit(batch, 14000)
            case.tick(18000, 3)
            case.reset(4, window=(18000, 40000))
            case.payload_slot = 8
            case.fw.append(f"O r {topcase.SLVERR} 100")
            case.fw.append(f"O b {DECERR} 100")
            case.expect_reg(REG_ERROR, 0)
            case.expect_reg(REG_CREDITS, CREDITS_RESET)
            case.program()
            case.program_encode()
        probe = timer_job(1, 0, first=2)
        llrs = case.noise(8 * 108)
        case.transmit(llrs, probe, rnti=UE_RNTI, es_n0_db=4.0)
        case.occasion(1, llrs, present=100)
        case.tick(4000, 1)
        case.tick(10000, 2)
        tag = 0x7F80 + 16 * phase
        case.submit([timer_job(1, tag)], 300)
        case.submit_encode([plain(case, 0, 40, 216, 1, 0xEC00 + 16 * phase, rnti=UE_RNTI)], 320)
        case.consume(1)
        case.consume_encode(1)
        case.wait(6000)
        for kind, resp in (("r", 0), ("r", topcase.SLVERR), ("b", topcase.SLVERR), ("b", 0)):
            case.fw.append(f"O {kind} {resp} 100")
        case.expect_reg(REG_ERROR, 0)
        case.expect_reg(REG_CREDITS, CREDITS_RESET)
        case.expect_reg(REG_CPL_PROD, 2)
        case.expect_reg(REG_STATUS, 0, 0x1F)
        case.submit([timer_job(2, tag + 1, first=2, last=True)], 6200)
        case.submit_encode([plain(case, 1, 32, 864, 2, 0xEC01 + 16 * phase)], 6300)
        case.consume(2)
        case.consume_encode(2)
        case.expect_reg(REG_CPL_PROD, 4)
        case.expect_reg(REG_CREDITS, CREDITS_RESET)
    for offset in (1, 2, 3):
        case.fw.append(f"A {REG_ID + offset:03x} {ID_VALUE:x} ffffffff 0")
    case.write(topcase.REG_IRQ_COUNT + 1, 3)
    case.expect_reg(topcase.REG_IRQ_COUNT + 3, 3)
    case.finish_encode()
    case.finish()
    case.solve()
    return case


def occ_seq_wrap(name="top_occ_seq_wrap_ue", seed=145):
    """Occasion sequence numbers compared in serial order across the wrap of 2^16. A job's
    decision moves the watermark to 0xFFFE, and occasion 0x0001 above it is stored, decoded
    and moves the watermark across the wrap, while 0xFFFD and 0xFFFF are dropped. A release of
    0xFFF0, behind the watermark, leaves it. At a distance of exactly 2^15 neither number is
    at or below the other, so occasion 0x8001 is stored and a release of 0x8001 moves the
    watermark there and frees its buffer, while 0x8002, 2^15 - 1 behind, is dropped. Then an
    OCC_RELEASE write on the d_k + D_ADM of a decision that moves the watermark leaves the
    later of the two values, once the decision's and once the write's, and the job whose
    occasion the write covers keeps it."""
    case = TopCase(name, seed)
    case.program()
    decoded = ((0xFFFE, 4000), (0x0001, 10000), (0x8010, 22000), (0x8020, 26000))
    jobs = {}
    for number, (seq, tick) in enumerate(decoded):
        jobs[seq] = dci(40, 1, 2, 8, start=number + 1, budget=BIG_BUDGET, occasion=seq,
                        tag=0x7FA0 + number, last=True)
        case.tick(tick, number + 1)
    stream = ((0xFFFE, 100), (0xFFFD, 6000), (0x0001, 6500), (0xFFFF, 13000), (0x8001, 15000),
              (0x8002, 16000), (0x8010, 18000), (0x8020, 23000))
    for seq, present in stream:
        if seq in jobs:
            llrs = case.noise(8 * 108)
            case.transmit(llrs, jobs[seq], rnti=UE_RNTI, es_n0_db=4.0)
        else:
            llrs = case.noise(job.LLRS_PER_BEAT)
        case.occasion(seq, llrs, present=present)
    case.submit([jobs[0xFFFE], jobs[0x0001]], 300)
    case.release(14000, 0xFFF0)
    case.wait(14100)
    case.expect_reg(REG_OCC_WATERMARK, 0x80000001)
    case.wait(16500)
    case.expect_reg(REG_OCC_STATUS, OCC_STATUS_HELD | OCC_STATUS_COMPLETE, 0x77)
    case.expect_reg(REG_OCC_SEQ, 0x8001, 0xFFFF)
    case.release(17000, 0x8001)
    case.wait(17100)
    case.expect_reg(REG_OCC_WATERMARK, 0x80008001)
    case.expect_reg(REG_OCC_STATUS, 0, 0x77)

    # a release written on the cycle a decision moves the watermark
    case.submit([jobs[0x8010], jobs[0x8020]], 18500)
    case.solve()
    moves = {r.desc.occasion: r.decision.decision + job.D_ADM for r in case.records(0)}
    mark = 0x8001
    for seq, written in ((0x8010, 0x800C), (0x8020, 0x8030)):
        case.write_on(moves[seq], topcase.REG_OCC_RELEASE, written)
        for value in (seq, written):
            if not job.seq_at_or_below(value, mark):
                mark = value
        case.wait(moves[seq] + 100)
        case.expect_reg(REG_OCC_WATERMARK, 0x80000000 | mark)
    assert mark == 0x8030
    case.consume(4)
    case.solve()
    fates = fates_by_seq(case)
    assert [fates[q].stored for q in (0xFFFE, 0x0001, 0xFFFD, 0xFFFF, 0x8001, 0x8002)] == \
        [True, True, False, False, True, False]
    assert fates[0x8001].released is not None and fates[0x8001].released > 17000
    assert fates[0x0001].released < 14000
    case.expect_reg(REG_OCC_DROPS, job.occasion_drops(case.phases[0].fates))
    case.finish()
    assert [r.status for r in case.records(0)] == [job.FOUND] * 4
    return case


PROBE_CASES = [fetch_beat_errors, ring_races, error_w1c_race, ring_index_wrap, stray_responses,
               occ_seq_wrap]
CASES += PROBE_CASES


# a descriptor read of a halted ring falling due on the cycle its read error takes effect

HALT_JOBS = 10
HALT_RESUME = 5000
HALT_TICK = 9000


def fetch_halt_due(name, seed, build, ring, slot, latency):
    """Ten descriptors of one ring behind one doorbell, every read answered latency cycles
    after its address handshake, and the read of slot answered SLVERR on its second beat. The
    error takes effect on h + 2, h the handshake of that read's last beat, and slot and
    latency put the earliest cycle that the spacing of descriptor reads allows for the ring's
    next read on h + 2 as well. The bench fails any read of the ring issued from h + 2 until
    the restart, and cfg.txt requires the one halt, at that boundary. Firmware finds the
    HALTED and FETCH bits and the consumer index on the failed descriptor, restarts the ring,
    and every job runs once on a tick after the restart."""
    decode = ring == "dec"
    error = ERROR_DEC_FETCH if decode else ERROR_ENC_FETCH
    halted = STATUS_DEC_HALTED if decode else STATUS_ENC_HALTED
    enable = CTRL_DEC_EN if decode else topcase.CTRL_ENC_EN
    case = EncodeTopCase(name, seed, build, encode=1, allowed_errors=error,
                         read_latency_min=latency, read_latency_max=latency,
                         fetch_halts_dec=int(decode), fetch_halts_enc=int(not decode),
                         fetch_halts_due=1)
    case.program(dec_size_log=4)
    case.program_encode(enc_size_log=4)
    case.tick(HALT_TICK, 2)
    resume = (HALT_RESUME, HALT_RESUME + topcase.READY_MARGIN)
    if decode:
        if build.uplink:
            descs = [uci(12, 100, 2, BIG_BUDGET, 1, 0x7D00 + k, offset=100 * k,
                         last=k == HALT_JOBS - 1) for k in range(HALT_JOBS)]
            llrs = case.noise(100 * HALT_JOBS)
            case.transmit(llrs, descs[0], es_n0_db=4.0)
        else:
            descs = [timer_job(2, 0x7D00 + k, first=2 * (k % 4), last=k == HALT_JOBS - 1)
                     for k in range(HALT_JOBS)]
            llrs = case.noise(8 * 108)
            case.transmit(llrs, timer_job(2, 0, first=2), rnti=UE_RNTI, es_n0_db=4.0)
        case.occasion(1, llrs, present=100)
        beat_error(case, DEC_BASE + 64 * slot, 1)
        case.submit(descs, 300, ready=[None if k < slot else resume for k in range(HALT_JOBS)])
    else:
        items = [plain(case, 0, 20, 100, 2, 0xED00 + k, rnti=UE_RNTI) for k in range(HALT_JOBS)]
        beat_error(case, topcase.ENC_BASE + 64 * slot, 1)
        case.submit_encode(items, 300, ready=(300, resume[1]))
    case.poll(REG_STATUS, halted, halted)
    case.expect_reg(REG_DEC_CONS if decode else REG_ENC_CONS, slot)
    case.expect_reg(REG_ERROR, error, error)
    case.write(REG_ERROR, error)
    case.wait(HALT_RESUME)
    case.write(REG_CTRL, CTRL_ALL & ~enable)
    case.expect_reg(REG_STATUS, 0, halted)
    case.write(REG_CTRL, CTRL_ALL)
    if decode:
        case.consume(HALT_JOBS)
    else:
        case.consume_encode(HALT_JOBS)
        case.finish_encode()
    case.finish()
    return case


# Descriptor reads go out three cycles apart while arready stays high, so a two-beat encode
# read puts its ring's next read on h + 2 at latencies 2, 5 and 8 from slots 2 to 5. Four-beat
# decode reads queue behind one another on the read data channel, so there the latencies that
# do so hang on the slot (3, 6 and 9 from slot 3, 2 and 5 from slot 4). Each case takes the
# longest such latency of its slot, so that the most later reads of the ring are in flight
# and discarded, and fetch_halts_due has the bench confirm the boundary from the ports.
def fetch_halt_due_enc_ue():
    return fetch_halt_due("top_fetch_halt_due_enc_ue", 150, job.UE_BUILD, "enc", 5, 8)


def fetch_halt_due_dec_ue():
    return fetch_halt_due("top_fetch_halt_due_dec_ue", 151, job.UE_BUILD, "dec", 3, 9)


def fetch_halt_due_dec_gnb():
    return fetch_halt_due("top_fetch_halt_due_dec_gnb", 152, GNB, "dec", 4, 5)


CASES += [fetch_halt_due_enc_ue, fetch_halt_due_dec_ue]
GNB_CASES += [fetch_halt_due_dec_gnb]

def status_summary(phases, enc_phases=()):
    """Count of each record status over a case's decode and encode phases, for the log."""
    statuses = {}
    for phase in phases:
        for result in phase.results:
            name = job.STATUS_NAMES[result.status]
            statuses[name] = statuses.get(name, 0) + 1
    for phase in enc_phases:
        for result in phase.results:
            name = "enc " + job.STATUS_NAMES[result.record.status]
            statuses[name] = statuses.get(name, 0) + 1
    return ", ".join(f"{k} {v}" for k, v in sorted(statuses.items()))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="dv/tests/cases")
    parser.add_argument("names", nargs="*", help="case names (default: all)")
    args = parser.parse_args()
    failed = 0
    for build in CASES + GNB_CASES + LATE_CASES:
        if args.names and "top_" + build.__name__ not in args.names and build.__name__ not in args.names:
            continue
        case = build()
        try:
            case.solve()
        except ValueError as error:
            print(f"{case.name}: {error}", file=sys.stderr)
            failed += 1
            continue
        directory = case.write_files(args.out)
        print(f"{directory}: " + status_summary(case.phases))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

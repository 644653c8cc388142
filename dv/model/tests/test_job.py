import pytest

from fslmodel import encoder
from fslmodel import nr
from fslmodel import job

# durations chosen so every cycle below can be added up by hand
TIMING = job.Timing(t_load=100, t_rr=50, t_core=450, t_out=50)
TICK = 1000


def plain(start, budget, tag=0):
    return job.DecodeDescriptor(mode=0, a=40, e=216, start=start, budget=budget, tag=tag,
                                rnti_count=1)


def taken(strobes):
    """Port strobes of the block's run, from (cycle, slot_time) on the cycles it takes them."""
    return [(cycle - job.STROBE_DELAY, slot) for cycle, slot in strobes]


def decide(descs, strobes, ready=0, cycle_bits=32, flagged=True, statuses=None, engines=2):
    jobs = []
    for k, desc in enumerate(descs):
        status = statuses[k] if statuses else None
        when = ready[k] if isinstance(ready, list) else ready
        jobs.append((desc, status, TIMING, when))
    timer = job.Timer(strobes)
    return job.decide_all(jobs, timer, engines, cycle_bits, flagged), \
        job.decide_all_true_time(jobs, timer, engines, cycle_bits)


def same(modular, true_time):
    keys = ("status", "decision", "tick", "engine", "load_start", "dec_start", "done", "produced",
            "credit_hold")
    return all(getattr(a, key) == getattr(b, key)
               for a, b in zip(modular, true_time) for key in keys)


# deadline at the exact boundary

def test_deadline_exactly_at_budget_is_admitted():
    decisions, reference = decide([plain(7, 604)], [(TICK, 7)])
    d = decisions[0]
    assert (d.status, d.decision, d.engine) == (None, 1000, 0)
    assert (d.load_start, d.load_end, d.dec_start, d.done) == (1004, 1104, 1104, 1604)
    assert d.produced == 1604
    assert same(decisions, reference)


def test_deadline_one_cycle_past_budget_is_refused():
    decisions, reference = decide([plain(7, 603)], [(TICK, 7)])
    d = decisions[0]
    assert (d.status, d.engine, d.done, d.produced) == (job.DEADLINE, 0, 1604, 1004)
    assert same(decisions, reference)


# a refusal followed by an admit on one tick

def test_refusal_then_admit_on_one_tick():
    decisions, reference = decide([plain(7, 603), plain(7, 604 + job.C_SCH)], [(TICK, 7)])
    first, second = decisions
    assert (first.status, first.decision, first.produced) == (job.DEADLINE, 1000, 1004)
    # the refusal leaves the free-times alone, and the load starts from d_1, not the tick
    assert (second.status, second.decision, second.engine) == (None, 1032, 0)
    assert (second.load_start, second.done) == (1036, 1636)
    assert same(decisions, reference)


def test_admit_after_refusal_counts_from_its_own_decision():
    decisions, _ = decide([plain(7, 603), plain(7, 603 + job.C_SCH)], [(TICK, 7)])
    assert [d.status for d in decisions] == [job.DEADLINE, job.DEADLINE]
    assert decisions[1].done == 1636


# 64 candidates on one tick

def test_sixty_four_candidates_on_one_tick():
    budget = 8000
    decisions, reference = decide([plain(7, budget, tag=k) for k in range(64)], [(TICK, 7)])
    assert same(decisions, reference)
    for k, d in enumerate(decisions):
        assert d.decision == TICK + job.C_SCH * k
    # admitted jobs alternate engines, each engine bound by its previous decode
    for k in range(30):
        d = decisions[k]
        assert d.status is None
        assert d.engine == k % 2
        assert d.done == 1604 + 500 * (k // 2) + 50 * (k % 2)
        assert d.produced == d.done
    assert decisions[2].load_start == 1104 and decisions[3].load_start == 1154
    # from job 30 on the state is frozen, and every refusal sees the same best engine
    for k in range(30, 64):
        d = decisions[k]
        assert d.status == job.DEADLINE
        assert (d.engine, d.done, d.produced) == (0, 9104, TICK + job.C_SCH * k + 4)


# a job whose tick has passed

STROBES = [(1000, 10), (2000, 11), (3000, 12)]


def test_start_behind_latest_strobe_is_late():
    decisions, reference = decide([plain(10, 5000)], STROBES, ready=2500)
    d = decisions[0]
    assert (d.status, d.decision, d.produced, d.tick) == (job.LATE, 2500, 2504, None)
    assert same(decisions, reference)


def test_tick_passed_while_not_at_head_is_late():
    decisions, _ = decide([plain(11, 5000)], STROBES, ready=2500)
    d = decisions[0]
    assert (d.status, d.tick, d.decision) == (job.LATE, None, 2500)


def test_ready_before_tick_waits_for_strobe():
    decisions, _ = decide([plain(11, 5000)], STROBES, ready=1500)
    d = decisions[0]
    assert (d.status, d.tick, d.decision, d.load_start) == (None, 2000, 2000, 2004)


def test_skipped_start_time_is_late():
    decisions, _ = decide([plain(13, 5000)], [(1000, 12), (2000, 14)], ready=500)
    d = decisions[0]
    assert (d.status, d.decision, d.produced) == (job.LATE, 2000, 2004)


def test_job_behind_a_late_job_past_its_own_tick_is_late():
    # d_0 = 2500 puts r_1 at 2504, past s_1 = 2000, which the old rule admitted
    decisions, reference = decide([plain(10, 5000), plain(11, 5000)], STROBES, ready=2500)
    assert [d.status for d in decisions] == [job.LATE, job.LATE]
    assert (decisions[1].decision, decisions[1].produced) == (2504, 2508)
    assert same(decisions, reference)


# idle gaps around 2^(W-1)

@pytest.mark.parametrize("bits", [32, 16])
@pytest.mark.parametrize("offset", [-1, 0, 1])
def test_idle_gap_around_half_range(bits, offset):
    gap = (1 << (bits - 1)) + offset
    tick = 1604 + gap
    descs = [plain(1, 604), plain(2, 604)]
    decisions, reference = decide(descs, [(TICK, 1), (tick, 2)], cycle_bits=bits)
    assert same(decisions, reference)
    second = decisions[1]
    assert (second.status, second.decision, second.load_start, second.done) == \
        (None, tick, tick + 4, tick + 604)


@pytest.mark.parametrize("bits", [32, 16])
def test_idle_gap_breaks_unflagged_stamps(bits):
    # the check above can fail: plain serial stamps refuse the job after the gap
    tick = 1604 + (1 << (bits - 1)) + 1
    descs = [plain(1, 604), plain(2, 604)]
    decisions, _ = decide(descs, [(TICK, 1), (tick, 2)], cycle_bits=bits, flagged=False)
    assert decisions[1].status == job.DEADLINE


@pytest.mark.parametrize("bits", [32, 16])
def test_stale_decision_time_after_long_gap(bits):
    # job 0 fails its checks at cycle 100, leaving only the d_0 + C_ADM stamp
    tick = 104 + (1 << (bits - 1)) + 1
    descs = [plain(1, 604), plain(2, 604)]
    statuses = [job.BAD_DESCRIPTOR, None]
    decisions, reference = decide(descs, [(tick, 2)], ready=100, cycle_bits=bits,
                                  statuses=statuses)
    assert (decisions[0].status, decisions[0].decision) == (job.BAD_DESCRIPTOR, 100)
    assert (decisions[1].status, decisions[1].decision, decisions[1].done) == (None, tick, tick + 604)
    assert same(decisions, reference)


@pytest.mark.parametrize("bits", [32, 16])
def test_stale_schedule_after_long_gap(bits):
    # job 0 is refused DEADLINE on schedule at 1000, leaving only the s_0 + C_SCH stamp
    tick = 1000 + job.C_SCH + (1 << (bits - 1)) + 1
    descs = [plain(1, 0), plain(2, 604)]
    decisions, reference = decide(descs, [(TICK, 1), (tick, 2)], cycle_bits=bits)
    assert (decisions[0].status, decisions[0].decision) == (job.DEADLINE, 1000)
    assert (decisions[1].status, decisions[1].decision, decisions[1].done) == (None, tick, tick + 604)
    assert same(decisions, reference)
    stale, _ = decide(descs, [(TICK, 1), (tick, 2)], cycle_bits=bits, flagged=False)
    assert stale[1].decision != tick


# worked examples of the decision rule (interface specification, Decisions)

def test_rule_late_job_reserves_and_the_next_one_is_on_schedule():
    decisions, reference = decide([plain(7, 5000), plain(7, 5000)], [(1000, 7)],
                                  ready=[1010, 1013])
    assert [(d.status, d.decision, d.produced) for d in decisions] == \
        [(job.LATE, 1010, 1014), (None, 1032, 1654)]
    # job 0 holds engine 0 as if decided on s_0 = 1000, so job 1 goes to engine 1
    assert decisions[0].reserved == (1000, 0, 1004, 1104, 1604)
    assert (decisions[1].engine, decisions[1].load_start) == (1, 1054)
    assert same(decisions, reference)
    on_time, _ = decide([plain(7, 5000), plain(7, 5000)], [(1000, 7)], ready=[990, 1013])
    assert (on_time[1].engine, on_time[1].load_start, on_time[1].done) == (1, 1054, 1654)


def test_rule_two_jobs_of_a_passed_tick_are_late():
    decisions, reference = decide([plain(7, 5000), plain(7, 5000)], [(1000, 7)],
                                  ready=[1010, 1043])
    assert [(d.status, d.decision, d.produced) for d in decisions] == \
        [(job.LATE, 1010, 1014), (job.LATE, 1043, 1047)]
    assert [d.reserved for d in decisions] == \
        [(1000, 0, 1004, 1104, 1604), (1000, 1, 1054, 1154, 1654)]
    assert same(decisions, reference)


def test_rule_backlog_with_a_deadline_in_the_middle():
    descs = [plain(7, 5000), plain(7, 653), plain(7, 5000)]
    decisions, reference = decide(descs, [(2000, 7)], ready=[1990, 2003, 2007])
    first, refused, third = decisions
    assert (first.status, first.decision, first.engine, first.done) == (None, 2000, 0, 2604)
    assert (refused.status, refused.decision, refused.produced) == (job.DEADLINE, 2032, 2036)
    assert (refused.engine, refused.done) == (1, 2654)
    assert (third.status, third.decision, third.tick, third.engine) == (None, 2064, 2000, 1)
    assert third.load_start == 2068
    assert same(decisions, reference)


def test_rule_checks_failed_job_keeps_the_schedule():
    descs = [plain(7, 5000), plain(1007, 5000), plain(7, 5000)]
    statuses = [None, job.BAD_DESCRIPTOR, None]
    decisions, reference = decide(descs, [(3000, 7)], ready=[2990, 3003, 3007],
                                  statuses=statuses)
    assert [(d.status, d.decision) for d in decisions] == \
        [(None, 3000), (job.BAD_DESCRIPTOR, 3032), (None, 3064)]
    assert decisions[1].produced == 3036
    assert decisions[2].tick == 3000
    assert same(decisions, reference)


def test_rule_late_checks_failed_job_makes_the_next_one_late():
    # job 1 is 29 cycles past s_1 = 3032, one more than C_SCH - C_ADM
    descs = [plain(7, 5000), plain(1007, 5000), plain(7, 5000)]
    statuses = [None, job.BAD_DESCRIPTOR, None]
    decisions, reference = decide(descs, [(3000, 7)], ready=[2990, 3061, 3007],
                                  statuses=statuses)
    assert [(d.status, d.decision, d.produced) for d in decisions[1:]] == \
        [(job.BAD_DESCRIPTOR, 3061, 3065), (job.LATE, 3065, 3069)]
    assert decisions[2].scheduled == 3064
    assert decisions[2].reserved == (3000, 1, 3068, 3168, 3668)
    assert same(decisions, reference)


def test_rule_checks_failed_job_late_by_the_drain_bound():
    # 28 cycles late: the job behind it is ready on its own s_2 and admitted there
    descs = [plain(7, 5000), plain(1007, 5000), plain(7, 5000)]
    statuses = [None, job.BAD_DESCRIPTOR, None]
    decisions, reference = decide(descs, [(3000, 7)], ready=[2990, 3060, 3007],
                                  statuses=statuses)
    assert [(d.status, d.decision) for d in decisions[1:]] == \
        [(job.BAD_DESCRIPTOR, 3060), (None, 3064)]
    assert same(decisions, reference)


def test_rule_checks_failed_first_job_after_reset():
    descs = [plain(7, 5000), plain(8, 5000)]
    decisions, reference = decide(descs, [(510, 8)], ready=[500, 503],
                                  statuses=[job.BAD_DESCRIPTOR, None])
    assert [(d.status, d.decision, d.produced) for d in decisions] == \
        [(job.BAD_DESCRIPTOR, 500, 504), (None, 510, 1114)]
    assert same(decisions, reference)


def test_rule_late_job_then_on_time_job_of_a_close_tick():
    decisions, reference = decide([plain(7, 5000), plain(8, 5000)], [(4000, 7), (4005, 8)],
                                  ready=[4001, 4004])
    late, admitted = decisions
    assert (late.status, late.decision, late.produced) == (job.LATE, 4001, 4005)
    assert late.reserved == (4000, 0, 4004, 4104, 4604)
    assert (admitted.status, admitted.decision, admitted.tick) == (None, 4032, 4005)
    assert same(decisions, reference)


def test_rule_strobe_passing_during_a_backlog():
    descs = [plain(7, 5000), plain(7, 5000), plain(7, 5000), plain(8, 5000)]
    decisions, reference = decide(descs, [(5000, 7), (5050, 8)], ready=4990)
    assert [(d.status, d.decision) for d in decisions] == \
        [(None, 5000), (None, 5032), (job.LATE, 5064), (None, 5096)]
    assert (decisions[2].produced, decisions[2].reserved) == (5068, None)
    assert (decisions[3].tick, decisions[3].load_start) == (5050, 5104)
    assert same(decisions, reference)


@pytest.mark.parametrize("ready, decision", [(6010, 6100), (6150, 6150)])
def test_rule_start_never_strobed(ready, decision):
    decisions, reference = decide([plain(5, 5000)], [(6000, 4), (6100, 6)], ready=ready)
    d = decisions[0]
    assert (d.status, d.decision, d.produced) == (job.LATE, decision, decision + 4)
    assert same(decisions, reference)


@pytest.mark.parametrize("bits", [32, 16])
@pytest.mark.parametrize("offset", [-1, 0, 1])
def test_rule_idle_gap_after_a_scheduled_decision(bits, offset):
    tick = 100 + (1 << (bits - 1)) + offset
    descs = [plain(1, 604), plain(2, 604)]
    decisions, reference = decide(descs, [(100, 1), (tick, 2)], ready=[0, 200], cycle_bits=bits)
    assert (decisions[0].status, decisions[0].decision) == (None, 100)
    assert (decisions[1].status, decisions[1].decision, decisions[1].tick, decisions[1].done) == \
        (None, tick, tick, tick + 604)
    assert same(decisions, reference)


@pytest.mark.parametrize("bits", [32, 16])
def test_rule_head_one_cycle_after_the_strobe_is_late(bits):
    tick = 100 + (1 << (bits - 1)) + 1
    descs = [plain(1, 604), plain(2, 604)]
    decisions, reference = decide(descs, [(100, 1), (tick, 2)], ready=[0, tick + 1],
                                  cycle_bits=bits)
    assert (decisions[1].status, decisions[1].decision, decisions[1].produced) == \
        (job.LATE, tick + 1, tick + 5)
    assert same(decisions, reference)


# reservations of late jobs (interface specification, Late jobs)

def test_late_drain_of_a_job_100_cycles_late():
    # every job is ready early, so each one behind job 0 is decided C_ADM after it
    decisions, reference = decide([plain(7, 50000) for _ in range(6)], [(1000, 7)],
                                  ready=[1100] + [0] * 5)
    lateness = [d.decision - d.scheduled for d in decisions]
    assert lateness[:4] == [100, 72, 44, 16]
    assert [d.status for d in decisions] == [job.LATE] * 4 + [None] * 2
    assert decisions[4].decision == decisions[4].scheduled == 1000 + 4 * job.C_SCH
    on_time, _ = decide([plain(7, 50000) for _ in range(6)], [(1000, 7)], ready=0)
    assert [d.reserved[1:] for d in decisions[:4]] == \
        [(d.engine, d.load_start, d.dec_start, d.done) for d in on_time[:4]]
    assert [(d.engine, d.done) for d in decisions[4:]] == [(d.engine, d.done) for d in on_time[4:]]
    assert same(decisions, reference)


@pytest.mark.parametrize("late_by, late_jobs", [(56, 1), (57, 2)])
def test_late_drain_bound_is_exact(late_by, late_jobs):
    decisions, reference = decide([plain(7, 50000) for _ in range(4)], [(1000, 7)],
                                  ready=[1000 + late_by, 0, 0, 0])
    assert [d.late for d in decisions] == [True] * (late_jobs + 1) + [False] * (3 - late_jobs)
    assert same(decisions, reference)


def test_late_job_that_would_be_refused_deadline_reserves_nothing():
    descs = [plain(7, 603), plain(7, 5000)]
    decisions, reference = decide(descs, [(1000, 7)], ready=[1010, 0])
    assert (decisions[0].status, decisions[0].reserved) == (job.LATE, None)
    assert (decisions[1].engine, decisions[1].load_start) == (0, 1036)
    assert same(decisions, reference)


def test_late_reservation_wholly_in_the_past():
    # job 0 is decided after the done it would have had, so it sets no busy flag, and a
    # later job on schedule sees idle engines
    descs = [plain(7, 5000), plain(8, 5000)]
    decisions, reference = decide(descs, [(1000, 7), (3000, 8)], ready=[2500, 0])
    assert decisions[0].reserved == (1000, 0, 1004, 1104, 1604)
    assert (decisions[1].engine, decisions[1].load_start, decisions[1].done) == (0, 3004, 3604)
    assert same(decisions, reference)


def test_late_reservation_sees_the_past_reservation_of_a_job_ahead():
    # both are late, and job 1's s_1 = 1032 lies before job 0's reserved times
    decisions, reference = decide([plain(7, 5000), plain(7, 5000), plain(7, 5000)], [(1000, 7)],
                                  ready=[2500, 0, 0])
    assert [d.reserved for d in decisions[:3]] == \
        [(1000, 0, 1004, 1104, 1604), (1000, 1, 1054, 1154, 1654),
         (1000, 0, 1104, 1604, 2104)]
    assert same(decisions, reference)


@pytest.mark.parametrize("strobes, kept", [(2, True), (3, False)])
def test_late_job_after_the_kept_strobes(strobes, kept):
    timer = [(1000, 7)] + [(1100 + 100 * i, 20 + i) for i in range(strobes)]
    descs = [plain(7, 50000), plain(7, 50000)]
    decisions, reference = decide(descs, timer, ready=[1500, 0])
    first, second = decisions
    assert first.status == job.LATE and (first.reserved is not None) == kept
    assert first.strobes_lost == (not kept)
    # the next term is s_0 + C_SCH, or d_0 + C_SCH without the strobes
    assert second.scheduled == (1032 if kept else 1532)
    assert same(decisions, reference)


def test_late_job_whose_tick_is_too_old_reserves_nothing():
    bits = 16
    tick = 1000
    descs = [plain(7, 5000)]
    for r, reserved in ((tick + (1 << (bits - 2)), True), (tick + (1 << (bits - 2)) + 1, False)):
        decisions, reference = decide(descs, [(tick, 7)], ready=r, cycle_bits=bits)
        assert (decisions[0].reserved is not None) == reserved
        assert same(decisions, reference)


def test_late_job_whose_start_is_never_strobed_reserves_nothing():
    decisions, reference = decide([plain(5, 50000), plain(7, 50000)],
                                  [(6000, 4), (6100, 6), (7000, 7)], ready=[6150, 0])
    assert (decisions[0].status, decisions[0].scheduled, decisions[0].reserved) == \
        (job.LATE, 6100, None)
    assert (decisions[1].status, decisions[1].decision, decisions[1].load_start) == \
        (None, 7000, 7004)
    assert same(decisions, reference)


def test_term_more_than_a_quarter_range_old_counts_as_absent():
    bits = 16
    quarter = 1 << (bits - 2)
    descs = [plain(7, 5000), plain(8, 5000), plain(9, 5000)]
    strobes = [(1000, 7), (1010, 8), (1000 + job.C_SCH + quarter + 200, 9)]
    # job 1 comes more than 2^(W-2) after the term s_0 + C_SCH, so a_1 is the first strobe
    # of slot 8 since reset, and it is too old to reserve against; it leaves no term
    decisions, reference = decide(descs, strobes, ready=[0, 1000 + job.C_SCH + quarter + 1, 0],
                                  cycle_bits=bits)
    late = decisions[1]
    assert (late.status, late.scheduled, late.reserved) == (job.LATE, 1010, None)
    assert (decisions[2].status, decisions[2].scheduled) == (None, strobes[2][0])
    assert same(decisions, reference)


# decode result credits

def test_late_reservation_holds_its_credit_until_its_load_start():
    # one engine, all four late: the first two reservations have passed by their decisions
    decisions, reference = decide([plain(7, 5000) for _ in range(4)], [(1000, 7)], ready=1300,
                                  engines=1)
    assert [d.decision for d in decisions] == [1300, 1304, 1308, 1312]
    assert [d.reserved[2] for d in decisions] == [1004, 1104, 1604, 2104]
    assert [d.credit_hold for d in decisions] == [1304, 1308, 1604, 2104]
    # a credit comes back on the cycle after the handshake of the record's write response
    assert [job.credit_return(d, 20) for d in decisions] == [1325, 1329, 1604, 2104]
    assert [job.credit_return(d, 300) for d in decisions] == [1605, 1609, 1613, 2104]
    assert same(decisions, reference)


def test_read_waits_for_the_earliest_returned_credit():
    decisions, _ = decide([plain(7, 5000) for _ in range(4)], [(1000, 7)], ready=1300, engines=1)
    assert [job.credit_bound(decisions, k, 20, credits=2) for k in range(5)] == \
        [None, None, 1325, 1329, 1604]
    assert [job.credit_bound(decisions, k, 300, credits=2) for k in range(5)] == \
        [None, None, 1605, 1609, 1613]
    assert job.credit_bound(decisions, 3, 20) is None


def test_credit_without_reservation_comes_back_with_the_record():
    descs = [plain(7, 603), plain(7, 5000)]
    decisions, reference = decide(descs, [(1000, 7)], ready=[1010, 0])
    refused, admitted = decisions
    assert (refused.status, refused.reserved, refused.credit_hold) == (job.LATE, None, None)
    assert job.credit_return(refused, 10) == 1010 + job.D_ADM + 10 + job.RESPONSE_DELAY
    assert (admitted.status, admitted.done, admitted.credit_hold) == (None, 1636, None)
    assert job.credit_return(admitted, 10) == 1647
    assert same(decisions, reference)


# engine choice

def test_equal_done_picks_lower_engine():
    decisions, _ = decide([plain(7, 5000)], [(TICK, 7)])
    assert decisions[0].engine == 0


def test_single_engine_build():
    decisions, reference = decide([plain(7, 5000), plain(7, 5000)], [(TICK, 7)], engines=1)
    assert same(decisions, reference)
    assert (decisions[1].engine, decisions[1].load_start, decisions[1].done) == (0, 1104, 2104)


# descriptor and record formats

def test_descriptor_words():
    desc = job.DecodeDescriptor(mode=0, a=57, e=432, start=0x12345678, budget=72000, occasion=0xBEEF,
                                tag=0xA5A5, last_of_occasion=True, descramble=True, pdcch=True,
                                rnti_count=2, rntis=(0x1234, 0xFFFF, 0, 0), llr_offset=108,
                                first_cce=4, coreset_cces=16, al_log2=2, duration=1, c_init=0x7ABCDEF)
    words = desc.words()
    assert words[0] == 0xA5A51C01
    assert words[1] == 57 | (432 << 8)
    assert words[2:6] == [0x12345678, 72000, 0x2BEEF, 108]
    assert words[6] == 4 | (16 << 8) | (2 << 16) | (1 << 20)
    assert words[8] == 0x7ABCDEF
    assert words[9] == 0xFFFF1234 and words[10] == 0
    assert words[11:] == [0] * 5
    assert job.DecodeDescriptor.unpack(desc.pack()) == desc


def test_record_words():
    record = job.Record(status=job.FOUND, tag=0x1234, crc_ok=1, rnti_index=3, engine=1, metric=0xABC,
                        tick_slot=5, predicted=1604, observed=1604, done_slot=6,
                        payload=(1 << 191) | 0x81)
    words = record.words()
    assert words[0] == 0x12340000 | (1 << 8) | (3 << 6) | (1 << 5)
    assert words[1:8] == [0xABC, 5, 1604, 1604, 6, 0, 0]
    assert words[8] == 0x81 and words[13] == 0x80000000
    assert words[14:] == [0, 0]
    assert job.Record.unpack(record.pack()) == record


def test_ring_index_rules():
    assert job.doorbell_legal(4, 0, 0, 2)
    assert not job.doorbell_legal(5, 0, 0, 2)
    assert not job.doorbell_legal(0xFFFF, 2, 0, 4)
    assert job.doorbell_legal(1, 0xFFFE, 0xFFFD, 2)
    assert job.completion_consumer_legal(3, 3, 0)
    assert not job.completion_consumer_legal(4, 3, 0)


# PDCCH LLR order

@pytest.mark.parametrize("duration", [1, 2, 3])
def test_noninterleaved_order_matches_encoder(duration):
    desc = job.DecodeDescriptor(pdcch=True, first_cce=2, al_log2=2, duration=duration,
                                coreset_cces=12, llr_offset=36, e=432)
    regs = job.candidate_regs(desc)
    assert sorted(regs) == list(range(12, 36))
    expected = [36 + v for v in encoder.pdcch_llr_offsets(duration, range(2, 6))]
    assert job.candidate_llr_offsets(desc) == expected


def test_interleaved_order_by_hand():
    # 12 REGs, L = 2, R = 2, C = 3: f(0..5) = 0, 3, 1, 4, 2, 5
    desc = job.DecodeDescriptor(pdcch=True, first_cce=0, al_log2=0, duration=1, coreset_cces=2,
                                interleaved=True, bundle=0, il_size=0, shift=0, e=108)
    assert job.candidate_regs(desc) == [0, 1, 6, 7, 2, 3]
    offsets = job.candidate_llr_offsets(desc)
    assert offsets[:18] == list(range(18))
    assert offsets[18 * 3:18 * 4] == list(range(18 * 3, 18 * 4))
    assert offsets[18 * 4:18 * 5] == list(range(18 * 6, 18 * 7))
    desc.first_cce = 1
    desc.shift = 1
    # f(x) + 1: CCE 1 is bundles 5, 3, 0
    assert job.candidate_regs(desc) == [10, 11, 6, 7, 0, 1]


def test_descriptor_checks():
    good = job.DecodeDescriptor(mode=0, a=40, e=432, rnti_count=1, pdcch=True, first_cce=0,
                                al_log2=2, duration=1, coreset_cces=8)
    assert job.check_decode(good)[0] is None
    bad = [dict(opcode=2), dict(mode=3), dict(a=11), dict(rnti_count=0), dict(rnti_count=5),
           dict(e=431), dict(first_cce=5), dict(duration=0), dict(coreset_cces=0),
           dict(al_log2=5), dict(llr_offset=16384 - 8 * 108 + 1),
           dict(interleaved=True, bundle=1, il_size=0), dict(interleaved=True, bundle=0, il_size=3),
           dict(interleaved=True, bundle=0, il_size=1, shift=275)]
    for change in bad:
        desc = job.DecodeDescriptor(**{**good.__dict__, **change})
        assert job.check_decode(desc)[0] == job.BAD_DESCRIPTOR, change
    uci = job.DecodeDescriptor(mode=2, a=40, e=400)
    assert job.check_decode(uci)[0] == job.UNSUPPORTED
    assert job.check_decode(uci, job.GNB_BUILD)[0] is None
    plain_range = job.DecodeDescriptor(mode=1, a=32, e=864, llr_offset=16384 - 864)
    assert job.check_decode(plain_range)[0] is None
    plain_range.llr_offset += 1
    assert job.check_decode(plain_range)[0] == job.BAD_DESCRIPTOR


# occasion buffers

def occasion_case(seq_list, present, descs, strobes, ready=0, releases=()):
    occasions = [job.Occasion(q, [0] * 864, present=p) for q, p in zip(seq_list, present)]
    jobs = [job.JobInput(d, ready) for d in descs]
    return job.run(jobs, taken(strobes), occasions, releases=releases, decode=False)


def bch(start, occasion, last=True, tag=0):
    return job.DecodeDescriptor(mode=1, a=32, e=864, start=start, budget=100000, occasion=occasion,
                                last_of_occasion=last, tag=tag)


def test_late_occasion_kept_for_admitted_job():
    # occasion 3 waits behind two full buffers while its only job is decided
    descs = [bch(1, 1, tag=0), bch(1, 2, tag=1), bch(1, 3, tag=2)]
    results, fates = occasion_case([1, 2, 3], [0, 0, 0], descs, [(1000, 1)])
    assert [f.stored for f in fates] == [True, True, True]
    decisions = sorted((r.decision for r in results), key=lambda d: d.index)
    assert decisions[2].decision + 4 < fates[2].first_beat
    # occasion 1 is released on the cycle after job 0 has read it, and its buffer takes a
    # first beat from the next cycle
    assert fates[0].released == decisions[0].load_start + decisions[0].t_rr + 1
    assert fates[2].first_beat == fates[0].released + 1
    assert fates[2].last_beat < decisions[2].load_start
    assert [r.status for r in sorted(results, key=lambda r: r.index)] == [job.FOUND] * 3


def test_occasion_below_watermark_with_no_job_is_dropped():
    results, fates = occasion_case([5, 4], [0, 3000], [bch(1, 5)], [(1000, 1)])
    assert [f.stored for f in fates] == [True, False]
    assert job.occasion_drops(fates) == 1


def test_missing_and_incomplete_occasion():
    results, _ = occasion_case([5], [0], [bch(1, 6)], [(1000, 1)])
    assert results[0].status == job.INPUT_MISSING
    # the occasion's last beat lands after the load start
    late = results[0].decision.load_start - 10
    results, _ = occasion_case([6], [late], [bch(1, 6)], [(1000, 1)])
    assert results[0].status == job.INPUT_MISSING


def test_overflowed_occasion_then_normal():
    occasions = [job.Occasion(1, [0] * 16400, present=0), job.Occasion(2, [0] * 864, present=100)]
    jobs = [job.JobInput(bch(1, 1)), job.JobInput(bch(1, 2))]
    results, fates = job.run(jobs, taken([(5000, 1)]), occasions, decode=False)
    by_tag = {r.index: r.status for r in results}
    assert by_tag == {0: job.INPUT_ERROR, 1: job.FOUND}
    assert fates[0].bad and not fates[1].bad


def test_short_occasion_is_input_error():
    occasions = [job.Occasion(1, [0] * 800, present=0)]
    results, _ = job.run([job.JobInput(bch(1, 1))], taken([(5000, 1)]), occasions, decode=False)
    assert results[0].status == job.INPUT_ERROR


def test_record_order_on_one_cycle():
    # a refusal produced on the cycle an engine finishes goes first
    results, _ = occasion_case([1], [0], [bch(1, 1, tag=0)], [(1000, 1)])
    done = results[0].decision.done
    descs = [bch(1, 1, last=False, tag=0),
             job.DecodeDescriptor(opcode=0, tag=1)]
    jobs = [job.JobInput(descs[0], 0), job.JobInput(descs[1], done - 4)]
    occasions = [job.Occasion(1, [0] * 864, present=0)]
    results, _ = job.run(jobs, taken([(1000, 1)]), occasions, decode=False)
    assert [r.decision.produced for r in results] == [done, done]
    assert [r.index for r in results] == [1, 0]


def test_rate_recovery_duration():
    one_symbol = job.DecodeDescriptor(mode=0, a=40, e=432, pdcch=True, al_log2=2, duration=1)
    two_symbol = job.DecodeDescriptor(mode=0, a=40, e=432, pdcch=True, al_log2=2, duration=2)
    small = job.DecodeDescriptor(mode=0, a=40, e=108, pdcch=True, al_log2=0, duration=1)
    broadcast = job.DecodeDescriptor(mode=1, a=32, e=864, llr_offset=101)
    interleaved = job.DecodeDescriptor(mode=0, a=40, e=216, pdcch=True, al_log2=1, duration=1,
                                       interleaved=True)
    # contiguous reads ceil(E/16), REG-wise reads 12 per CCE, bundle order 64,
    # walk max(32, N/16), 10 fixed
    for desc, expected in ((one_symbol, 27 + 32 + 10), (two_symbol, 48 + 32 + 10),
                           (small, 7 + 32 + 10), (broadcast, 54 + 32 + 10),
                           (interleaved, 64 + 24 + 32 + 10)):
        code = nr.construct(desc.mode, desc.a, desc.e)
        assert job.t_rr(code, desc) == expected


# uplink control in the gNB build

def uci_code(a, e):
    return nr.construct("UCI", a, e), job.DecodeDescriptor(mode=2, a=a, e=e)


def test_coded_walk_by_hand():
    # T = 6 (E = 21): six rows of at most 16 cells; T = 17: rows of 17 and 16 to 1 cells
    assert job.coded_walk(21) == 6
    assert job.coded_walk(16) == 6
    assert job.coded_walk(153) == 2 + 16
    assert job.coded_walk(154) == 2 + 2 + 16
    assert job.coded_walk(8192) == 576


def test_coded_walk_closed_form():
    for rows in range(1, 129):
        q, s = divmod(rows, 16)
        full = rows * (rows + 1) // 2
        for e in (full - rows + 1, full):
            assert job.coded_walk(e) == (q + 1) * (8 * q + s), (rows, e)


# walks by hand: T rows of T down to 1 cells, rows of 16j + 1 to 16j + 16 cells take j + 1 beats
@pytest.mark.parametrize("a,e,walk", [(12, 24, 7), (19, 8192, 576), (100, 1023, 13 * 3 + 16 * 2 + 16),
                                      (100, 1500, 7 * 4 + 16 * 3 + 16 * 2 + 16),
                                      (139, 255, 7 * 2 + 16)])
def test_uci_rate_recovery_duration(a, e, walk):
    code, desc = uci_code(a, e)
    assert job.coded_walk(e) == walk
    # the two walks and 5 replace ceil(E/16); the sub-block walk and 10 stay
    assert job.t_rr(code, desc) == 2 * walk + 5 + max(32, code.N // 16) + 10


def test_uci_admitted_in_gnb_only():
    _, desc = uci_code(100, 1500)
    assert job.check_decode(desc, job.UE_BUILD)[0] == job.UNSUPPORTED
    assert job.check_decode(desc, job.GNB_BUILD)[0] is None
    big = job.DecodeDescriptor(mode=0, a=40, e=2000, rnti_count=1)
    assert nr.construct("DCI", 40, 2000).N == 512
    assert job.check_decode(big, job.GNB_BUILD)[0] is None


def uci_run(build, a=100, e=1500, es_n0_db=1.0, seed=5):
    import numpy as np
    from fslmodel import channel
    rng = np.random.default_rng(seed)
    code = nr.construct("UCI", a, e)
    payload = [int(b) for b in rng.integers(0, 2, a)]
    bits = encoder.encode(code, payload)
    llrs = [int(v) for v in channel.quantize(channel.qpsk_awgn(bits, es_n0_db, rng))]
    desc = job.DecodeDescriptor(mode=2, a=a, e=e, start=1, budget=100000, occasion=1, tag=7,
                                last_of_occasion=True, llr_offset=16)
    occasion = job.Occasion(1, [0] * 16 + llrs, present=0)
    results, _ = job.run([job.JobInput(desc, 0)], taken([(1000, 1)]), [occasion], build)
    return code, desc, payload, results[0]


def test_uci_job_end_to_end_gnb():
    code, desc, payload, result = uci_run(job.GNB_BUILD)
    decision = result.decision
    timing = job.job_timing(code, desc)
    assert result.status == job.FOUND and result.record.crc_ok == 1
    assert result.record.payload == sum(b << j for j, b in enumerate(payload))
    assert result.record.engine == 0
    assert decision.load_start == 1000 + job.D_ADM
    assert decision.dec_start == decision.load_start + timing.t_load
    assert result.record.predicted == result.record.observed == decision.done - 1000
    assert decision.done == decision.dec_start + timing.t_core + timing.t_out


def test_uci_job_refused_in_ue():
    _, _, _, result = uci_run(job.UE_BUILD)
    assert result.status == job.UNSUPPORTED
    words = result.record.words()
    assert words[0] == (7 << 16) | job.UNSUPPORTED
    assert words[1] == words[3] == words[4] == 0 and words[8:14] == [0] * 6
    assert result.decision.produced == result.decision.decision + job.D_ADM


def test_build_register():
    from fslmodel import topcase
    assert topcase.build_register(job.UE_BUILD) == topcase.BUILD_UE == 0x0008_0902
    assert topcase.build_register(job.GNB_BUILD) == topcase.BUILD_GNB == 0x0108_0A01
# encode jobs

def enc(mode=0, a=40, e=216, start=5, latest=1000, tag=0x10, address=0x4_0000, **fields):
    return job.EncodeDescriptor(mode=mode, a=a, e=e, start=start, latest_start=latest,
                                payload_address=address, rnti=0x4601, tag=tag, **fields)


def test_encode_descriptor_words():
    desc = enc(mode=2, a=189, e=8192, start=0xDEADBEEF, latest=(1 << 30) - 1, tag=0xBEEF,
               address=0x1234_5678_9ABC_DE00)
    words = desc.words()
    assert words[0] == 0xBEEF0202
    assert words[1] == 189 | 8192 << 8
    assert words[3] == (1 << 30) - 1
    assert words[4] == 0x9ABCDE00 and words[5] == 0x12345678
    assert words[6] == 0x4601 and words[7:] == [0] * 9
    assert job.encode_descriptor_unpack(desc.pack()) == desc


@pytest.mark.parametrize("fields", [
    dict(opcode=0x01), dict(mode=3), dict(a=11), dict(a=141, e=432), dict(e=60),
    dict(mode=1, a=31, e=864), dict(mode=2, a=12, e=20), dict(mode=2, a=190, e=1000),
    dict(mode=2, a=100, e=8193), dict(address=0x4_0010), dict(address=0x4_0001)])
def test_encode_checks_refuse(fields):
    assert job.check_encode(enc(**fields))[0] == job.BAD_DESCRIPTOR


@pytest.mark.parametrize("fields", [
    dict(), dict(mode=1, a=32, e=864), dict(mode=2, a=12, e=21), dict(mode=2, a=189, e=8192),
    dict(mode=2, a=150, e=1025), dict(address=0x4_0020)])
def test_encode_checks_pass_with_n_up_to_1024(fields):
    status, code = job.check_encode(enc(**fields))
    assert status is None and code.N <= 1024


def test_payload_bit_order_and_filler():
    bits = [1, 0, 0, 0, 0, 0, 0, 0, 0, 1] + [0] * 30
    data = job.payload_bytes(bits, b"\xff" * 32)
    assert data[0] == 0x01 and data[1] == 0x02 and data[5:] == b"\xff" * 27
    assert job.payload_bits(data, 40) == bits


def test_stream_beats_zero_beyond_e():
    desc = enc(a=12, e=108)
    data = job.payload_bytes([1] * 12, b"\xff" * 32)
    bits = job.encoded_bits(desc, data)
    code = nr.construct(0, 12, 108)
    assert bits == encoder.encode(code, [1] * 12, 0x4601)
    beats = job.stream_beats(bits)
    assert len(beats) == 2 == job.enc_beats(108)
    assert beats[1] >> 44 == 0
    assert all((beats[j // 64] >> (j % 64)) & 1 == bits[j] for j in range(108))


def encode_outcomes(items, strobes, **kwargs):
    return [(job.STATUS_NAMES[r.record.status], r.produced) for r in
            job.encode_run(items, taken(strobes), **kwargs)]


def test_encode_on_time_streams_and_records():
    items = [job.EncodeInput(enc(), job.payload_bytes([0] * 40), (100, 200))]
    (result,) = job.encode_run(items, taken([(1000, 5)]))
    assert result.record.status == job.DONE and result.record.kind == 1
    assert result.record.tick_slot == 5 and result.record.tag == 0x10
    assert result.start == (1000, 1000) and len(result.beats) == 4


def test_encode_late_behind_twelve_jobs_in_flight():
    long_job = job.EncodeInput(enc(mode=2, a=189, e=8192, latest=10 ** 6, tag=1), b"", (100, 200))
    ahead = [job.EncodeInput(enc(latest=10 ** 5, tag=2 + k), b"", (100, 200))
             for k in range(job.ENC_IN_FLIGHT - 1)]
    probe = job.EncodeInput(enc(latest=50, tag=0x20), b"", (100, 200))
    outcome = encode_outcomes([long_job] + ahead + [probe], [(1000, 5)], stall=((900, 5000),))
    assert [status for status, _ in outcome[:-1]] == ["DONE"] * job.ENC_IN_FLIGHT
    # refused on the cycle after tick + LATEST_START once the twelve ahead have started
    assert outcome[-1][0] == "LATE" and outcome[-1][1][0] == 1051


def test_encode_behind_one_held_job_depends_on_the_encoder():
    long_job = job.EncodeInput(enc(mode=2, a=189, e=8192, latest=10 ** 6, tag=1), b"", (100, 200))
    short = job.EncodeInput(enc(latest=50, tag=2), b"", (100, 200))
    with pytest.raises(ValueError):
        job.encode_run([long_job, short], taken([(1000, 5)]), stall=((900, 5000),))


def test_encode_interval_by_hand():
    # DCI N = 256, E = 216: W = 4, B = 4, R = 4
    assert job.encode_interval(nr.construct(0, 40, 216)) == 9
    # BCH N = 512, E = 864: W = 8, B = 14
    assert job.encode_interval(nr.construct(1, 32, 864)) == 28
    # DCI N = 64, E = 60: W = 1, B = 1, so the read data channel's 2R = 8 paces the run
    assert job.encoder_pace(nr.construct(0, 12, 60)) == 6
    assert job.encode_interval(nr.construct(0, 12, 60)) == 8
    # triangles of side 2 (columns of 2 and 1 bits) and 3 (2, 1 and 1 bits)
    assert job.uci_interleaver_cost(3) == 2 + 2 + 2
    assert job.uci_interleaver_cost(4) == 3 + 3 + 2
    # side 127 full: columns of 127 down to 1 bits
    assert job.uci_interleaver_cost(8128) == 127 + sum(-(-c // 16) for c in range(1, 128)) + 2


def test_encode_start_exactly_at_latest_start_streams():
    # a job waiting at the head for its tick starts two cycles after it at the earliest
    at_tick = job.EncodeInput(enc(latest=2), b"", (100, 1000))
    assert encode_outcomes([at_tick], [(1000, 5)])[0][0] == "DONE"
    for latest in (0, 1):
        short = job.EncodeInput(enc(latest=latest), b"", (100, 1000))
        assert encode_outcomes([short], [(1000, 5)]) == [("LATE", (1001 + latest,) * 2)]
    after = job.EncodeInput(enc(latest=2), b"", (1001, 1001))
    assert encode_outcomes([after], [(1000, 5)]) == [("LATE", (1003, 1003))]


def test_encode_start_behind_latest_strobe_is_late_at_head():
    items = [job.EncodeInput(enc(start=5, tag=3), b"", (3000, 3100))]
    assert encode_outcomes(items, [(1000, 5), (2000, 6)]) == [("LATE", (3000, 3100))]
    with pytest.raises(ValueError):
        job.encode_run(items, taken([(1000, 5), (2000, 6), (3050, 7)]))


def test_bad_encode_refused_at_head_without_waiting_for_the_encoder():
    busy = job.EncodeInput(enc(mode=2, a=189, e=8192, latest=10 ** 6, tag=1), b"", (100, 100))
    bad = job.EncodeInput(enc(mode=3, tag=2), b"", (100, 100))
    outcome = encode_outcomes([busy, bad], [(1000, 5)], stall=((900, 5000),))
    assert outcome[1] == ("BAD_DESCRIPTOR", (1001, 1001))


# timer inputs taken through the edge register

def test_port_strobe_is_taken_a_cycle_later():
    # -2 is the last cycle with rst high, -1 the last cycle of the block's reset
    timer = job.Timer.from_port([(-2, 3), (-1, 4), (0, 5), (1000, 7)])
    assert timer.strobes == [(0, 4), (1, 5), (1001, 7)]


def test_read_of_consecutive_strobes_returns_the_strobe_before_the_handshake():
    # port strobes on 1000 (slot 7) and 1001 (slot 8) are taken on 1001 and 1002
    strobes = [(500, 6), (1000, 7), (1001, 8)]
    assert job.strobe_registers(strobes, 1000) == (1, 6, 501)
    assert job.strobe_registers(strobes, 1001) == (1, 6, 501)
    assert job.strobe_registers(strobes, 1002) == (1, 7, 1001)
    assert job.strobe_registers(strobes, 1003) == (1, 8, 1002)


def test_strobe_seen_on_the_first_strobe_cycle_reads_clear():
    assert job.strobe_registers([(500, 6)], 501) == (0, 0, 0)
    assert job.strobe_registers([(500, 6)], 502) == (1, 6, 501)


def test_worked_example_of_a_port_strobe():
    # symbol_strobe on 1000 with slot_time 7 (interface specification, Decisions)
    occasions = [job.Occasion(1, [0] * 864, present=0)]
    results, _ = job.run([job.JobInput(bch(7, 1), 0)], [(1000, 7)], occasions, decode=False)
    d = results[0].decision
    assert (d.scheduled, d.decision, d.tick, d.load_start) == (1001, 1001, 1001, 1005)
    assert job.strobe_registers([(1000, 7)], 1002) == (1, 7, 1001)
    (result,) = job.encode_run([job.EncodeInput(enc(start=7, latest=2), b"", (100, 200))],
                               [(1000, 7)])
    # the encoder takes the job on its tick and presents the read two cycles later, on 1003
    assert result.record.status == job.DONE and result.start == (1001, 1001)
    assert job.ENC_START_DELAY == 2


def test_decode_refusal_on_a_strobe_cycle_carries_its_slot():
    # a DEADLINE record is produced on tick + D_ADM, and a strobe taken on that cycle counts
    for later, done_slot in ((1000 + job.D_ADM, 8), (1001 + job.D_ADM, 7)):
        desc = bch(7, 1)
        desc.budget = 0
        results, _ = occasion_case([1], [0], [desc], [(1000, 7), (later, 8)])
        (result,) = results
        assert result.status == job.DEADLINE and result.decision.produced == 1000 + job.D_ADM
        assert result.record.done_slot == done_slot


def test_encode_outcome_depending_on_the_encoder_is_refused():
    busy = job.EncodeInput(enc(mode=2, a=189, e=8192, latest=10 ** 6, tag=1), b"", (100, 100))
    tight = job.EncodeInput(enc(tag=2, latest=300), b"", (100, 100))
    with pytest.raises(ValueError):
        job.encode_run([busy, tight], taken([(1000, 5)]))


def py3gpp_stream(desc, data):
    """Coded bits by py3gpp alone where it applies (no PC, no pre-freezing, no coded-bit
    interleaving), else None."""
    import numpy as np
    from py3gpp import nrCRCEncode, nrPolarEncode, nrRateMatchPolar
    code = nr.construct(desc.mode, desc.a, desc.e)
    if code.rate != nr.RATE_REPETITION or code.n_pc or code.interleave_coded:
        return None
    a = job.payload_bits(data, desc.a)
    if code.mode == nr.Mode.DCI:
        c = nrCRCEncode(np.array([1] * 24 + a), "24C", desc.rnti)[:, 0].tolist()[24:]
    else:
        c = nrCRCEncode(np.array(a), "24C")[:, 0].tolist()
    x = nrPolarEncode(np.array(c), desc.e, nmax=code.n, iil=True)
    return nrRateMatchPolar(x, code.K, desc.e).tolist()


def test_encode_cases_are_consistent(tmp_path):
    import importlib.util
    import os
    path = os.path.join(os.path.dirname(__file__), "..", "..", "..", "scripts", "gen_top_cases.py")
    spec = importlib.util.spec_from_file_location("gen_top_cases", path)
    gen = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(gen)
    builders = [b for b in gen.CASES if b.__name__.startswith("enc_")]
    assert len(builders) >= 9
    against_py3gpp = 0
    for builder in builders:
        case = builder().solve()
        directory = case.write_files(str(tmp_path))
        tags = set()
        for phase in case.enc_phases:
            for result in phase.results:
                assert result.record.kind == 1 and result.desc.tag not in tags
                tags.add(result.desc.tag)
                if result.record.status == job.DONE:
                    e = result.desc.e
                    assert len(result.beats) == job.enc_beats(e)
                    assert result.beats[-1] >> (e - 64 * (len(result.beats) - 1)) == 0
                    reference = py3gpp_stream(result.desc, phase.jobs[result.index].data)
                    if reference is not None:
                        assert result.beats == job.stream_beats(reference)
                        against_py3gpp += 1
                else:
                    assert result.beats == []
        with open(os.path.join(directory, "cfg.txt")) as cfg:
            assert "encode 1\n" in cfg.read()
    assert against_py3gpp >= 5


# interrupt coalescing timer

def test_coalescing_timer_counts_strobes_only_while_records_are_pending():
    strobes = [100, 200, 300, 400, 500]
    assert job.coalescing_timer(strobes, [(250, 1)], [], 450) == 2
    assert job.coalescing_timer(strobes, [(250, 1)], [], 299) == 0
    assert job.coalescing_timer(strobes, [], [], 600) == 0


def test_coalescing_timer_counts_strobes_on_consecutive_cycles():
    assert job.coalescing_timer([10, 11, 12], [(5, 2)], [], 12) == 3
    assert job.coalescing_timer([10, 11, 12], [(5, 2)], [], 11) == 2


def test_coalescing_timer_is_cleared_by_a_consumer_write_and_by_no_pending():
    strobes = [100, 200, 300, 400]
    # a write that leaves a record pending clears the timer, which then counts again
    assert job.coalescing_timer(strobes, [(50, 1)], [250], 450) == 2
    # a write on a strobe cycle wins, so that strobe is not counted
    assert job.coalescing_timer(strobes, [(50, 1)], [200], 450) == 2
    # pending back to zero clears it, and strobes are not counted until a record is pending
    assert job.coalescing_timer(strobes, [(50, 1), (250, 0), (350, 1)], [], 450) == 1


def test_coalescing_timer_saturates():
    strobes = list(range(1, job.IRQ_TIMER_MAX + 10))
    assert job.coalescing_timer(strobes, [(0, 1)], [], strobes[-1]) == job.IRQ_TIMER_MAX


def test_cpl_interrupt_conditions_at_their_thresholds():
    assert not job.cpl_interrupt(1, 2, 0, 3)
    assert job.cpl_interrupt(1, 3, 0, 3)
    assert job.cpl_interrupt(4, 0, 4, 0)
    assert not job.cpl_interrupt(3, 0, 4, 0)
    # zero disables either condition
    assert not job.cpl_interrupt(5, 10, 0, 0)


# occasion rules counted from the cycle of a beat, one cycle after its handshake

def pinned(seq, beats, present):
    return job.Occasion(seq, [0] * (beats * job.LLRS_PER_BEAT), present=present)


def occasion_fates(occasions, decisions=(), descs=(), releases=()):
    fates, status = job.simulate_occasions(list(occasions), list(decisions), list(descs),
                                           releases, 1.0, 0)
    return fates, status


def test_first_beat_judged_against_the_watermark_of_its_beat_cycle():
    # a release written on cycle 100 moves the watermark from 101; a first beat accepted on
    # 99 is judged on 100 and stored, one accepted on 100 or 101 is judged after it and dropped
    for handshake, stored in ((99, True), (100, False), (101, False)):
        fates, _ = occasion_fates([pinned(20, 2, 0), pinned(5, 1, handshake)],
                                  releases=[(100, 10)])
        assert fates[1].first_beat == handshake and fates[1].stored == stored, handshake
        assert job.occasion_drops(fates) == (0 if stored else 1)


def test_job_needing_the_occasion_from_its_beat_cycle_keeps_it():
    # occasion 5 is at or below the watermark; a job has to load from it from d_k + D_ADM
    desc = job.DecodeDescriptor(mode=0, a=12, e=36, occasion=5, rnti_count=1)
    for need_from, stored in ((200, True), (201, True), (202, False)):
        decision = job.Decision(0, None, 0, decision=need_from - job.D_ADM,
                                load_start=need_from + 50, t_rr=45)
        fates, _ = occasion_fates([pinned(20, 2, 0), pinned(5, 1, 200)], [decision], [desc],
                                  releases=[(100, 10)])
        assert fates[1].stored == stored, need_from


def test_last_beat_counts_for_a_load_start_from_the_cycle_after_its_beat_cycle():
    desc = job.DecodeDescriptor(mode=0, a=12, e=36, occasion=1, rnti_count=1)
    load = 500
    for last, expected in ((load - 2, None), (load - 1, job.INPUT_MISSING),
                           (load, job.INPUT_MISSING)):
        decision = job.Decision(0, None, 0, decision=100, load_start=load, t_rr=45)
        fates, status = occasion_fates([pinned(1, 3, last - 2)], [decision], [desc])
        assert fates[0].last_beat == last and status[0] == expected, last


def test_release_frees_the_buffer_from_the_next_cycle():
    # occasions 1 and 2 fill both buffers; occasion 3 waits for the release of 1 on 201
    fates, _ = occasion_fates([pinned(1, 2, 0), pinned(2, 2, 10), pinned(3, 1, 20)],
                              releases=[(200, 1)])
    assert fates[0].released == 201 and fates[2].first_beat == 202


def test_release_while_arriving_frees_the_buffer_after_the_last_beat_cycle():
    fates, _ = occasion_fates([pinned(8, 4, 0), pinned(3, 40, 10), pinned(9, 1, 50)],
                              releases=[(20, 3)])
    assert fates[1].released == 21 and fates[1].last_beat == 49
    assert fates[2].first_beat == 51


def test_one_beat_occasion_needs_both_buffers_free_on_the_next_cycle():
    # one buffer held: the one-beat occasion 2 takes the other, and 3 waits for a release
    fates, _ = occasion_fates([pinned(1, 4, 0), pinned(2, 1, 100), pinned(3, 1, 101)],
                              releases=[(200, 1)])
    assert [f.first_beat for f in fates] == [0, 100, 202]
    # both free: two one-beat occasions on consecutive cycles, and a third waits
    fates, _ = occasion_fates([pinned(4, 1, 100), pinned(5, 1, 101), pinned(6, 1, 102)],
                              releases=[(300, 4)])
    assert [f.first_beat for f in fates] == [100, 101, 302]
    assert all(f.stored for f in fates)
    # a dropped one-beat occasion frees the stream again on the cycle after its beat cycle
    fates, _ = occasion_fates([pinned(1, 4, 0), pinned(1, 1, 100), pinned(3, 1, 101)])
    assert [f.stored for f in fates] == [True, False, True]
    assert fates[2].first_beat == 102


def test_encode_done_record_is_produced_after_the_last_beat():
    items = [job.EncodeInput(enc(), job.payload_bytes([0] * 40), (100, 200))]
    (fast,) = job.encode_run(items, taken([(1000, 5)]))
    bad = [job.EncodeInput(enc(), job.payload_bytes([0] * 40), (100, 200), read_error=True)]
    (error,) = job.encode_run(bad, taken([(1000, 5)]))
    # the fast end streams the four beats from the payload data on, and the DONE record
    # follows the last one; a BUS_ERROR follows the read's last beat
    data = 1000 + 4 + job.ENC_START_DELAY
    assert fast.produced[0] == data + 4 + job.ENC_DONE_DELAY
    assert error.produced[0] == data + job.RESPONSE_DELAY


def test_sequence_numbers_compare_in_serial_order_across_the_wrap():
    # from a watermark of 0xFFFE, 0x0001 is above it and 0xFFFD and 0xFFFE at or below
    assert not job.seq_at_or_below(0x0001, 0xFFFE)
    assert job.seq_at_or_below(0xFFFD, 0xFFFE) and job.seq_at_or_below(0xFFFE, 0xFFFE)
    # at a distance of exactly 2^15 neither is at or below the other
    assert not job.seq_at_or_below(0x8001, 0x0001) and not job.seq_at_or_below(0x0001, 0x8001)
    assert job.seq_at_or_below(0x8002, 0x0001) and job.seq_at_or_below(0x0002, 0x8001)
    assert not job.seq_at_or_below(0, None)


def test_occasion_at_half_the_sequence_range_from_the_watermark_is_stored():
    fates, _ = occasion_fates([pinned(0x8001, 1, 200), pinned(0x8002, 1, 300)],
                              releases=[(100, 0x0001)])
    assert [f.stored for f in fates] == [True, False]


def test_release_at_half_the_sequence_range_moves_the_watermark():
    # the watermark 0x0001 is not at or past 0x8001, so a release of 0x8001 moves it there
    # and frees the buffer; one of 0xFFF0, behind 0x0001 across the wrap, leaves it
    fates, _ = occasion_fates([pinned(0x8001, 1, 200), pinned(0x8000, 1, 600)],
                              releases=[(100, 0x0001), (300, 0xFFF0), (400, 0x8001)])
    assert fates[0].stored and fates[0].released == 401
    assert not fates[1].stored
    fates, _ = occasion_fates([pinned(0x0000, 1, 200)], releases=[(100, 0x0001), (150, 0xFFF0)])
    assert not fates[0].stored

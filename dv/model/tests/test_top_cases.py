import filecmp
import importlib.util
import os

import pytest

from fslmodel import job
from fslmodel import nr
from fslmodel import ratematch
from fslmodel import topcase

ROOT = os.path.join(os.path.dirname(__file__), "..", "..", "..")
CASES = os.path.join(ROOT, "dv", "tests", "cases")


def load_generator():
    spec = importlib.util.spec_from_file_location(
        "gen_top_cases", os.path.join(ROOT, "scripts", "gen_top_cases.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


@pytest.fixture(scope="module")
def built():
    generator = load_generator()
    cases = {}
    for builder in generator.GNB_CASES:
        case = builder()
        case.solve()
        cases[case.name] = case
    return cases


def results(case, phase=0):
    return sorted(case.records(phase), key=lambda r: r.index)


def test_committed_files_match_the_generator(built, tmp_path):
    for name, case in built.items():
        directory = case.write_files(str(tmp_path))
        for file in sorted(os.listdir(directory)):
            assert filecmp.cmp(os.path.join(directory, file), os.path.join(CASES, name, file),
                               shallow=False), f"{name}/{file} differs from the generator"


def test_every_job_completes_on_its_prediction(built):
    for case in built.values():
        for phase in range(len(case.phases)):
            for result in case.records(phase):
                if result.decision.engine is not None and result.status in (job.FOUND, job.NOT_FOUND):
                    record = result.record
                    assert record.observed == record.predicted
                    assert result.decision.done - result.decision.tick == record.predicted


def test_rate_matching_straddles_n(built):
    case = built["top_gnb_uci_rate_matching"]
    seen = set()
    for result in results(case):
        code = result.code
        assert result.status == job.FOUND
        seen.add((code.crc_len, code.N, code.E - code.N))
        seen.add((code.crc_len, code.rate))
        if code.n_pc:
            seen.add(("pc", code.n_pc_wm))
    for crc_len, n in ((11, 1024), (11, 256), (6, 32), (6, 64)):
        for offset in (-1, 0, 1):
            if (crc_len, n) != (11, 1024) or offset != -1:
                assert (crc_len, n, offset) in seen or (crc_len, n, -offset) in seen
    assert (11, 1024, -1) in seen
    for crc_len in (6, 11):
        for kind in (nr.RATE_REPETITION, nr.RATE_PUNCTURING, nr.RATE_SHORTENING):
            assert (crc_len, kind) in seen
    assert ("pc", 0) in seen and ("pc", 1) in seen
    assert max(r.code.E for r in results(case)) == nr.E_MAX


def test_interleaver_rows_start_on_every_bank(built):
    case = built["top_gnb_interleaver_banks"]
    for low, high in ((16, 31), (112, 127)):
        sides = {}
        for result in results(case):
            rows = ratematch.triangle_size(result.code.E)
            full = rows * (rows + 1) // 2
            # a triangle one cell over a full one has a last row of one cell
            side = 1 if result.code.E == full - rows + 1 else result.code.E - full
            if low <= rows - (side == 1) <= high:
                sides.setdefault((rows - 1) % 16, set()).add(side)
            assert result.status == job.FOUND
        assert sorted(sides) == list(range(16))
        assert all({-1, 0} <= found for found in sides.values())
    over = [r for r in results(case) if r.code.E in (6329, 7141, 8129)]
    assert len(over) == 3
    assert max(r.code.E for r in results(case)) == nr.E_MAX
    # from 112 rows on, rate recovery sets the load time, so the walks are seen at the ports
    for result in results(case):
        if ratematch.triangle_size(result.code.E) >= 112:
            assert result.timing.t_load == result.timing.t_rr
            assert result.decision.dec_start - result.decision.load_start == result.timing.t_rr


def test_back_to_back_interval(built):
    case = built["top_gnb_back_to_back"]
    done = sorted(r.decision.done for r in results(case))
    assert len(done) >= 16
    assert all(r.status == job.FOUND and r.code.N == 1024 for r in results(case))
    assert max(r.code.K for r in results(case)) == nr.K_MAX
    assert max(b - a for a, b in zip(done, done[1:])) <= 3000
    assert f"I {len(done)} 3000" in case.fw
    assert all(case.cfg.get(key, 100) == 100 for key in
               ("awready_percent", "wready_percent", "bvalid_percent"))


def test_all_paths_fail(built):
    assert [r.status for r in results(built["top_gnb_all_fail_crc"])] == [job.NOT_FOUND] * 5


def test_deadline_either_side_of_the_boundary(built):
    case = built["top_gnb_deadline_boundary"]
    by_budget = {}
    for result in results(case):
        by_budget[result.desc.budget] = result
    exact = min(b for b, r in by_budget.items() if r.status == job.FOUND)
    assert sorted(by_budget) == [exact - 2, exact - 1, exact, exact + 1]
    assert by_budget[exact].decision.done - by_budget[exact].decision.tick == exact
    assert by_budget[exact - 1].status == by_budget[exact - 2].status == job.DEADLINE
    assert by_budget[exact + 1].status == job.FOUND


def test_reset_hits_a_walk_and_a_decode(built):
    case = built["top_gnb_reset_mid_decode"]
    wait = [line for line in case.fw if line.startswith("T ")]
    reset_index = case.fw.index("X 5")
    reset_at = int(case.fw[reset_index - 1].split()[1])
    assert f"T {reset_at}" in wait
    decisions = {r.desc.tag: r.decision for r in results(case)}
    walking = decisions[0x3502]
    decoding = decisions[0x3501]
    assert walking.load_start < reset_at < walking.load_start + walking.t_rr
    assert decoding.dec_start < reset_at < decoding.done
    assert [r.status for r in results(case, 1)] == [job.FOUND]


def test_ue_refuses_uci_inside_a_search(built):
    case = built["top_ue_uci_unsupported"]
    statuses = [r.status for r in results(case)]
    assert statuses.count(job.UNSUPPORTED) == 1
    assert statuses.count(job.FOUND) == 2
    assert case.cfg.get("build", "ue") == "ue"
    # the search around the refusal decodes as it would without it
    phase = case.phases[0]
    jobs = [job.JobInput(s.desc, s.ready[0]) for s in phase.submissions if s.desc.mode != 2]
    alone, _ = job.run(jobs, phase.strobes, phase.occasions, case.build)
    around = [r for r in results(case) if r.status != job.UNSUPPORTED]
    alone = sorted(alone, key=lambda r: r.index)
    assert [r.record.words() for r in around] == [r.record.words() for r in alone]
    assert [r.decision.done for r in around] == [r.decision.done for r in alone]


def test_random_codes_spread(built):
    codes = [r.code for r in results(built["top_gnb_uci_random"])]
    assert len(codes) == 30
    assert {c.crc_len for c in codes} == {6, 11}
    assert {c.rate for c in codes} == {nr.RATE_REPETITION, nr.RATE_PUNCTURING, nr.RATE_SHORTENING}
    assert len({c.N for c in codes}) >= 4


# late jobs: the generator asserts each run against the run with every job on schedule

LATE_SMALL = ["late_reserve_gnb_pair_ontime", "late_reserve_gnb_pair_delayed", "late_deadline_gnb",
              "late_past_gnb", "late_two_gnb", "late_drain_bound_gnb", "late_strobes_lost_gnb",
              "late_drain_bound_ue", "ready_boundary_hit_ue", "ready_boundary_miss_ue",
              "late_occasion_hold", "late_reserve_credit_hold_ue", "late_idle_gap", "late_old_term",
              "late_old_tick"]


@pytest.fixture(scope="module")
def late_built():
    generator = load_generator()
    builders = {builder.__name__: builder for builder in generator.LATE_CASES}
    return {name: builders[name]() for name in LATE_SMALL}


def test_late_cases_match_the_committed_files(late_built, tmp_path):
    for case in late_built.values():
        directory = case.write_files(str(tmp_path))
        for file in sorted(os.listdir(directory)):
            assert filecmp.cmp(os.path.join(directory, file), os.path.join(CASES, case.name, file),
                               shallow=False), f"{case.name}/{file} differs from the generator"


def test_late_pair_keeps_the_jobs_on_schedule(late_built):
    on_time = results(late_built["late_reserve_gnb_pair_ontime"])
    delayed = results(late_built["late_reserve_gnb_pair_delayed"])
    assert [r.status for r in delayed][1] == job.LATE
    assert delayed[1].decision.reserved is not None
    for early, late in zip(on_time[2:], delayed[2:]):
        assert early.record.words() == late.record.words()
    assert [r.status for r in delayed][2] == job.DEADLINE
    assert delayed[3].decision.admitted


def test_drain_bound_is_exact(late_built):
    case = late_built["late_drain_bound_ue"]
    lateness = [r.decision.r - r.decision.scheduled for r in results(case)]
    drain = job.C_SCH - job.C_ADM
    assert lateness[1:5] == [2 * drain + 1, drain + 1, 1, 1 - drain]
    assert lateness[7:11] == [2 * drain, drain, 0, -drain]


def test_credit_windows_wait_for_the_first_record():
    # 65 jobs refused DEADLINE on a tick long after the doorbell: read 64 waits for the answer
    # to job 0's record, produced on tick + D_ADM
    case = topcase.TopCase("credit_windows", 1)
    case.program(dec_size_log=7)
    descs = [job.DecodeDescriptor(mode=0, a=40, e=216, start=7, budget=0, tag=k, rnti_count=1)
             for k in range(65)]
    case.tick(5000, 7)
    case.submit(descs, 300)
    case.credit_windows()
    windows = [s.ready for s in case.phase.submissions]
    assert windows[:64] == [(300, 300 + topcase.READY_MARGIN)] * 64
    # answered 4 beats and 4 cycles of write latency on, or 64 cycles later still, and the
    # credit back on the cycle after; the head 4 cycles of read latency and 13 cycles after a
    # read on the credit, or 48 cycles later
    assert windows[64] == (5004 + 8 + 1 + 17, 5004 + 8 + 64 + 1 + 17 + 48)
    case.solve()
    assert all(r.status == job.DEADLINE for r in case.records())


# cases aimed at the cycles that the registered edge inputs moved

@pytest.fixture(scope="module")
def edge_built():
    generator = load_generator()
    return {builder.__name__: builder() for builder in generator.EDGE_CASES}


def test_edge_cases_match_the_committed_files(edge_built, tmp_path):
    for case in edge_built.values():
        case.solve()
        directory = case.write_files(str(tmp_path))
        for file in sorted(os.listdir(directory)):
            assert filecmp.cmp(os.path.join(directory, file), os.path.join(CASES, case.name, file),
                               shallow=False), f"{case.name}/{file} differs from the generator"


def test_edge_watermark_probes_straddle_the_mark(edge_built):
    case = edge_built["edge_llr_watermark"]
    marks = sorted(r.decision.decision + job.D_ADM for r in case.records(0))
    probes = [f for f in case.phase.fates if f.seq % 10 == 5]
    assert [f.first_beat - m for f, m in zip(probes, marks)] == [-1, 0, 1]
    assert [f.stored for f in probes] == [True, False, False]


def test_edge_reads_and_writes_sit_on_their_cycles(edge_built):
    fw = edge_built["edge_llr_status"].fw
    reads = [line for line in fw if line.startswith("Z ")]
    assert [int(line.split()[1]) for line in reads] == [2001, 2020, 3002, 3021, 5001, 6002]
    assert [line for line in fw if line.startswith("D ")] == ["D 4000 0a0 1", "D 7010 0a0 3"]

import filecmp
import importlib.util
import os
import sys

import pytest

from fslmodel import job

ROOT = os.path.join(os.path.dirname(__file__), "..", "..", "..")
CASES = os.path.join(ROOT, "dv", "tests", "cases")
SCRIPTS = os.path.join(ROOT, "scripts")


def load_generator():
    if SCRIPTS not in sys.path:
        sys.path.insert(0, SCRIPTS)
    spec = importlib.util.spec_from_file_location(
        "gen_top_random", os.path.join(SCRIPTS, "gen_top_random.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


@pytest.fixture(scope="module")
def built():
    generator = load_generator()
    cases = {}
    for build_name, seeds in generator.SEEDS.items():
        for seed in seeds:
            random_case = generator.RandomCase(build_name, seed)
            random_case.generate()
            cases[random_case.case.name] = random_case
    return cases


def test_committed_files_match_the_generator(built, tmp_path):
    for name, random_case in built.items():
        directory = random_case.write(str(tmp_path))
        committed = os.path.join(CASES, name)
        assert sorted(os.listdir(directory)) == sorted(os.listdir(committed)), name
        for file in sorted(os.listdir(directory)):
            assert filecmp.cmp(os.path.join(directory, file), os.path.join(committed, file),
                               shallow=False), f"{name}/{file} differs from the generator"


def test_every_case_mixes_decodes_refusals_and_encodes(built):
    seen = set()
    for random_case in built.values():
        case = random_case.case
        decode = {r.status for r in case.phases[0].results}
        encode = {r.record.status for r in case.enc_phases[0].results}
        assert {job.FOUND, job.NOT_FOUND, job.DEADLINE, job.BAD_DESCRIPTOR} <= decode, case.name
        assert {job.DONE, job.LATE} <= encode, case.name
        seen |= decode | encode
        engines = {r.record.engine for r in case.phases[0].results
                   if r.status in (job.FOUND, job.NOT_FOUND)}
        assert engines == set(range(random_case.build.engines)), case.name
    assert seen == set(job.STATUS_NAMES)


def test_budgets_reach_the_boundary(built):
    exact = 0
    short = 0
    for random_case in built.values():
        for result in random_case.case.phases[0].results:
            decision = result.decision
            if decision.tick is None or decision.done is None:
                continue
            if decision.done - decision.tick == result.desc.budget:
                exact += result.status != job.DEADLINE
            if decision.done - decision.tick == result.desc.budget + 1:
                short += result.status == job.DEADLINE
    assert exact >= 3 and short >= 3


def test_both_builds_and_readable_names(built):
    names = sorted(built)
    assert any(name.startswith("top_random_ue_") for name in names)
    assert any(name.startswith("top_random_gnb_") for name in names)
    for name, random_case in built.items():
        assert name == f"top_random_{random_case.build_name}_{random_case.seed}"
        assert random_case.case.cfg["seed"] == random_case.seed


def test_every_case_resets_in_mid_search(built):
    for name, random_case in built.items():
        case = random_case.case
        resets = [c for c in case.fw if c.startswith(("X ", "Y "))]
        assert len(resets) == 1 and resets[0].startswith("Y "), name
        first, last = (int(v) for v in resets[0].split()[1:3])
        # some admitted job loads or decodes on every cycle of the reset window
        spans = sorted((r.decision.load_start, r.decision.done) for r in case.phases[0].results
                       if r.decision.load_start is not None and r.status != job.DEADLINE)
        covered = first
        for begin, end in spans:
            if begin <= covered < end:
                covered = end
        assert covered > last, name
        assert case.cfg["reset_in_traffic"] == 1 and case.cfg["reset_in_stream"] == 1, name
        # an access and an LLR beat on the first cycle after reset, on the occasion cut by it
        after = case.fw[case.fw.index(resets[0]) + 1]
        assert after.split()[0] in ("R", "W"), name
        assert any(o.present == 0 and o.seq == random_case.cut_occasion
                   for o in case.phases[1].occasions), name
        assert {r.status for r in case.phases[1].results} & {job.FOUND, job.NOT_FOUND}, name

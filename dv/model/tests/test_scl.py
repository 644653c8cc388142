import filecmp
import os
import subprocess
import sys

import numpy as np
import pytest

from fslmodel import channel, construct, construct_raw, floatscl, ratematch, scl
from fslmodel import crc as crcmod
from fslmodel import schedule as sch

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
CASES = os.path.join(ROOT, "dv", "tests", "cases")

WORKED_LLRS = (1.34, -0.21, 0.84, 0.05, 3.44, -2.74, -0.41, -1.62)
WORKED_FROZEN = {0, 1, 2, 4}


def plain_sc(llr, frozen):
    """Bit-by-bit min-sum SC with 8-bit saturation, written apart from the list decoder."""
    def node(alpha, first):
        if len(alpha) == 1:
            bit = 0 if first in frozen else int(alpha[0] < 0)
            return [bit], [bit]
        half = len(alpha) // 2
        upper, lower = alpha[:half], alpha[half:]
        left_llr = [max(-127, min(127, (-1 if (a < 0) != (b < 0) else 1) * min(abs(a), abs(b))))
                    for a, b in zip(upper, lower)]
        x_left, u_left = node(left_llr, first)
        right_llr = [max(-127, min(127, b + (-a if x else a)))
                     for a, b, x in zip(upper, lower, x_left)]
        x_right, u_right = node(right_llr, first + half)
        return [l ^ r for l, r in zip(x_left, x_right)] + x_right, u_left + u_right
    return node([int(v) for v in llr], 0)[1]


def info_word(u, frozen):
    bits = [u[t] for t in range(len(u)) if t not in frozen]
    return sum(b << j for j, b in enumerate(bits))


# worked example of "Architectures of Polar Decoders", successive-cancellation section

def test_worked_example_quantization():
    assert list(channel.quantize(WORKED_LLRS, 8.0)) == [11, -2, 7, 0, 28, -22, -3, -13]


@pytest.mark.parametrize("list_size", [8, 4, 2, 1])
def test_worked_example_decodes(list_size):
    code = construct_raw(8, WORKED_FROZEN)
    llr = channel.quantize(WORKED_LLRS, 8.0)
    result = scl.decode(scl.job_from_code(code), llr, None, list_size)
    # info leaves 3, 5, 6, 7 in ordinal order: u3 = u5 = 0, u6 = u7 = 1
    assert result.status == scl.STATUS_FOUND
    assert result.payload == 0b1100
    assert result.metric == 0


def test_worked_example_plain_sc_agrees():
    llr = channel.quantize(WORKED_LLRS, 8.0)
    u = plain_sc(llr, WORKED_FROZEN)
    assert u == [0, 0, 0, 0, 0, 0, 1, 1]
    code = construct_raw(8, WORKED_FROZEN)
    for list_size in (1, 2, 4, 8):
        result = scl.decode(scl.job_from_code(code), llr, None, list_size)
        assert result.payload == info_word(u, WORKED_FROZEN)
    reference = floatscl.decode(scl.job_from_code(code), WORKED_LLRS, 8)
    assert reference.payload == 0b1100


def test_list_of_one_equals_plain_sc_without_ties():
    # power-of-two magnitudes make every partial sum distinct and nonzero, so tie rules never act
    rng = np.random.default_rng(7)
    for _ in range(400):
        size = int(rng.choice([2, 4]))
        frozen = set(int(i) for i in rng.choice(size, int(rng.integers(0, size)), replace=False))
        llr = [int(v) for v in rng.choice([-1, 1], size) * (1 << rng.permutation(size))]
        result = scl.decode(scl.job_from_code(construct_raw(size, frozen)), llr, None, 1)
        assert result.payload == info_word(plain_sc(llr, frozen), frozen)


# list mechanics

def bare_decoder(list_size, metrics):
    job = scl.job_from_code(construct_raw(2, set()))
    decoder = scl.Decoder(job, list_size, trace=True)
    decoder.slots = [None] * list_size
    for index, metric in enumerate(metrics):
        if metric is not None:
            slot = scl.Slot(job.n, 0)
            slot.pm = metric
            decoder.slots[index] = slot
    return decoder


def test_selection_and_slot_assignment():
    decoder = bare_decoder(4, [0, 5, 10, 50])
    branches = {}

    def apply(slot, branch, parent):
        branches[id(slot)] = (parent, branch)

    decoder.split({0: (0, 1), 1: (0, 0), 2: (100, 100), 3: (0, 0)}, apply)
    # survivors c0 (0), c1 (1), c2 (5), c3 (5): b=1 children take the free slots 2 and 3
    assert decoder.trace[-1] == ("sel", [(0, 0), (1, 0), (0, 1), (1, 1)])
    assert [slot.pm for slot in decoder.slots] == [0, 5, 1, 5]
    assert [branches[id(slot)] for slot in decoder.slots] == [(0, 0), (1, 0), (0, 1), (1, 1)]


def test_selection_ties_and_dead_slots():
    decoder = bare_decoder(4, [3, None, 3, None])
    decoder.split({0: (2, 0), 2: (0, 2)}, lambda slot, branch, parent: None)
    # all four candidates tie at 3 or 5; dead slots 1 and 3 receive the b=1 and b=0 extras
    assert decoder.trace[-1] == ("sel", [(0, 0), (0, 1), (2, 0), (2, 1)])
    assert [slot.pm for slot in decoder.slots] == [2, 0, 0, 2]

    decoder = bare_decoder(2, [0, 0])
    decoder.split({0: (1, 1), 1: (1, 1)}, lambda slot, branch, parent: None)
    # a four-way tie keeps the lowest candidate indices, both children of slot 0
    assert decoder.trace[-1] == ("sel", [(0, 0), (0, 1)])


def test_metrics_saturate_and_normalize():
    decoder = bare_decoder(2, [0, 4000])
    decoder.update({0: 10, 1: 200})
    assert [slot.pm for slot in decoder.slots] == [0, 4085]
    decoder = bare_decoder(2, [0, 3000])
    decoder.split({0: (0, 9000), 1: (5, 5)}, lambda slot, branch, parent: None)
    assert [slot.pm for slot in decoder.slots] == [0, 3005]
    decoder = bare_decoder(2, [0, 4090])
    decoder.split({0: (0, 5000), 1: (100, 100)}, lambda slot, branch, parent: None)
    # 0 + 5000 and 4090 + 100 both clamp to 4095; the lower candidate index wins the tie
    assert decoder.trace[-1] == ("sel", [(0, 0), (0, 1)])
    assert [slot.pm for slot in decoder.slots] == [0, 4095]


def crc_job(leafmap, a, rows):
    return scl.Job(mode=scl.MODE_UCI, a=a, crc_len=1, crc_init=0, crc_rows=rows,
                   leafmap=leafmap, rntis=[])


def test_failed_path_is_kept_not_refilled():
    # a0 then its single parity bit p0 = a0; the channel favours a0 = 1, p0 = 0
    job = crc_job([(sch.PAYLOAD, 0), (sch.CRC, 1)], 1, [1])
    result = scl.decode(job, [-20, 20], None, 2, trace=True)
    # candidates (a0, p0): (1, 0) metric 0 fails, (0, 0) 20 passes, (0, 1) 20 fails, (1, 1) 40
    selections = [entry[1] for entry in result.trace if entry[0] == "sel"]
    assert selections[-1] == [(0, 0), (1, 0)]
    slots = result.slots
    assert slots[1] is not None and slots[1].failed and slots[1].pm == 0
    assert not slots[0].failed and slots[0].pm == 20
    assert result.status == scl.STATUS_FOUND
    assert result.winner == 0 and result.payload == 0 and result.metric == 20


def test_failed_flag_is_inherited():
    # a0, p0 = a0, then a1 outside the parity; every slot's flag must follow its own history
    job = crc_job([(sch.PAYLOAD, 0), (sch.CRC, 2), (sch.PAYLOAD, 1), (sch.FROZEN, 0)], 2, [1, 0])
    rng = np.random.default_rng(4)
    for _ in range(50):
        llr = [int(v) for v in rng.integers(-30, 31, 4)]
        result = scl.decode(job, llr, None, 4)
        for slot in result.slots:
            if slot is not None:
                assert slot.failed == bool((slot.creg & 1) ^ ((slot.creg >> 2) & 1))


@pytest.mark.parametrize("frozen,list_size", [({0}, 8), (set(), 16), ({0, 1, 2}, 2)])
def test_full_list_node_metrics(frozen, list_size):
    # with a list as large as the node's code every codeword survives with its exact distance
    code = construct_raw(4, frozen)
    job = scl.job_from_code(code)
    rng = np.random.default_rng(9)
    for _ in range(20):
        llr = [int(v) for v in rng.integers(-40, 41, 4)]
        result = scl.decode(job, llr, None, list_size)
        hard = [int(v < 0) for v in llr]
        seen = {}
        for slot in result.slots:
            u = [0] * 4
            info = [t for t in range(4) if t not in frozen]
            for j, t in enumerate(info):
                u[t] = (slot.creg >> j) & 1
            x = list(scl.polar_transform(u))
            seen[tuple(x)] = slot.pm
        assert len(seen) == list_size
        distance = {x: sum(abs(llr[i]) for i in range(4) if x[i] != hard[i]) for x in seen}
        low = min(distance.values())
        assert {x: d - low for x, d in distance.items()} == seen


# frames through the whole chain

FRAME_CONFIGS = [
    ("DCI", 12, 108), ("DCI", 40, 216), ("DCI", 100, 216), ("DCI", 140, 864),
    ("DCI", 57, 1728), ("BCH", 32, 864), ("UCI", 12, 60), ("UCI", 19, 400), ("UCI", 16, 36),
    ("UCI", 100, 160), ("UCI", 100, 300), ("UCI", 50, 257), ("UCI", 189, 1500),
]


@pytest.mark.parametrize("config", FRAME_CONFIGS)
@pytest.mark.parametrize("list_size", [2, 4, 8])
def test_noiseless_frames_found(config, list_size):
    mode, a, e = config
    code = construct(mode, a, e)
    rntis = [0x1111, 0x2222] if mode == "DCI" else []
    job = scl.job_from_code(code, rntis)
    program = sch.decompose(code.leafmap)
    rng = np.random.default_rng(a * 7 + e)
    for _ in range(2):
        payload = channel.random_payload(a, rng)
        frame = channel.transmit(code, payload, None, rng, rnti=rntis[0] if rntis else None,
                                 c_init=0x5A5 if mode == "DCI" else None)
        result = scl.decode(job, frame["buffer"], program, list_size)
        assert result.status == scl.STATUS_FOUND
        assert result.payload == channel.payload_word(payload)
        assert result.metric == 0 and result.rnti_index == 0


def test_second_rnti_reports_index_one():
    code = construct("DCI", 40, 216)
    rntis = [0x4601, 0xC0DE, 0x1234]
    job = scl.job_from_code(code, rntis)
    rng = np.random.default_rng(21)
    for snr in (None, 2.0):
        payload = channel.random_payload(40, rng)
        frame = channel.transmit(code, payload, snr, rng, rnti=rntis[1], c_init=1234)
        result = scl.decode(job, frame["buffer"], None, 8)
        assert (result.status, result.rnti_index) == (scl.STATUS_FOUND, 1)
        assert result.payload == channel.payload_word(payload)
        other = scl.decode(scl.job_from_code(code, [0x4601, 0x1234]), frame["buffer"], None, 8)
        assert other.status == scl.STATUS_NOT_FOUND


def test_pc_leaf_takes_the_register_bit():
    decoder = bare_decoder(2, [0, 0])
    for slot in decoder.slots:
        slot.alpha[0] = np.array([-5])
    decoder.slots[1].z = 1 << (1 % scl.PC_REGISTER)
    decoder.op_pc(sch.Instr(sch.OP_PC, 0, 1, sch.PC, 0))
    # slot 0 is forced to 0 against a negative LLR and pays 5, slot 1 agrees with it
    assert [slot.pm for slot in decoder.slots] == [5, 0]
    assert [int(slot.right[0][0]) for slot in decoder.slots] == [0, 1]
    assert not any(entry[0] == "sel" for entry in decoder.trace)


def test_uci_with_pc_bits_decodes():
    for a, e in ((12, 60), (19, 400)):
        code = construct("UCI", a, e)
        assert code.n_pc == 3
        program = sch.decompose(code.leafmap)
        assert sum(1 for i in program if i.op == sch.OP_PC) == 3
        rng = np.random.default_rng(a)
        payload = channel.random_payload(a, rng)
        frame = channel.transmit(code, payload, 3.0, rng)
        result = scl.decode(scl.job_from_code(code), frame["buffer"], program, 8)
        assert result.status == scl.STATUS_FOUND
        assert result.payload == channel.payload_word(payload)


@pytest.mark.parametrize("config", [("DCI", 40, 216), ("UCI", 100, 300), ("BCH", 32, 864)])
def test_pure_noise_not_found(config):
    mode, a, e = config
    code = construct(mode, a, e)
    job = scl.job_from_code(code, [0x4601, 0xC0DE] if mode == "DCI" else [])
    program = sch.decompose(code.leafmap)
    rng = np.random.default_rng(31)
    not_found = 0
    all_failed = 0
    frames = 40
    for _ in range(frames):
        received = channel.quantize(channel.noise_soft(e, rng))
        buffer = ratematch.rate_recover(code, [int(v) for v in received])
        result = scl.decode(job, buffer, program, 8)
        not_found += result.status == scl.STATUS_NOT_FOUND
        all_failed += all(slot is None or slot.failed for slot in result.slots)
    assert not_found >= frames - 1
    assert all_failed >= frames // 2


def test_trace_metrics_stay_normalized():
    # full-scale noiseless LLRs drive early wrong paths through large rate-0 nodes
    code = construct("UCI", 189, 1500)
    rng = np.random.default_rng(3)
    payload = channel.random_payload(189, rng)
    frame = channel.transmit(code, payload, None, rng, scale=31.0)
    result = scl.decode(scl.job_from_code(code), frame["buffer"], None, 8, trace=True)
    assert result.payload == channel.payload_word(payload)
    peak = 0
    for entry in result.trace:
        if entry[0] != "state":
            continue
        metrics = [item[0] for item in entry[1] if item is not None]
        assert min(metrics) == 0 and max(metrics) <= scl.PM_MAX
        peak = max(peak, max(metrics))
    assert peak == scl.PM_MAX


def test_float_reference_decodes():
    code = construct("DCI", 64, 432)
    job = scl.job_from_code(code, [0xBEEF])
    rng = np.random.default_rng(2)
    for exact in (True, False):
        payload = channel.random_payload(64, rng)
        frame = channel.transmit(code, payload, 0.0, rng, rnti=0xBEEF, c_init=99)
        llr = channel.recover_float(code, channel.soft_to_llr(frame["soft"], 0.0), 99)
        result = floatscl.decode(job, llr, 8, exact)
        assert result.status == scl.STATUS_FOUND
        assert result.payload == channel.payload_word(payload)


# committed vectors

def read_keys(path):
    values = {}
    with open(path) as handle:
        for line in handle:
            key, _, value = line.partition("=")
            values[key.strip()] = value.strip()
    return values


def read_hex(path, bits):
    with open(path) as handle:
        values = [int(line, 16) for line in handle.read().split()]
    if bits == 8:
        return [v - 256 if v >= 128 else v for v in values]
    return values


def case_names():
    names = []
    if not os.path.isdir(CASES):
        return names
    for name in sorted(os.listdir(CASES)):
        path = os.path.join(CASES, name, "cfg.txt")
        if os.path.isfile(path) and read_keys(path).get("generator") == "scripts/gen_cases.py":
            names.append(name)
    return names


def test_cases_present():
    names = case_names()
    assert len(names) >= 40
    assert "dec_n8_worked_l8" in names and "dec_dci_a40_al2_r2rnti" in names


@pytest.mark.parametrize("name", case_names())
def test_case_files_match_model(name):
    folder = os.path.join(CASES, name)
    cfg = read_keys(os.path.join(folder, "cfg.txt"))
    expect = read_keys(os.path.join(folder, "expect.txt"))
    assert cfg["generator"] == "scripts/gen_cases.py"
    mode, a, crc_len = int(cfg["mode"]), int(cfg["a"]), int(cfg["crc_len"])
    n_log = int(cfg["n_log"])

    words = read_hex(os.path.join(folder, "sched.hex"), 32)
    program = [sch.decode_word(w) for w in words]
    lmap = [(w >> 8, w & 0xFF) for w in read_hex(os.path.join(folder, "leafmap.hex"), 11)]
    buffer = read_hex(os.path.join(folder, "llr.hex"), 8)
    assert len(buffer) == len(lmap) == 1 << n_log
    assert program == sch.decompose(lmap)
    assert len(program) == int(cfg["schedule_length"])

    rows = [crcmod.payload_row(a, j, crc_len) for j in range(a)] if crc_len else [0] * a
    init = crcmod.ones_init(a, crc_len, crcmod.DCI_ONES) if mode == scl.MODE_DCI else 0
    rntis = [int(cfg["rnti%d" % r], 16) for r in range(int(cfg["rnti_count"]))]
    job = scl.Job(mode, a, crc_len, init, rows, lmap, rntis)
    result = scl.decode(job, buffer, program, int(cfg["list_size"]))
    assert result.status == int(expect["status"])
    assert result.metric == int(expect["metric"])
    assert result.rnti_index == int(expect["rnti_index"])
    assert result.payload == int(expect["payload"], 16)

    t_core = sch.t_core(program, n_log)
    t_out = sch.t_out(int(cfg["k"]))
    assert (t_core, t_out) == (int(cfg["t_core"]), int(cfg["t_out"]))
    assert int(expect["done_offset"]) == t_core + t_out

    if mode != scl.MODE_RAW:
        code = construct(mode, a, int(cfg["e"]))
        assert [(t, c) for t, c in code.leafmap] == lmap
        received = read_hex(os.path.join(folder, "chan.hex"), 8)
        c_init = int(cfg["c_init"], 16) if int(cfg["descramble"]) else None
        assert ratematch.rate_recover(code, received, c_init) == buffer


def test_cases_regenerate_identically(tmp_path):
    out = tmp_path / "cases"
    subprocess.run([sys.executable, os.path.join(ROOT, "scripts", "gen_cases.py"),
                    "--out", str(out), "--jobs", "2"], check=True, cwd=ROOT,
                   stdout=subprocess.DEVNULL)
    fresh = sorted(os.listdir(out))
    assert fresh == case_names()
    for name in fresh:
        files = sorted(os.listdir(out / name))
        assert files == sorted(os.listdir(os.path.join(CASES, name)))
        match, mismatch, errors = filecmp.cmpfiles(out / name, os.path.join(CASES, name), files,
                                                   shallow=False)
        assert not mismatch and not errors, (name, mismatch, errors)

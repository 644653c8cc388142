#!/usr/bin/env python3
"""Decoder engine test vectors from the fixed-point model.

Writes one folder per case (cfg.txt, chan.hex, llr.hex, sched.hex,
leafmap.hex, expect.txt).  With no option it regenerates the committed
directed and random cases; --frames writes a larger random batch; --sweep
prints the schedule-store and T_core maxima over every legal configuration.
"""

import argparse
import math
import os
import shutil
import sys
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv", "model"))

from fslmodel import nr  # noqa: E402
from fslmodel import channel, scl  # noqa: E402
from fslmodel import schedule as sch  # noqa: E402
from fslmodel import scramble  # noqa: E402
from fer import read_points  # noqa: E402

GENERATOR = "scripts/gen_cases.py"
DEFAULT_OUT = os.path.join("dv", "tests", "cases")

WORKED_LLRS = (1.34, -0.21, 0.84, 0.05, 3.44, -2.74, -0.41, -1.62)
WORKED_FROZEN = (0, 1, 2, 4)
WORKED_SCALE = 8.0

RNTI_LIST = (0x4601, 0xC0DE, 0x1234, 0xFFFE)
CCE_LLRS = 108
DCI_AGGREGATION = (1, 2, 4, 8, 16)
BCH_E = 864
DCI_A_RANGE = range(12, 141)
UCI_A_MIN = 12

MODE_NAMES = {0: "dci", 1: "bch", 2: "uci", 3: "raw"}


class CaseError(RuntimeError):
    pass


def case(name, mode, a, e, seed, snr=None, list_size=8, rntis=None, tx=0,
         expect=None, noise=False, tx_rnti=None, scale=channel.DEFAULT_SCALE, event=None):
    return {
        "name": name, "mode": mode, "a": a, "e": e, "seed": seed, "snr": snr,
        "list_size": list_size, "rntis": rntis, "tx": tx, "expect": expect,
        "noise": noise, "tx_rnti": tx_rnti, "scale": scale, "event": event,
    }


class FirstSplitWatch(scl.Decoder):
    """Records the first splits of R1 and SPC nodes at which, with every slot live,
    one parent keeps both children and its copy goes to a slot whose own node state
    (h, magnitudes, m and x) differs from the parent's."""

    def __init__(self, job, list_size):
        super().__init__(job, list_size, trace=True)
        self.node = None
        self.copies = []

    def op_r1(self, instr):
        self.node = instr
        super().op_r1(instr)

    def op_spc(self, instr):
        self.node = instr
        super().op_spc(instr)

    def split(self, penalties, apply):
        node, self.node = self.node, None
        if node is None:
            return super().split(penalties, apply)
        before = [None if slot is None else
                  (slot.node.m, tuple(slot.node.h), tuple(slot.node.mag), tuple(slot.node.x))
                  for slot in self.slots]
        super().split(penalties, apply)
        if all(state is not None for state in before):
            for target, entry in enumerate(self.trace[-1][1]):
                if entry[0] != target and before[target] != before[entry[0]]:
                    self.copies.append((node.op, target, entry[0]))


def directed_cases():
    cases = []
    for size in (8, 4, 2):
        cases.append(case("dec_n8_worked_l%d" % size, "RAW", 4, 8, 0, list_size=size,
                          expect="found"))

    three = list(RNTI_LIST[:3])
    cases += [
        case("dec_dci_a40_al2_r2rnti", "DCI", 40, 216, 11, 0.0, rntis=three, tx=1, expect="found"),
        case("dec_dci_a40_al2_r2rnti_l4", "DCI", 40, 216, 11, 0.0, 4, three, 1, "found"),
        case("dec_dci_a40_al2_r2rnti_l2", "DCI", 40, 216, 11, 0.0, 2, three, 1, "found"),
        case("dec_dci_a40_al4_r4rnti", "DCI", 40, 432, 12, -2.0, rntis=list(RNTI_LIST), tx=3,
             expect="found"),
        case("dec_dci_a40_al2_otherrnti", "DCI", 40, 216, 13, 3.0, rntis=three,
             expect="not_found", tx_rnti=0x7777),
        case("dec_dci_a140_al8", "DCI", 140, 864, 14, -1.0, rntis=[RNTI_LIST[0]], expect="found"),
        case("dec_dci_a12_al1", "DCI", 12, 108, 15, 0.0, rntis=[RNTI_LIST[1]], expect="found"),
        case("dec_dci_a57_al16", "DCI", 57, 1728, 16, -6.0, rntis=[RNTI_LIST[0]], expect="found"),
        case("dec_dci_a100_al2_short", "DCI", 100, 216, 17, 4.0, rntis=[RNTI_LIST[2]],
             expect="found"),
        case("dec_dci_a100_al2_short_l4", "DCI", 100, 216, 17, 4.0, 4, [RNTI_LIST[2]], 0,
             "found"),
        case("dec_dci_a64_al4_noiseless", "DCI", 64, 432, 18, None, rntis=[RNTI_LIST[3]],
             expect="found"),
        case("dec_dci_a64_al4_strong", "DCI", 64, 432, 19, 8.0, rntis=[RNTI_LIST[0]],
             expect="found", scale=31.0),
        case("dec_bch_a32", "BCH", 32, BCH_E, 21, -3.0, expect="found"),
        case("dec_bch_a32_l2", "BCH", 32, BCH_E, 21, -3.0, 2, expect="found"),
        case("dec_uci_crc6_a12_e60", "UCI", 12, 60, 31, 1.0, expect="found"),
        case("dec_uci_crc6_a16_e36", "UCI", 16, 36, 32, 6.0, expect="found"),
        case("dec_uci_crc6_a19_e400", "UCI", 19, 400, 33, -6.0, expect="found"),
        case("dec_uci_crc6_a19_e400_l4", "UCI", 19, 400, 33, -6.0, 4, expect="found"),
        case("dec_uci_crc11_a100_e160", "UCI", 100, 160, 34, 5.0, expect="found"),
        case("dec_uci_crc11_a100_e300", "UCI", 100, 300, 35, 0.0, expect="found"),
        case("dec_uci_crc11_a100_e300_l4", "UCI", 100, 300, 35, 0.0, 4, expect="found"),
        case("dec_uci_crc11_a100_e1200", "UCI", 100, 1200, 36, -5.0, expect="found"),
        case("dec_uci_crc11_a100_e1200_strong", "UCI", 100, 1200, 39, 4.0, expect="found",
             scale=31.0),
        case("dec_uci_a189_e1500_saturate", "UCI", 189, 1500, 40, None, expect="found",
             scale=31.0),
        case("dec_uci_crc11_a50_e255", "UCI", 50, 255, 37, 0.0, expect="found"),
        case("dec_uci_crc11_a50_e256", "UCI", 50, 256, 37, 0.0, expect="found"),
        case("dec_uci_crc11_a50_e257", "UCI", 50, 257, 37, 0.0, expect="found"),
        case("dec_uci_a180_n1024", "UCI", 180, 1500, 38, -4.0, expect="found"),
        case("dec_dci_a40_al2_r1_copy_l8", "DCI", 40, 216, 100, 0.0, rntis=three,
             expect="found", event=sch.OP_R1),
        case("dec_dci_a40_al2_r1_copy_l2", "DCI", 40, 216, 100, 0.0, 2, three,
             expect="found", event=sch.OP_R1),
        case("dec_dci_a40_al2_spc_copy_l8", "DCI", 40, 216, 101, 0.0, rntis=three,
             expect="found", event=sch.OP_SPC),
        case("dec_dci_a40_al2_spc_copy_l2", "DCI", 40, 216, 102, 0.0, 2, three,
             expect="found", event=sch.OP_SPC),
        case("dec_noise_allfail_dci_a40_al2", "DCI", 40, 216, 41, rntis=three, noise=True,
             expect="allfail"),
        case("dec_noise_allfail_dci_a136_al8", "DCI", 136, 864, 46, rntis=[RNTI_LIST[0]],
             noise=True, expect="allfail"),
        case("dec_noise_rntimiss_dci_a136_al8", "DCI", 136, 864, 42, rntis=[RNTI_LIST[0]],
             noise=True, expect="rntimiss"),
        case("dec_noise_allfail_bch", "BCH", 32, BCH_E, 43, noise=True, expect="allfail"),
        case("dec_noise_allfail_uci_a100_e300", "UCI", 100, 300, 44, noise=True,
             expect="allfail"),
        case("dec_noise_allfail_uci_a189_n1024", "UCI", 189, 1500, 45, noise=True,
             expect="allfail"),
    ]
    return cases


def random_cases():
    cases = []
    for snr in (-5.0, -4.0, -3.0):
        for frame in range(5):
            seed = 1000 + int((snr + 10) * 10) * 10 + frame
            cases.append(case("dec_dci_a136_al8_snr%s_f%d" % (snr_tag(snr), frame), "DCI", 136,
                              864, seed, snr, rntis=[RNTI_LIST[0], RNTI_LIST[1]],
                              tx=frame % 2))
    for snr in (-6.0, -5.5, -5.0):
        for frame in range(5):
            seed = 2000 + int((snr + 10) * 10) * 10 + frame
            cases.append(case("dec_uci_a189_e1500_snr%s_f%d" % (snr_tag(snr), frame), "UCI",
                              189, 1500, seed, snr))
    for frame in range(3):
        cases.append(case("dec_dci_a136_al8_l2_snrm4p0_f%d" % frame, "DCI", 136, 864,
                          3000 + frame, -4.0, 2, [RNTI_LIST[0]]))
        cases.append(case("dec_uci_a60_e200_l4_snr0p0_f%d" % frame, "UCI", 60, 200,
                          3100 + frame, 0.0, 4))
    return cases


def snr_tag(snr):
    text = ("%.1f" % abs(snr)).replace(".", "p")
    return ("m" if snr < 0 else "") + text


def build_code(spec):
    if spec["mode"] == "RAW":
        return nr.construct_raw(8, WORKED_FROZEN)
    return nr.construct(spec["mode"], spec["a"], spec["e"])


def make_frame(spec, code):
    """Received 6-bit LLRs, channel buffer, sent payload and scrambling seed."""
    rng = np.random.default_rng(spec["seed"])
    if spec["mode"] == "RAW":
        received = channel.quantize(WORKED_LLRS, WORKED_SCALE)
        buffer = [int(v) for v in received]
        return received, buffer, 0b1100, None, None

    dci = spec["mode"] == "DCI"
    rntis = spec["rntis"] or []
    c_init = scramble.pdcch_c_init(0, int(rng.integers(0, 1008))) if dci else None
    if spec["noise"]:
        soft = channel.noise_soft(code.E, rng)
        received = channel.quantize(soft, spec["scale"])
        buffer = nr_recover(code, received, c_init)
        return received, buffer, None, None, c_init

    payload = channel.random_payload(code.A, rng)
    tx_rnti = None
    if dci:
        tx_rnti = spec["tx_rnti"] if spec["tx_rnti"] is not None else rntis[spec["tx"]]
    frame = channel.transmit(code, payload, spec["snr"], rng, rnti=tx_rnti, c_init=c_init,
                             scale=spec["scale"])
    return frame["received"], frame["buffer"], channel.payload_word(payload), tx_rnti, c_init


def nr_recover(code, received, c_init):
    from fslmodel import ratematch
    return ratematch.rate_recover(code, [int(v) for v in received], c_init)


def hex8(value):
    return "%02x" % (int(value) & 0xFF)


def write_lines(path, lines):
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def generate(spec, out_dir, trace_dir=None):
    code = build_code(spec)
    received, buffer, sent, tx_rnti, c_init = make_frame(spec, code)
    rntis = spec["rntis"] or []
    job = scl.job_from_code(code, rntis)
    program = sch.decompose(code.leafmap)
    # the engine splits its root with F and cannot run a code that is one node
    if program[0].op != sch.OP_F or program[0].stage != code.n:
        raise CaseError("case %s has a node instruction at its root" % spec["name"])
    if spec["event"] is None:
        result = scl.decode(job, buffer, program, spec["list_size"], trace=trace_dir is not None)
    else:
        watch = FirstSplitWatch(job, spec["list_size"])
        result = watch.run(buffer, program)
        if not any(op == spec["event"] for op, _, _ in watch.copies):
            raise CaseError("case %s has no first %s split that copies a parent into "
                            "another live slot" % (spec["name"], sch.OP_NAMES[spec["event"]]))
    check_intent(spec, result, sent)

    k = sch.info_count(code.leafmap)
    t_core = sch.t_core(program, code.n)
    t_out = sch.t_out(k)
    folder = os.path.join(out_dir, spec["name"])
    os.makedirs(folder, exist_ok=True)

    mode = int(code.mode)
    cfg = [
        ("case", spec["name"]),
        ("generator", GENERATOR),
        ("mode", mode),
        ("mode_name", MODE_NAMES[mode]),
        ("n_log", code.n),
        ("a", code.A),
        ("k", k),
        ("e", code.E),
        ("crc_len", code.crc_len),
        ("n_pc", code.n_pc),
        ("rate", code.rate),
        ("list_size", spec["list_size"]),
        ("rnti_count", len(job.rntis)),
    ]
    for r in range(4):
        cfg.append(("rnti%d" % r, "%04x" % (job.rntis[r] if r < len(job.rntis) else 0)))
    cfg += [
        ("descramble", 0 if c_init is None else 1),
        ("c_init", "%08x" % (c_init or 0)),
        ("schedule_length", len(program)),
        ("t_core", t_core),
        ("t_out", t_out),
        ("seed", spec["seed"]),
    ]
    if spec["noise"]:
        cfg.append(("input", "noise"))
    elif spec["mode"] == "RAW":
        cfg.append(("input", "worked_example_x%d" % int(WORKED_SCALE)))
    elif spec["snr"] is None:
        cfg.append(("input", "noiseless"))
    else:
        cfg.append(("snr_db", "%.2f" % spec["snr"]))
    if spec["mode"] != "RAW":
        cfg.append(("llr_scale", "%g" % spec["scale"]))
    if sent is not None:
        cfg.append(("tx_payload", "%x" % sent))
    if tx_rnti is not None:
        cfg.append(("tx_rnti", "%04x" % tx_rnti))
    write_lines(os.path.join(folder, "cfg.txt"), ["%s = %s" % item for item in cfg])

    write_lines(os.path.join(folder, "chan.hex"), [hex8(v) for v in received])
    write_lines(os.path.join(folder, "llr.hex"), [hex8(v) for v in buffer])
    write_lines(os.path.join(folder, "sched.hex"),
                ["%08x" % sch.encode_word(instr) for instr in program])
    write_lines(os.path.join(folder, "leafmap.hex"),
                ["%03x" % sch.leafmap_word(entry) for entry in code.leafmap])
    digits = max(1, -(-code.A // 4))
    expect = [
        ("status", result.status),
        ("metric", result.metric),
        ("rnti_index", result.rnti_index),
        ("payload", "%0*x" % (digits, result.payload)),
        ("done_offset", t_core + t_out),
    ]
    write_lines(os.path.join(folder, "expect.txt"), ["%s = %s" % item for item in expect])
    if trace_dir is not None:
        os.makedirs(trace_dir, exist_ok=True)
        with open(os.path.join(trace_dir, spec["name"] + ".trace"), "w") as handle:
            handle.write(scl.format_trace(result.trace))
    return spec["name"], outcome_kind(spec, result, sent), result.status, result.payload, sent


def generate_safe(spec, out_dir, trace_dir):
    try:
        return generate(spec, out_dir, trace_dir)
    except CaseError as error:
        return str(error)


def check_intent(spec, result, sent):
    """Directed cases must show what they were written for."""
    intent = spec["expect"]
    if intent is None:
        return
    if intent == "found":
        ok = result.status == scl.STATUS_FOUND and result.payload == sent
        if ok and spec["mode"] == "DCI":
            ok = result.rnti_index == spec["tx"]
    elif intent == "not_found":
        ok = result.status == scl.STATUS_NOT_FOUND
    elif intent == "rntimiss":
        ok = (result.status == scl.STATUS_NOT_FOUND
              and any(slot is not None and not slot.failed for slot in result.slots))
    else:
        ok = (result.status == scl.STATUS_NOT_FOUND
              and all(slot is None or slot.failed for slot in result.slots))
    if not ok:
        raise CaseError("case %s does not show %s (status %d)" % (spec["name"], intent,
                                                                  result.status))


def random_batch(frames, seed, modes=("DCI", "BCH", "UCI")):
    """Random configurations of the given modes near their waterfall."""
    rng = np.random.default_rng(seed)
    specs = []
    while len(specs) < frames:
        mode = modes[int(rng.integers(0, len(modes)))]
        if mode == "DCI":
            a = int(rng.integers(12, 141))
            e = CCE_LLRS * DCI_AGGREGATION[int(rng.integers(0, 5))]
        elif mode == "BCH":
            a, e = 32, BCH_E
        else:
            a = int(rng.integers(UCI_A_MIN, 190))
            low = a + (6 if a <= 19 else 11)
            e = int(round(math.exp(rng.uniform(math.log(low), math.log(nr.E_MAX)))))
        try:
            code = nr.construct(mode, a, e)
        except nr.ConstructionError:
            continue
        rate = 2.0 * code.K / e
        threshold = 10.0 * math.log10(2.0 ** rate - 1.0)
        snr = round(threshold + float(rng.uniform(0.0, 4.0)), 2)
        list_size = int(rng.choice([2, 4, 8, 8, 8, 8]))
        noise = bool(rng.random() < 0.05)
        rnti_count = int(rng.integers(1, 5))
        rntis = [int(v) for v in rng.choice(1 << 16, rnti_count, replace=False)]
        tx = int(rng.integers(0, rnti_count))
        specs.append(case("rnd_%05d_%s_a%d_e%d" % (len(specs), mode.lower(), a, e), mode, a, e,
                          int(rng.integers(0, 1 << 31)), snr, list_size,
                          rntis if mode == "DCI" else None, tx, None, noise))
    return specs


def fer_batch(frames, seed):
    """Frames of the frame error rate configurations at their operating points, in turn."""
    configs = list(read_points().items())
    specs = []
    for index in range(frames):
        name, (mode, a, e, snr, _) = configs[index % len(configs)]
        specs.append(case("fer_%s_snr%s_f%04d" % (name, snr_tag(snr), index), mode, a, e,
                          seed * 1_000_000 + index, snr,
                          rntis=[RNTI_LIST[0]] if mode == "DCI" else None))
    return specs


def outcome_kind(spec, result, sent):
    if result.status == scl.STATUS_FOUND:
        return "found" if result.payload == sent else "found with a wrong payload"
    if all(slot is None or slot.failed for slot in result.slots):
        return "not found, all paths failed"
    return "not found, a path passed its CRC bits but matched no RNTI"


def sweep_point(item):
    mode, a, e = item
    try:
        code = nr.construct(mode, a, e)
    except nr.ConstructionError:
        return None
    program = sch.decompose(code.leafmap)
    if program[0].op != sch.OP_F or program[0].stage != code.n:
        raise CaseError("%s A=%d E=%d has a node instruction at its root" % (mode, a, e))
    k = sch.info_count(code.leafmap)
    return (mode, a, e, code.N, len(program), sch.t_core(program, code.n), sch.t_out(k))


def sweep_items():
    items = [("BCH", 32, BCH_E)]
    for a in DCI_A_RANGE:
        for level in DCI_AGGREGATION:
            items.append(("DCI", a, CCE_LLRS * level))
    for a in range(UCI_A_MIN, nr.K_MAX + 1):
        crc_len = 6 if a <= 19 else 11
        k = a + crc_len
        if k > nr.K_MAX:
            break
        seen_repetition = set()
        for e in range(k, nr.E_MAX + 1):
            n = 1 << nr.select_n(k, e, nr.N_MAX_BY_MODE[nr.Mode.UCI])
            # with E >= N the frozen set depends on E only through the PC weight flag
            if e >= n:
                key = (n, crc_len == 6 and e - k + nr.PC_BITS > nr.PC_WM_THRESHOLD)
                if key in seen_repetition:
                    continue
                seen_repetition.add(key)
            items.append(("UCI", a, e))
    return items


def sweep(processes):
    items = sweep_items()
    with Pool(processes) as pool:
        points = [p for p in pool.imap_unordered(sweep_point, items, chunksize=64) if p]
    print("configurations evaluated: %d (UCI E >= N folded by N and PC weight flag)" % len(points))
    groups = (("downlink DCI+BCH", ("DCI", "BCH")), ("uplink UCI", ("UCI",)),
              ("all modes", ("DCI", "BCH", "UCI")))
    for label, modes in groups:
        for size in sorted({p[3] for p in points if p[0] in modes}):
            group = [p for p in points if p[3] == size and p[0] in modes]
            longest = max(group, key=lambda p: p[4])
            slowest = max(group, key=lambda p: p[5] + p[6])
            print("%-16s N = %4d: max schedule length %4d words incl. END (%s A=%d E=%d), "
                  "max T_core %5d, max T_core + T_out %5d (%s A=%d E=%d)"
                  % (label, size, longest[4], longest[0], longest[1], longest[2],
                     max(p[5] for p in group), slowest[5] + slowest[6], slowest[0],
                     slowest[1], slowest[2]))
    for mode, a, e in (("DCI", 136, 864), ("UCI", 189, 1500)):
        point = sweep_point((mode, a, e))
        print("%s A=%d E=%d: N = %d, K = %d, length %d, T_core %d, T_out %d, sum %d"
              % (mode, a, e, point[3], a + (24 if mode == "DCI" else 11), point[4], point[5],
                 point[6], point[5] + point[6]))


def own_cases(out):
    """Case folders in out that this script wrote, so others' cases survive a rebuild."""
    names = []
    if not os.path.isdir(out):
        return names
    for name in sorted(os.listdir(out)):
        path = os.path.join(out, name, "cfg.txt")
        if os.path.isfile(path):
            with open(path) as handle:
                if "generator = %s\n" % GENERATOR in handle.read():
                    names.append(name)
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=None, help="output folder")
    parser.add_argument("--frames", type=int, default=0, help="random batch size")
    parser.add_argument("--seed", type=int, default=1, help="random batch seed")
    parser.add_argument("--modes", default="dci,bch,uci", help="modes of the random batch")
    parser.add_argument("--fer-frames", type=int, default=0,
                        help="batch drawn from the frame error rate configurations")
    parser.add_argument("--trace", default=None, help="folder for per-instruction traces")
    parser.add_argument("--sweep", action="store_true", help="print the configuration sweep")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()

    if args.sweep:
        sweep(args.jobs)
        return

    if args.fer_frames:
        out = args.out or os.path.join("build", "cases", "fer_s%d" % args.seed)
        specs = fer_batch(args.fer_frames, args.seed)
    elif args.frames:
        out = args.out or os.path.join("build", "cases", "random_s%d" % args.seed)
        modes = tuple(m.strip().upper() for m in args.modes.split(",") if m.strip())
        specs = random_batch(args.frames, args.seed, modes)
    else:
        out = args.out or DEFAULT_OUT
        specs = directed_cases() + random_cases()
        for name in own_cases(out):
            shutil.rmtree(os.path.join(out, name))
    os.makedirs(out, exist_ok=True)

    with Pool(args.jobs) as pool:
        outcomes = pool.starmap(generate_safe, [(spec, out, args.trace) for spec in specs])
    failures = [text for text in outcomes if isinstance(text, str)]
    if failures:
        for text in failures:
            print(text, file=sys.stderr)
        sys.exit(1)
    results = outcomes
    found = sum(1 for _, _, status, _, _ in results if status == scl.STATUS_FOUND)
    correct = sum(1 for _, _, status, payload, sent in results
                  if status == scl.STATUS_FOUND and payload == sent)
    print("%d cases in %s: %d FOUND (%d with the sent payload), %d NOT_FOUND"
          % (len(results), out, found, correct, len(results) - found))
    if args.fer_frames:
        kinds = {}
        for name, kind, _, _, _ in results:
            config = name.split("_")[1]
            kinds.setdefault(kind, {}).setdefault(config, 0)
            kinds[kind][config] += 1
        for kind, counts in sorted(kinds.items()):
            print("  %-58s %5d  (%s)" % (kind, sum(counts.values()),
                                        ", ".join("%s %d" % item for item in sorted(counts.items()))))
        # the batch must hold a decode of each outcome the engine reports
        missing = [kind for kind in ("found", "not found, all paths failed") if kind not in kinds]
        if missing:
            print("FAIL the batch has no frame that is %s" % " or ".join(missing))
            sys.exit(1)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Frame error rate of the fixed-point list decoder against the floating-point references.

Every frame goes through QPSK over AWGN at Es/N0 per symbol.  The
fixed-point decoder sees it through the 6-bit demapper and the engine's
rate recovery, and the two floating-point decoders (exact f and min-sum f)
through exact LLRs and floating-point rate recovery.  A frame is in error
unless the status is FOUND with the sent payload (and the sent RNTI for
DCI).  The crossing of FER 1e-2 is interpolated in log10(FER) between the
two measured points on either side of it, which must be at most 0.25 dB
apart.  The decoders are the frame-batched forms of the models
(fslmodel.batch), which dv/model/tests/test_batch.py checks against them.
"""

import argparse
import math
import os
import sys
import time
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv", "model"))

from fslmodel import batch, channel, construct, scl  # noqa: E402
from fslmodel import schedule as sch  # noqa: E402

POINTS_FILE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv", "tests",
                           "cases", "fer_points.txt")
RNTI = 0x4601
C_INIT = 0x2A5
TARGET_FER = 1e-2
TARGET_GAP_DB = 0.25
BRACKET_DB = 0.25
CHUNK = 1000
DECODERS = ("fixed", "exact", "minsum")


def read_points(path=POINTS_FILE):
    """name -> (mode, A, E, operating point, Es/N0 points) from the case file."""
    configs = {}
    with open(path) as handle:
        for line in handle:
            line = line.split("#")[0].split()
            if not line:
                continue
            name, mode, a, e, frames_snr = line[:5]
            points = tuple(float(v) for v in line[5:])
            if not points:
                raise ValueError("configuration %s has no points" % name)
            configs[name] = (mode, int(a), int(e), float(frames_snr), points)
    return configs


_LINKS = {}


def setup(mode, a, e):
    key = (mode, a, e)
    if key not in _LINKS:
        code = construct(mode, a, e)
        dci = mode == "DCI"
        job = scl.job_from_code(code, [RNTI] if dci else [])
        program = sch.decompose(code.leafmap)
        link = batch.Link(code, RNTI if dci else None, C_INIT if dci else None)
        _LINKS[key] = (code, job, program, link)
    return _LINKS[key]


def chunk_seed(seed, config, snr, chunk):
    return [seed, config, int(round(snr * 100)) + 10000, chunk]


def run_chunk(task):
    name, config, mode, a, e, snr, seed, chunk, frames, list_size, scale = task
    code, job, program, link = setup(mode, a, e)
    rng = np.random.default_rng(chunk_seed(seed, config, snr, chunk))
    payload, _, soft = link.frames(frames, snr, rng)
    sent = batch.payload_words(payload)
    buffer = link.recover_fixed(channel.quantize(soft, scale))
    llr = link.recover_float(channel.soft_to_llr(soft, snr))
    outcomes = (
        batch.FixedBatch(job, list_size, program).run(buffer),
        batch.FloatBatch(job, list_size, exact=True).run(llr),
        batch.FloatBatch(job, list_size, exact=False).run(llr),
    )
    errors = []
    for outcome in outcomes:
        good = ((outcome.status == scl.STATUS_FOUND) & (outcome.payload == sent).all(axis=1)
                & (outcome.rnti_index == 0))
        errors.append(int(frames - good.sum()))
    return name, snr, frames, errors


def crossing(curve, target):
    """(Es/N0 at target, lower point, upper point) or None when no close pair brackets it."""
    for (snr_low, errors_low, frames_low), (snr_high, errors_high, frames_high) in zip(curve, curve[1:]):
        fer_low = errors_low / frames_low
        fer_high = errors_high / frames_high
        if fer_low >= target >= fer_high:
            if fer_high == 0 or snr_high - snr_low > BRACKET_DB + 1e-9:
                return None
            slope = (math.log10(fer_high) - math.log10(fer_low)) / (snr_high - snr_low)
            if slope == 0:
                return snr_low, snr_low, snr_high
            return snr_low + (math.log10(target) - math.log10(fer_low)) / slope, snr_low, snr_high
    return None


def report(name, config, args, totals, seconds):
    mode, a, e, _, points = config
    code = construct(mode, a, e)
    print("%s: %s A=%d E=%d N=%d K=%d rate %s, PC bits %d, L=%d, LLR scale %g, seed %d, %.0f s"
          % (name, mode, a, e, code.N, code.K, code.rate, code.n_pc, args.list_size, args.scale,
             args.seed, seconds))
    print("  Es/N0 dB  Eb/N0 dB  frames  errors fixed  exact  min-sum   FER fixed  exact     min-sum")
    curves = {decoder: [] for decoder in DECODERS}
    for snr in points:
        frames, errors = totals[snr]
        for decoder, count in zip(DECODERS, errors):
            curves[decoder].append((snr, count, frames))
        print("  %8.2f  %8.2f  %6d  %12d  %5d  %7d   %.2e  %.2e  %.2e"
              % ((snr, channel.eb_n0_db(snr, code.A, e), frames) + tuple(errors)
                 + tuple(count / frames for count in errors)))
    at = {decoder: crossing(curves[decoder], TARGET_FER) for decoder in DECODERS}
    for decoder in DECODERS:
        if at[decoder] is None:
            print("  %s: FER %.0e not bracketed by two points at most %.2f dB apart"
                  % (decoder, TARGET_FER, BRACKET_DB))
        else:
            print("  %s: FER %.0e at Es/N0 %.3f dB (between %.2f and %.2f dB)"
                  % ((decoder, TARGET_FER) + at[decoder]))
    passed = True
    nearest = min(curves["fixed"], key=lambda point: abs(math.log10(max(point[1], 0.5) / point[2])
                                                       - math.log10(TARGET_FER)))[0]
    if nearest != config[3]:
        print("  %s: operating point %.2f dB of the points file is not the point nearest FER %.0e "
              "(%.2f dB), FAIL" % (name, config[3], TARGET_FER, nearest))
        passed = False
    if any(at[decoder] is None for decoder in DECODERS):
        print("  %s: gap not measured, FAIL" % name)
        return False
    for reference in ("exact", "minsum"):
        gap = at["fixed"][0] - at[reference][0]
        verdict = "PASS" if gap <= TARGET_GAP_DB else "FAIL"
        passed &= gap <= TARGET_GAP_DB
        print("  %s: gap against %s f %.3f dB (target %.2f) %s"
              % (name, reference, gap, TARGET_GAP_DB, verdict))
    return passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--frames", type=int, default=20000, help="frames per point")
    parser.add_argument("--config", nargs="*", help="configurations of the points file")
    parser.add_argument("--snr", type=float, nargs="*", help="Es/N0 points in dB instead of the file's")
    parser.add_argument("--points", default=POINTS_FILE)
    parser.add_argument("--list-size", type=int, default=8)
    parser.add_argument("--scale", type=float, default=channel.DEFAULT_SCALE,
                        help="demapper scale, 6-bit units per nominal amplitude")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

    configs = read_points(args.points)
    names = args.config or list(configs)
    order = list(configs)
    tasks = []
    for name in names:
        mode, a, e, frames_snr, points = configs[name]
        if args.snr:
            configs[name] = (mode, a, e, frames_snr, tuple(args.snr))
        for snr in configs[name][4]:
            for chunk, start in enumerate(range(0, args.frames, CHUNK)):
                tasks.append((name, order.index(name), mode, a, e, snr, args.seed, chunk,
                              min(CHUNK, args.frames - start), args.list_size, args.scale))
    # longest codes first, so the pool ends together
    tasks.sort(key=lambda task: -task[4] * task[8])

    start = time.time()
    totals = {name: {snr: [0, [0, 0, 0]] for snr in configs[name][4]} for name in names}
    done = 0
    with Pool(args.jobs) as pool:
        for name, snr, frames, errors in pool.imap_unordered(run_chunk, tasks):
            entry = totals[name][snr]
            entry[0] += frames
            entry[1] = [x + y for x, y in zip(entry[1], errors)]
            done += 1
            if done % 10 == 0 or done == len(tasks):
                print("%d of %d chunks, %.0f s" % (done, len(tasks), time.time() - start),
                      file=sys.stderr, flush=True)

    results = [report(name, configs[name], args, totals[name], time.time() - start)
               for name in names]
    sys.exit(0 if all(results) else 1)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Frame error rate of the fixed-point list decoder against the floating-point reference.

Both decoders see the same frames: QPSK over AWGN at Es/N0 per symbol,
the fixed-point model through the 6-bit demapper and rate recovery, the
reference through exact LLRs and floating-point rate recovery.  A frame
is in error unless the status is FOUND with the sent payload (and the
sent RNTI for DCI).  The gap is read at FER 1e-2 by interpolating
log10(FER) linearly in Es/N0.
"""

import argparse
import math
import os
import sys
import time
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv", "model"))

from fslmodel import channel, construct, floatscl, scl  # noqa: E402
from fslmodel import schedule as sch  # noqa: E402

CONFIGS = {
    "dci": ("DCI", 136, 864, (-4.0, -3.5, -3.0, -2.5, -2.0)),
    "uci": ("UCI", 189, 1500, (-6.0, -5.5, -5.25, -5.0, -4.75, -4.5, -4.25)),
}
RNTI = 0x4601
TARGET_FER = 1e-2
TARGET_GAP_DB = 0.25
CHUNK = 100


def run_chunk(task):
    mode, a, e, snr, seed, frames, list_size, scale, exact = task
    code = construct(mode, a, e)
    dci = mode == "DCI"
    job = scl.job_from_code(code, [RNTI] if dci else [])
    program = sch.decompose(code.leafmap)
    rng = np.random.default_rng(seed)
    fixed_errors = 0
    float_errors = 0
    for _ in range(frames):
        payload = channel.random_payload(a, rng)
        word = channel.payload_word(payload)
        c_init = 0x2A5 if dci else None
        frame = channel.transmit(code, payload, snr, rng, rnti=RNTI if dci else None,
                                 c_init=c_init, scale=scale)
        fixed = scl.decode(job, frame["buffer"], program, list_size)
        fixed_errors += not (fixed.status == scl.STATUS_FOUND and fixed.payload == word)
        llr = channel.recover_float(code, channel.soft_to_llr(frame["soft"], snr), c_init)
        reference = floatscl.decode(job, llr, list_size, exact)
        float_errors += not (reference.status == scl.STATUS_FOUND and reference.payload == word)
    return snr, fixed_errors, float_errors, frames


def crossing(points, target):
    """Es/N0 where the FER curve crosses target, or None when no two points bracket it."""
    for (snr_low, fer_low), (snr_high, fer_high) in zip(points, points[1:]):
        if fer_low >= target >= fer_high and fer_low > 0 and fer_high > 0:
            if fer_low == fer_high:
                return snr_low
            slope = (math.log10(fer_high) - math.log10(fer_low)) / (snr_high - snr_low)
            return snr_low + (math.log10(target) - math.log10(fer_low)) / slope
    return None


def measure(name, args):
    mode, a, e, default_points = CONFIGS[name]
    points = args.snr or default_points
    code = construct(mode, a, e)
    tasks = []
    for index, snr in enumerate(points):
        remaining = args.frames
        chunk = 0
        while remaining > 0:
            count = min(CHUNK, remaining)
            seed = args.seed * 1_000_003 + index * 10_007 + chunk
            tasks.append((mode, a, e, snr, seed, count, args.list_size, args.scale, not args.minsum))
            remaining -= count
            chunk += 1
    start = time.time()
    totals = {snr: [0, 0, 0] for snr in points}
    with Pool(args.jobs) as pool:
        for snr, fixed, reference, frames in pool.imap_unordered(run_chunk, tasks):
            totals[snr][0] += fixed
            totals[snr][1] += reference
            totals[snr][2] += frames

    print("%s A=%d E=%d N=%d K=%d L=%d, %d frames per point, LLR scale %g, reference f %s, %.0f s"
          % (mode, a, e, code.N, code.K, args.list_size, args.frames, args.scale,
             "min-sum" if args.minsum else "exact", time.time() - start))
    print("  Es/N0 dB  Eb/N0 dB  FER fixed   FER float")
    fixed_curve = []
    float_curve = []
    for snr in points:
        fixed, reference, frames = totals[snr]
        fixed_curve.append((snr, fixed / frames))
        float_curve.append((snr, reference / frames))
        print("  %8.2f  %8.2f  %9.2e   %9.2e" % (snr, channel.eb_n0_db(snr, code.A, e),
                                               fixed / frames, reference / frames))
    fixed_at = crossing(fixed_curve, TARGET_FER)
    float_at = crossing(float_curve, TARGET_FER)
    if fixed_at is None or float_at is None:
        print("  FER %.0e not bracketed by the points: gap not measured" % TARGET_FER)
        return False
    gap = fixed_at - float_at
    verdict = "PASS" if gap <= TARGET_GAP_DB else "FAIL"
    print("  FER %.0e at Es/N0 %.2f dB fixed, %.2f dB float: gap %.2f dB (target %.2f) %s"
          % (TARGET_FER, fixed_at, float_at, gap, TARGET_GAP_DB, verdict))
    return gap <= TARGET_GAP_DB


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--frames", type=int, default=20000, help="frames per point")
    parser.add_argument("--config", choices=sorted(CONFIGS) + ["all"], default="all")
    parser.add_argument("--snr", type=float, nargs="*", help="Es/N0 points in dB")
    parser.add_argument("--list-size", type=int, default=8)
    parser.add_argument("--scale", type=float, default=channel.DEFAULT_SCALE,
                        help="demapper scale, 6-bit units per nominal amplitude")
    parser.add_argument("--minsum", action="store_true", help="min-sum f in the reference")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()

    names = sorted(CONFIGS) if args.config == "all" else [args.config]
    results = [measure(name, args) for name in names]
    sys.exit(0 if all(results) else 1)


if __name__ == "__main__":
    main()

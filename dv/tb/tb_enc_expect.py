#!/usr/bin/env python3
"""Encode jobs and their expected coded-bit streams, computed by the reference model.

Each job is one block: a header line

    job <mode> <A> <E> <rnti> <tag> <n_log> <kind> <words> <beats>

then the 256-bit payload as 64 hex digits (bit j is a_j), then <words> lines of the
codeword x as 64-bit hex words (word w holds x_64w .. x_64w+63, bit i in bit i), then
<beats> lines of the expected stream beats as 64-bit hex words. kind is 0 for
repetition (E >= N), 1 for puncturing and 2 for shortening.
"""

import argparse
import random

from fslmodel import ConstructionError, Mode, construct, nr
from fslmodel.encoder import encode_steps

KIND = {nr.RATE_REPETITION: 0, nr.RATE_PUNCTURING: 1, nr.RATE_SHORTENING: 2}
A_RANGE = {Mode.DCI: (12, 140), Mode.BCH: (32, 32), Mode.UCI: (12, 189)}


def words(bits, width=64):
    out = []
    for first in range(0, len(bits), width):
        value = 0
        for i, bit in enumerate(bits[first:first + width]):
            value |= (bit & 1) << i
        out.append(value)
    return out


def triangle(side):
    return side * (side + 1) // 2


def pick_e(rng, mode, A):
    """E near a mother-code length, far from it, or near a triangle size for UCI."""
    crc = 24 if mode != Mode.UCI else (6 if A <= 19 else 11)
    K = A + crc
    style = rng.choice(["edge", "edge", "far", "triangle"] if mode == Mode.UCI
                       else ["edge", "edge", "far"])
    if style == "edge":
        base = 1 << rng.randint(5, 10)
        return base + rng.choice([-1, 0, 1])
    if style == "triangle":
        side = rng.randint(8, 128)
        return triangle(side) + rng.choice([-1, 0, 1])
    return rng.randint(K, 8192)


def job(rng, mode=None, A=None, E=None, tag=None):
    while True:
        job_mode = mode if mode is not None else rng.choice([Mode.DCI, Mode.BCH, Mode.UCI])
        low, high = A_RANGE[job_mode]
        job_a = A if A is not None else rng.randint(low, high)
        job_e = E if E is not None else pick_e(rng, job_mode, job_a)
        rnti = rng.randint(0, 0xFFFF) if job_mode == Mode.DCI else 0
        try:
            code = construct(job_mode, job_a, job_e, rnti if job_mode == Mode.DCI else None)
        except ConstructionError:
            if E is not None:
                raise
            continue
        payload = [rng.randint(0, 1) for _ in range(job_a)]
        steps = encode_steps(code, payload, rnti if job_mode == Mode.DCI else None)
        return {
            "mode": int(job_mode), "A": job_a, "E": job_e, "rnti": rnti,
            "tag": tag if tag is not None else rng.randint(0, 0xFFFF),
            "n_log": code.n, "kind": KIND[code.rate], "payload": payload,
            "x": words(steps["x"]), "beats": words(steps["bits"]),
        }


def write(jobs, path):
    with open(path, "w") as out:
        for item in jobs:
            out.write("job {mode} {A} {E} {rnti} {tag} {n_log} {kind} {0} {1}\n".format(
                len(item["x"]), len(item["beats"]), **item))
            out.write("%064x\n" % words(item["payload"], 256)[0])
            for value in item["x"] + item["beats"]:
                out.write("%016x\n" % value)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--count", type=int, default=300)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--runs", type=int, default=4,
                        help="back-to-back runs of one configuration, for the interval check")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    jobs = []
    # straddling E for every mode and mother-code length
    for mode in (Mode.DCI, Mode.BCH, Mode.UCI):
        for n_log in range(5, 11):
            for delta in (-1, 0, 1):
                low, high = A_RANGE[mode]
                A = min(high, max(low, 12 + n_log))
                try:
                    jobs.append(job(rng, mode, A, (1 << n_log) + delta))
                except ConstructionError:
                    pass
    # the largest triangle and the largest E
    jobs.append(job(rng, Mode.UCI, 189, 8192))
    jobs.append(job(rng, Mode.UCI, 20, triangle(127)))
    jobs.append(job(rng, Mode.DCI, 140, 8192))
    while len(jobs) < args.count:
        jobs.append(job(rng))
    # back-to-back runs of one configuration each: short and long codewords, short and
    # long streams, and the coded-bit interleaver
    fixed = [(Mode.DCI, 20, 64), (Mode.BCH, 32, 864), (Mode.DCI, 140, 1000), (Mode.DCI, 40, 100),
             (Mode.UCI, 30, 300), (Mode.UCI, 189, 4000)]
    for index in range(len(fixed) + args.runs):
        if index < len(fixed):
            first = job(rng, *fixed[index])
        else:
            first = job(rng)
        mode, A, E = Mode(first["mode"]), first["A"], first["E"]
        jobs.append(first)
        for _ in range(5):
            jobs.append(job(rng, mode, A, E))
    write(jobs, args.out)


if __name__ == "__main__":
    main()

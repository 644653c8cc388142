#!/usr/bin/env python3
"""Expected channel buffers of the rate-recovery unit, computed by the reference model.

Writes one block per job: a header line

    case <n_log> <K> <E> <descramble> <c_init> <pdcch> <llr_offset> <first_cce>
         <al_log2> <duration> <engine> <buffer> <seed> <t_rr> <interleaved>
         <coreset_cces> <bundle> <il_size> <shift> <uci>

followed by the N expected channel LLRs (8-bit two's complement, two hex digits a
line). The occasion buffers hold occasion_llr(seed, buffer, offset), which the
testbench computes the same way. t_rr is the rate-recovery time of the
interface specification: sort + reads + max(32, N/16) + 10, with reads = 12 x
the aggregation level for a PDCCH candidate in a CORESET of two or three
symbols or with interleaved mapping, 2W + 5 for a UCI job, whose LLRs are
coded-bit interleaved, and ceil(E/16) otherwise, and sort = 64 for an
interleaved candidate and 0 otherwise. W is the sum over r = 0 to T - 1 of
ceil((T - r)/16), where T is the smallest integer with T(T + 1)/2 >= E.

UCI cases are made only for a build with coded-bit deinterleaving. Besides
random ones they cover E at every triangle size T(T + 1)/2 and one either
side for a spread of T, T mod 16 at every value, E = 8192, and E = N - 1, N
and N + 1 for every N of the build.
"""

import argparse
import random
from types import SimpleNamespace

from fslmodel import ConstructionError, construct, nr, ratematch
from fslmodel.job import DecodeDescriptor, candidate_llr_offsets

BUFFER_LLRS = 16384
RR_FIXED = 10
RR_SORT = 64
# legal (duration, bundle code) pairs and sizes of the interleaved mapping
SIZES = {0: 2, 1: 3, 2: 6}


def occasion_llr(seed, buffer, offset):
    mixed = (offset * 2654435761 + (seed * 8 + buffer) * 97531) & 0xFFFFFFFF
    value = (mixed >> 13) & 63
    return value - 64 if value >= 32 else value


def walk_beats(E):
    T = 0
    while T * (T + 1) // 2 < E:
        T += 1
    return sum(-(-(T - r) // 16) for r in range(T))


def t_rr(desc, N, uci=False):
    if desc.pdcch and (desc.duration != 1 or desc.interleaved):
        reads = 12 << desc.al_log2
    elif uci:
        reads = 2 * walk_beats(desc.e) + 5
    else:
        reads = -(-desc.e // 16)
    sort = RR_SORT if desc.pdcch and desc.interleaved else 0
    return sort + reads + max(32, N // 16) + RR_FIXED


def synthetic(rng, n_max_log, uci=False, E=None, n=None):
    """A rate-matching configuration of any N, K and E, without the code limits."""
    if n is None:
        n = rng.randint(5, n_max_log)
    N = 1 << n
    kind = rng.choice(["edge", "short", "wide"])
    if E is not None:
        pass
    elif kind == "edge":
        E = max(1, rng.choice([N - 1, N, N + 1, N // 2 + 1, (3 * N) // 4, (3 * N) // 4 + 1,
                               N - 15, N + 15, 2 * N, 2 * N + 7]))
    elif kind == "short":
        E = rng.randint(max(1, N // 4), N + 32)
    else:
        E = rng.randint(N, 8192)
    K = rng.randint(1, min(E, 200))
    code = SimpleNamespace(N=N, n=n, E=E, K=K, rate=nr.rate_matching_kind(K, E, N),
                           subblock=nr.subblock_pattern(N), interleave_coded=uci)
    desc = DecodeDescriptor(mode=2 if uci else 0, e=E, llr_offset=rng.randint(0, BUFFER_LLRS - E))
    return code, desc


def uci_code(rng, n_max_log):
    """A UCI job as the model constructs it."""
    while True:
        A = rng.randint(12, 189)
        E = rng.choice([rng.randint(A + 20, 400), rng.randint(A + 20, 2000), rng.randint(A + 20, 8192)])
        try:
            code = construct("UCI", A, E)
        except ConstructionError:
            continue
        if code.n > n_max_log:
            continue
        desc = DecodeDescriptor(mode=2, a=A, e=E, llr_offset=rng.randint(0, BUFFER_LLRS - E))
        return code, desc


def uci_directed(rng, n_max_log):
    """Triangle sizes and one either side, every T mod 16, E = 8192, E = N - 1, N and N + 1."""
    sizes = set()
    for T in list(range(2, 20)) + list(range(20, 128, 7)) + [127, 128]:
        size = T * (T + 1) // 2
        sizes.update(E for E in (size - 1, size, size + 1) if 1 <= E <= 8192)
    for residue in range(16):
        T = 16 * rng.randint(1, 7) + residue
        sizes.add(rng.randint((T - 1) * T // 2 + 1, T * (T + 1) // 2))
    sizes.add(8192)
    jobs = [synthetic(rng, n_max_log, uci=True, E=E) for E in sorted(sizes)]
    for n in range(5, n_max_log + 1):
        for E in ((1 << n) - 1, 1 << n, (1 << n) + 1):
            jobs.append(synthetic(rng, n_max_log, uci=True, E=E, n=n))
    jobs.append(synthetic(rng, n_max_log, uci=True, E=8192, n=n_max_log))
    return jobs


def pdcch(rng, n_max_log):
    """A DCI candidate of a non-interleaved CORESET, as the model constructs it."""
    while True:
        al_log2 = rng.randint(0, 4)
        level = 1 << al_log2
        duration = rng.randint(1, 3)
        cces = rng.randint(level, 40)
        cces -= cces % 6 if cces >= 12 else 0
        cces = max(cces, level)
        first = rng.randint(0, cces - level)
        first -= first % level
        E = 108 * level
        A = rng.randint(12, 140)
        try:
            code = construct("DCI", A, E)
        except ConstructionError:
            continue
        if code.n > n_max_log:
            continue
        offset = rng.randint(0, BUFFER_LLRS - 108 * cces)
        desc = DecodeDescriptor(mode=0, a=A, e=E, pdcch=True, llr_offset=offset, first_cce=first,
                                coreset_cces=cces, al_log2=al_log2, duration=duration)
        if rng.random() < 0.5:
            bundles = [b for b in SIZES if (SIZES[b] in (3, 6)) == (duration == 3) or SIZES[b] == 6]
            desc.bundle = rng.choice(bundles)
            desc.il_size = rng.choice(list(SIZES))
            if (6 * cces) % (SIZES[desc.bundle] * SIZES[desc.il_size]):
                continue
            desc.interleaved = True
            desc.shift = rng.randint(0, 274)
        return code, desc


def case_lines(rng, code, desc, engines):
    uci = bool(code.interleave_coded)
    seed = rng.randint(0, 1 << 20)
    buffer = rng.randint(0, 1)
    engine = rng.randint(0, engines - 1)
    descramble = rng.random() < 0.7
    c_init = rng.randint(0, (1 << 31) - 1)
    llrs = [occasion_llr(seed, buffer, i) for i in candidate_llr_offsets(desc)]
    channel = ratematch.rate_recover(code, llrs, c_init if descramble else None)
    header = (f"case {code.n} {code.K} {desc.e} {int(descramble)} {c_init} {int(desc.pdcch)} "
              f"{desc.llr_offset} {desc.first_cce} {desc.al_log2} {desc.duration} {engine} "
              f"{buffer} {seed} {t_rr(desc, code.N, uci)} {int(desc.interleaved)} "
              f"{desc.coreset_cces} {desc.bundle} {desc.il_size} {desc.shift} {int(uci)}")
    return [header] + [f"{value & 0xFF:02x}" for value in channel]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--n-max", type=int, default=512)
    parser.add_argument("--engines", type=int, default=2)
    parser.add_argument("--count", type=int, default=200)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--uplink", type=int, default=0, help="random UCI cases, and the directed ones")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    n_max_log = args.n_max.bit_length() - 1
    lines = []
    for index in range(args.count):
        maker = pdcch if index % 3 == 0 else synthetic
        code, desc = maker(rng, n_max_log)
        lines += case_lines(rng, code, desc, args.engines)
    if args.uplink:
        # a stream of its own, so the downlink cases stay as they were
        rng = random.Random(args.seed + 1)
        jobs = uci_directed(rng, n_max_log)
        for index in range(args.uplink):
            jobs.append(uci_code(rng, n_max_log) if index % 2 else
                        synthetic(rng, n_max_log, uci=True))
        rng.shuffle(jobs)
        for code, desc in jobs:
            lines += case_lines(rng, code, desc, args.engines)
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()

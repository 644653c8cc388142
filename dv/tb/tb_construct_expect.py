#!/usr/bin/env python3
"""Expected results of the construction unit, computed by the reference model.

Writes one block per configuration: a header line

    case <mode> <A> <E> <legal> <n_log> <K> <crc_len> <t_core> <t_out> <t_cons> <lm_words> <sch_words>

followed by the leaf-map words and the schedule words in hex, one a line.
t_cons is the unit's run time from the start cycle to the done cycle:
151 + N/8 + (schedule length, END included) for a legal configuration and
9 for a refused one.
"""

import argparse
import multiprocessing
import random

from fslmodel import ConstructionError, construct
from fslmodel import nr, schedule

MODES = {"DCI": 0, "BCH": 1, "UCI": 2, "RAW": 3}
CONS_FIXED = 151
CONS_REFUSED = 9
PDCCH_E = [108 * level for level in (1, 2, 4, 8, 16)]
BCH_E = [56, 57, 100, 128, 200, 255, 256, 300, 511, 512, 864, 1000, 8192]
REFUSED = [
    ("RAW", 40, 100), ("DCI", 11, 432), ("DCI", 141, 864), ("DCI", 140, 163),
    ("BCH", 31, 864), ("BCH", 33, 864), ("UCI", 11, 500), ("UCI", 190, 8192),
    ("UCI", 255, 8192), ("DCI", 40, 0), ("DCI", 40, 8193), ("UCI", 40, 16383),
    ("UCI", 12, 18), ("UCI", 12, 19), ("UCI", 12, 20), ("UCI", 19, 27),
    ("UCI", 20, 30), ("DCI", 12, 35),
]
# longest schedules of the sweep over every legal configuration
LONGEST = [("DCI", 135, 353), ("DCI", 140, 353), ("BCH", 32, 289), ("UCI", 188, 433),
           ("UCI", 176, 577)]


def configurations(seed, uci_count):
    rng = random.Random(seed)
    configs = [("DCI", A, E) for A in range(12, 141) for E in PDCCH_E]
    configs += [("BCH", 32, E) for E in BCH_E]
    configs += list(REFUSED) + list(LONGEST)
    # parity-check bits at the legal edge and the minimum-weight threshold
    for A in range(12, 20):
        K = A + 6
        configs += [("UCI", A, E) for E in (K + 3, K + 4, K + 189, K + 190, 1024, 8192)]
    # rate matching edges around every mother code length
    for N in (32, 64, 128, 256, 512, 1024):
        for E in (N - 1, N, N + 1, N // 2 + 1, (3 * N) // 4, (3 * N) // 4 + 1):
            for A in (12, 20, 40, 100, 189):
                configs.append(("UCI", A, E))
    # random spread, log-uniform in E
    for _ in range(uci_count):
        A = rng.randint(12, 189)
        E = int(round(2 ** rng.uniform(4.5, 13.0)))
        configs.append(("UCI", A, E))
    for _ in range(uci_count // 4):
        A = rng.randint(12, 140)
        E = rng.randint(A + 24, 1100)
        configs.append(("DCI", A, E))
    return configs


def expect(mode, A, E, n_max):
    try:
        code = construct(mode, A, E)
    except ConstructionError:
        code = None
    if code is None or code.N > n_max:
        return [f"case {MODES[mode]} {A} {E} 0 0 0 0 0 0 {CONS_REFUSED} 0 0"]
    program = schedule.decompose(code.leafmap)
    words = [schedule.encode_word(instr) for instr in program]
    lm = code.leafmap_words()
    lm_words = []
    for base in range(0, code.N, 8):
        word = 0
        for lane, entry in enumerate(lm[base:base + 8]):
            word |= entry << (11 * lane)
        lm_words.append(word)
    t_core = schedule.t_core(program, code.n)
    t_out = schedule.t_out(code.K)
    t_cons = CONS_FIXED + code.N // 8 + len(words)
    lines = [f"case {MODES[mode]} {A} {E} 1 {code.n} {code.K} {code.crc_len} "
             f"{t_core} {t_out} {t_cons} {len(lm_words)} {len(words)}"]
    lines += [f"{word:022x}" for word in lm_words]
    lines += [f"{word:08x}" for word in words]
    return lines


def longest_schedule(job):
    """Longest schedule of one (mode, A) over every E, for N up to 512 and 1024."""
    mode, A = job
    best = {}
    seen = set()
    crc_len = 24 if mode != "UCI" else (6 if A <= 19 else 11)
    for E in range(A + crc_len, 8193):
        # from E = N up, the code depends only on N and the PC row-weight flag
        N = 1 << nr.select_n(A + crc_len, E, nr.N_MAX_BY_MODE[nr.Mode[mode]])
        key = (N, crc_len == 6 and E - A - crc_len + 3 > 192)
        if E >= N:
            if key in seen:
                continue
            seen.add(key)
        try:
            code = construct(mode, A, E)
        except ConstructionError:
            continue
        length = len(schedule.decompose(code.leafmap))
        for n_max in (512, 1024):
            if code.N <= n_max and length > best.get(n_max, (0,))[0]:
                best[n_max] = (length, mode, A, E, code.N)
    return best


def sweep(processes):
    jobs = [("DCI", A) for A in range(12, 141)] + [("BCH", 32)]
    jobs += [("UCI", A) for A in range(12, 190)]
    with multiprocessing.Pool(processes) as pool:
        results = pool.map(longest_schedule, jobs, chunksize=1)
    for n_max in (512, 1024):
        length, mode, A, E, N = max(result[n_max] for result in results if n_max in result)
        print(f"DEC_N_MAX {n_max}: longest schedule {length} words ({mode} A {A} E {E} N {N})")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", help="expected-results file")
    parser.add_argument("--sweep", type=int, metavar="PROCESSES",
                        help="report the longest schedule over every legal configuration")
    parser.add_argument("--n-max", type=int, default=1024, help="DEC_N_MAX of the build")
    parser.add_argument("--seed", type=int, default=20261)
    parser.add_argument("--uci", type=int, default=400, help="random UCI configurations")
    args = parser.parse_args()
    if args.sweep:
        sweep(args.sweep)
        return
    if not args.out:
        parser.error("--out is required")
    configs = configurations(args.seed, args.uci)
    with open(args.out, "w") as handle:
        handle.write(f"{len(configs)}\n")
        for mode, A, E in configs:
            handle.write("\n".join(expect(mode, A, E, args.n_max)) + "\n")


if __name__ == "__main__":
    main()

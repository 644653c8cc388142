#!/usr/bin/env python3
"""Expected codewords of the encoder front end, computed by the reference model.

Writes sections of jobs for tb_enc_front. A section starts with

    section <name> <jobs>

and each job is one line

    job <mode> <A> <E> <rnti> <payload> <n_log> <kind> <words> <t_cons> <x_0> ... <x_(words-1)>

with the RNTI, the payload (bit j = a_j) and the codeword words (bit i of word w is
x_(64w+i)) in hex. kind is 0 for repetition, 1 for puncturing and 2 for shortening,
and t_cons is the construction time 151 + N/8 + (schedule length, END included).
"""

import argparse
import random

from fslmodel import ConstructionError, construct, schedule
from fslmodel import encoder, nr

MODES = {"DCI": 0, "BCH": 1, "UCI": 2}
KINDS = {nr.RATE_REPETITION: 0, nr.RATE_PUNCTURING: 1, nr.RATE_SHORTENING: 2}
CONS_FIXED = 151
RNTIS = [0x0000, 0xFFFF, 0x1234, 0xC3A5, 0x0001]
PDCCH_E = [108 * level for level in (1, 2, 4, 8, 16)]

# mother code length edges, parity-check bits and CRC11
DIRECTED = [
    ("UCI", 12, 21), ("UCI", 12, 32), ("UCI", 19, 28), ("UCI", 15, 40), ("UCI", 12, 64),
    ("UCI", 12, 207), ("UCI", 12, 208), ("UCI", 19, 214), ("UCI", 19, 215),
    ("UCI", 16, 1000), ("UCI", 13, 8192), ("UCI", 20, 40), ("UCI", 20, 8192),
    ("UCI", 189, 1500), ("UCI", 189, 8192), ("UCI", 100, 1023), ("UCI", 100, 700),
    ("DCI", 12, 108), ("DCI", 140, 864), ("DCI", 135, 353), ("DCI", 40, 1728),
    ("BCH", 32, 864), ("BCH", 32, 56), ("BCH", 32, 8192),
]
# back-to-back runs, one configuration each, from N = 32 to 1024
HIT_RUNS = [("UCI", 14, 30), ("DCI", 24, 108), ("DCI", 57, 216), ("UCI", 12, 60),
            ("DCI", 100, 864), ("UCI", 150, 2000)]
HIT_RUN_JOBS = 24
# nine configurations in turn over eight cache slots, so every job misses
MISS_CYCLE = [("DCI", 41, 432), ("BCH", 32, 300), ("UCI", 17, 500), ("UCI", 77, 900),
              ("DCI", 99, 864), ("UCI", 25, 100), ("DCI", 13, 216), ("UCI", 180, 4000),
              ("BCH", 32, 1500)]
MISS_ROUNDS = 3
RESET_JOBS = [("UCI", 18, 250), ("DCI", 70, 432), ("BCH", 32, 864), ("UCI", 33, 1100)]


def random_config(rng):
    while True:
        mode = rng.choice(["DCI", "DCI", "BCH", "UCI", "UCI", "UCI"])
        if mode == "DCI":
            A = rng.randint(12, 140)
            E = rng.choice(PDCCH_E) if rng.random() < 0.6 else rng.randint(A + 24, 1100)
        elif mode == "BCH":
            A = 32
            E = rng.randint(56, 1200)
        else:
            A = rng.randint(12, 19) if rng.random() < 0.4 else rng.randint(20, 189)
            E = int(round(2 ** rng.uniform(4.4, 13.0)))
        try:
            construct(mode, A, E)
        except ConstructionError:
            continue
        return mode, A, E


class Jobs:
    def __init__(self, rng):
        self.rng = rng
        self.t_cons = {}

    def line(self, config):
        mode, A, E = config
        rnti = self.rng.choice(RNTIS + [self.rng.randrange(1 << 16)]) if mode == "DCI" else 0
        code = construct(mode, A, E, rnti if mode == "DCI" else None)
        payload = [self.rng.randrange(2) for _ in range(A)]
        c = encoder.attach_crc(code, payload, rnti if mode == "DCI" else None)
        u = encoder.assign_u(code, encoder.input_interleave(code, c))
        x = encoder.polar_transform(u)
        words = []
        for base in range(0, code.N, 64):
            words.append(sum(bit << i for i, bit in enumerate(x[base:base + 64])))
        if config not in self.t_cons:
            self.t_cons[config] = CONS_FIXED + code.N // 8 + len(schedule.decompose(code.leafmap))
        payload_word = sum(bit << j for j, bit in enumerate(payload))
        fields = [MODES[mode], A, E, f"{rnti:04x}", f"{payload_word:048x}", code.n,
                  KINDS[code.rate], len(words), self.t_cons[config]]
        return "job " + " ".join(str(f) for f in fields) + " " + \
            " ".join(f"{word:016x}" for word in words)


def random_section(rng, count):
    """Runs of one configuration drawn from a pool, so that hits and misses mix."""
    pool = list(DIRECTED) + [random_config(rng) for _ in range(40)]
    configs = []
    for config in DIRECTED:
        configs.append(config)
    while len(configs) < count:
        config = rng.choice(pool)
        configs.extend([config] * rng.choice([1, 1, 2, 3, 5]))
    return configs[:count]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, help="expected-results file")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=300, help="jobs of the random section")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    jobs = Jobs(rng)
    sections = [
        ("random", random_section(rng, args.jobs)),
        ("reset", RESET_JOBS),
        ("miss", MISS_CYCLE * MISS_ROUNDS),
    ]
    for config in HIT_RUNS:
        sections.append(("hit", [config] * HIT_RUN_JOBS))
    with open(args.out, "w") as handle:
        for name, configs in sections:
            handle.write(f"section {name} {len(configs)}\n")
            for config in configs:
                handle.write(jobs.line(config) + "\n")


if __name__ == "__main__":
    main()

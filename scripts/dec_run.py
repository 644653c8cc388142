#!/usr/bin/env python3
"""Run decoder engine cases on dv/tb/tb_dec.sv.

Cases are grouped by the engine build they need.  Each group is split into
chunks of about equal simulated cycles, and each chunk runs back to back in one
simulation, --jobs simulations at a time.  The first chunk of each group also
runs the bench's reset tests.  A case that fails is run again alone, with and
without fsl_construct, to show where the fault sits.  Prints one PASS or FAIL
line per case and per bench test, then 'N passed, N failed'.
"""

import argparse
import os
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

RESULT = re.compile(r"^RESULT (PASS|FAIL) (\S+?)(?::\s*(.*))?$")
UCI = 2
RAW = 3
SOLO_RERUNS = 12
BENCH_TESTS = ("reset_mid_decode", "reset_mid_decode_and_load")


def read_cfg(folder):
    cfg = {}
    with open(os.path.join(folder, "cfg.txt")) as handle:
        for line in handle:
            if "=" in line:
                key, value = line.split("=", 1)
                cfg[key.strip()] = value.strip()
    return cfg


def variant_of(folder):
    """Engine build for a case: UCI and N = 1024 need the uplink engine."""
    cfg = read_cfg(folder)
    mode, n_log, list_size = int(cfg["mode"]), int(cfg["n_log"]), int(cfg["list_size"])
    if mode == UCI or n_log > 9:
        return "v1024_l%d_u1" % list_size, mode
    return "v512_l%d_u0" % list_size, mode


def cost_of(folder):
    """Simulated work of a case: its decode cycles times the list size."""
    cfg = read_cfg(folder)
    return (int(cfg["t_core"]) + int(cfg["t_out"])) * int(cfg["list_size"])


def split(groups, jobs):
    """Chunks (variant, index, folders), heaviest first, about two per job in all.

    A chunk keeps at least two cases where its group has them, so that cases still
    run back to back.
    """
    costs = {f: cost_of(f) for folders in groups.values() for f in folders}
    total = sum(costs.values()) or 1
    chunks = []
    for variant, folders in sorted(groups.items()):
        share = sum(costs[f] for f in folders)
        count = max(1, min(len(folders) // 2, round(2 * jobs * share / total)))
        loads = [0] * count
        members = [[] for _ in range(count)]
        for folder in sorted(folders, key=lambda f: -costs[f]):
            index = loads.index(min(loads))
            members[index].append(folder)
            loads[index] += costs[folder]
        for index in range(count):
            chunks.append((loads[index], variant, index, sorted(members[index])))
    chunks.sort(key=lambda chunk: (-chunk[0], chunk[1], chunk[2]))
    return [chunk[1:] for chunk in chunks]


def simulate(binary, args, log, timeout):
    with open(log, "w") as handle:
        try:
            proc = subprocess.run([binary] + args, stdout=handle, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=timeout)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    results = {}
    with open(log, errors="replace") as handle:
        for line in handle:
            match = RESULT.match(line.strip())
            if match:
                results[match.group(2)] = (match.group(1), match.group(3) or "")
    return code, results


def coverage_file(log):
    """Each simulation writes its coverage data next to its log, not into the working folder."""
    return "+verilator+coverage+file+" + log[:-len(".log")] + ".dat"


def run_chunk(variant, index, folders, args):
    directory = os.path.join(args.build, variant)
    binary = os.path.join(directory, "Vtb_dec")
    rows = []
    if not os.path.isfile(binary):
        return [(os.path.basename(f), "FAIL", "no bench binary %s" % binary) for f in folders]
    label = variant if index == 0 else "%s.%d" % (variant, index)
    listing = os.path.join(directory, "%s.%d.list" % (args.tag, index))
    with open(listing, "w") as handle:
        handle.write("".join(os.path.abspath(f) + "\n" for f in folders))
    seed = ["+seed=%d" % args.seed, "+verilator+seed+%d" % args.seed, "+verilator+rand+reset+2"]
    log = os.path.join(directory, "%s.%d.log" % (args.tag, index))
    code, results = simulate(binary, ["+caselist=" + listing, "+reset_test=%d" % (index == 0),
                                      coverage_file(log)] + seed, log, args.timeout)

    for folder in folders:
        name = os.path.basename(folder)
        verdict, reason = results.pop(name, ("FAIL", "no result (exit %s, log %s)" % (code, log)))
        rows.append((name, verdict, reason))
    if index == 0:
        for name in BENCH_TESTS:
            results.setdefault(name, ("FAIL", "no result (exit %s, log %s)" % (code, log)))
    for name, (verdict, reason) in sorted(results.items()):
        rows.append(("%s[%s]" % (name, label), verdict, reason))
    if code != 0 and all(verdict == "PASS" for _, verdict, _ in rows):
        rows.append(("simulation[%s]" % label, "FAIL", "exit %s, log %s" % (code, log)))

    # a failure seen back to back is run alone, then alone without fsl_construct
    reruns = 0
    for index, (name, verdict, reason) in enumerate(rows):
        folder = next((f for f in folders if os.path.basename(f) == name), None)
        if verdict == "PASS" or folder is None or reruns >= SOLO_RERUNS:
            continue
        reruns += 1
        notes = []
        for label, extra in (("alone", []), ("alone, construct bypassed", ["+bypass_construct=1"])):
            if extra and variant_of(folder)[1] == RAW:
                continue
            solo_log = os.path.join(directory, "%s.%s%s.log" % (args.tag, name, "".join(extra)))
            solo_code, solo = simulate(binary, ["+case=" + os.path.abspath(folder),
                                                "+reset_test=0", coverage_file(solo_log)]
                                       + extra + seed, solo_log, args.timeout)
            solo_verdict, _ = solo.get(name, ("FAIL", ""))
            notes.append("%s %s" % (label, solo_verdict))
        rows[index] = (name, verdict, "%s [%s]" % (reason, "; ".join(notes)))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="*", help="case folders")
    parser.add_argument("--build", required=True, help="bench build folder")
    parser.add_argument("--binaries", action="store_true", help="print the bench binaries needed")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tag", default="cases", help="name of the run's list and log files")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="simulations at a time (default: the usable cores)")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per simulation")
    args = parser.parse_args()

    groups = {}
    rows = []
    for folder in args.cases:
        try:
            variant, _ = variant_of(folder)
            cost_of(folder)
        except (OSError, KeyError, ValueError) as error:
            rows.append((os.path.basename(folder), "FAIL", "unreadable cfg.txt: %s" % error))
            continue
        groups.setdefault(variant, []).append(folder)

    if args.binaries:
        print(" ".join(os.path.join(args.build, v, "Vtb_dec") for v in sorted(groups)))
        return 0 if groups else 1

    if not args.cases:
        print("FAIL no case given")
        print("0 passed, 1 failed")
        return 1
    chunks = split(groups, args.jobs)

    # lists and coverage data of an earlier split would be taken for this run's
    for variant in groups:
        directory = os.path.join(args.build, variant)
        for name in os.listdir(directory) if os.path.isdir(directory) else []:
            if name.startswith(args.tag + ".") and name.endswith((".list", ".dat")):
                os.remove(os.path.join(directory, name))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = pool.map(lambda chunk: (chunk[:2], run_chunk(*chunk, args)), chunks)
        for _, chunk_rows in sorted(results):
            rows += chunk_rows

    for name, verdict, reason in rows:
        print("%s %s%s" % (verdict, name, ": " + reason if verdict == "FAIL" else ""))
    failures = sum(1 for _, verdict, _ in rows if verdict != "PASS")
    print("%d passed, %d failed" % (len(rows) - failures, failures))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

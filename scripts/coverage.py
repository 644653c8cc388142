#!/usr/bin/env python3
"""Merge the benches' Verilator coverage data and report it against the targets.

Every data file named on the command line must exist. They are merged with
verilator_coverage, and the merged file is read back point by point. Line and
branch figures are given per RTL file and per build file list, every cover
property of the bound checkers must appear in the data with a nonzero count,
and every exclusion must name a reason and match a point. Prints one FAIL line
per unmet check and ends with PASS or FAIL.
"""

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict

POINT = re.compile(r"^C '(.*)' (\d+)$")
COVER = re.compile(r"^\s*(?:(\w+)\s*:\s*)?cover\s+property\b")
LABEL = re.compile(r"^\s*(\w+)\s*:\s*$")
RANGE = re.compile(r"^(\d+)(?:-(\d+))?$")


def parse_key(key):
    fields = {}
    for item in key.split("\x01")[1:]:
        name, _, value = item.partition("\x02")
        fields[name] = value
    return fields


def lines_of(span, default):
    """Source lines of a point: its S field ("7", "5-6" or "3,8-9"), else its own line."""
    lines = set()
    for part in (span or str(default)).split(","):
        match = RANGE.match(part)
        if not match:
            raise ValueError("bad line span %r" % span)
        first = int(match.group(1))
        lines.update(range(first, int(match.group(2) or first) + 1))
    return lines


def read_waivers(path, failures):
    waivers = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 2)
            match = RANGE.match(words[1]) if len(words) > 1 else None
            if len(words) < 3 or not match:
                failures.append("%s:%d: not 'FILE LINE[-LINE] REASON': %s" % (path, number, text))
                continue
            first = int(match.group(1))
            waivers.append({"file": words[0], "lines": set(range(first, int(match.group(2) or first) + 1)),
                            "reason": words[2], "where": "%s:%d" % (path, number), "used": False})
    return waivers


def build_files(path):
    files = []
    with open(path) as handle:
        for text in handle:
            text = text.strip()
            if text.startswith("rtl/") and text.endswith(".v"):
                files.append(text)
    return files


def cover_properties(paths):
    """(file, lines, label) of every cover property; a label may stand on the line before."""
    covers = []
    for path in paths:
        label = None
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                match = COVER.match(text)
                if match:
                    name = match.group(1) or (label[1] if label else "unnamed")
                    lines = (number, label[0]) if label and not match.group(1) else (number,)
                    covers.append((path, lines, name))
                match = LABEL.match(text)
                label = (number, match.group(1)) if match else None
    return covers


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def uncovered_blocks(lines):
    """Runs of consecutive uncovered lines, longest first."""
    runs, start, last = [], None, None
    for line in sorted(lines):
        if start is not None and line == last + 1:
            last = line
            continue
        if start is not None:
            runs.append((start, last))
        start = last = line
    if start is not None:
        runs.append((start, last))
    return sorted(runs, key=lambda run: (run[0] - run[1], run[0]))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", nargs="*", help="coverage data files of the test runs")
    parser.add_argument("--build", action="append", default=[], metavar="NAME=FILELIST")
    parser.add_argument("--checkers", nargs="+", default=[], help="files whose cover properties must be hit")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--known", help="list whose 'cover LABEL REASON' lines name cover properties "
                        "known never to be hit, each reported with its reason without failing")
    args = parser.parse_args()

    failures = []
    os.makedirs(args.out, exist_ok=True)
    missing = [path for path in args.data if not os.path.isfile(path) or os.path.getsize(path) == 0]
    for path in missing:
        failures.append("no coverage data %s (its run did not end or was not made)" % path)
    present = [path for path in args.data if path not in missing]
    if not args.data:
        failures.append("no coverage data file given")
    if not present:
        for line in failures:
            print("FAIL " + line)
        print("FAIL coverage")
        return 1

    merged = os.path.join(args.out, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    try:
        proc = subprocess.run(["verilator_coverage", "--write", merged] + present,
                              stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        output, code = proc.stdout, proc.returncode
    except OSError as error:
        output, code = str(error), -1
    if code != 0 or not os.path.isfile(merged):
        print(output)
        print("FAIL verilator_coverage --write (exit %d)" % code)
        print("FAIL coverage")
        return 1

    # (file, line, column, kind) -> count, over every hierarchy and bench
    branches = defaultdict(int)
    line_counts = defaultdict(lambda: defaultdict(int))
    user = defaultdict(int)
    with open(merged, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = POINT.match(text)
            fields = parse_key(match.group(1)) if match else {}
            if not match or not {"f", "l", "t"} <= fields.keys():
                failures.append("%s:%d: unparsed line: %s" % (merged, number, text[:120]))
                continue
            count = int(match.group(2))
            path = os.path.normpath(fields["f"])
            if fields["t"] == "user":
                user[(path, int(fields["l"]))] += count
                continue
            if fields["t"] not in ("line", "branch") or not path.startswith("rtl/"):
                continue
            kind = fields.get("o", "")
            try:
                spanned = lines_of(fields.get("S"), fields["l"])
            except ValueError as error:
                failures.append("%s:%d: %s" % (merged, number, error))
                continue
            for line in spanned:
                line_counts[path][line] = max(line_counts[path][line], count)
            # arms of if, else, case and the conditional operator; a line block that
            # stands for the taken arm of an if chain counts as that arm
            if fields["t"] == "branch" or kind != "block":
                key = (path, int(fields["l"]), fields.get("n", ""), kind)
                branches[key] += count

    # exclusions
    waivers = read_waivers(args.waivers, failures)
    for waiver in waivers:
        lines = line_counts.get(waiver["file"], {})
        for line in waiver["lines"] & set(lines):
            waiver["used"] = True
            del lines[line]
        for key in [key for key in branches if key[0] == waiver["file"] and key[1] in waiver["lines"]]:
            waiver["used"] = True
            del branches[key]
        if not waiver["used"]:
            failures.append("%s: exclusion of %s %s matches no coverage point"
                            % (waiver["where"], waiver["file"], min(waiver["lines"])))

    # per file
    per_file = {}
    for path in sorted(set(line_counts) | {key[0] for key in branches}):
        lines = line_counts.get(path, {})
        arms = [count for key, count in branches.items() if key[0] == path]
        per_file[path] = (sum(1 for c in lines.values() if c), len(lines),
                          sum(1 for c in arms if c), len(arms),
                          uncovered_blocks([line for line, c in lines.items() if not c]))

    report = ["%-44s %17s %17s  largest uncovered lines" % ("file", "lines", "branches")]
    for path, (lh, lt, bh, bt, holes) in per_file.items():
        report.append("%-44s %5d/%5d %5.1f%% %5d/%5d %5.1f%%  %s" % (
            path, lh, lt, percent(lh, lt), bh, bt, percent(bh, bt),
            " ".join("%d-%d" % hole if hole[0] != hole[1] else str(hole[0]) for hole in holes[:4])))

    # per build: the union of its files' points in the merged data of every bench
    report.append("")
    for item in args.build:
        name, _, filelist = item.partition("=")
        files = build_files(filelist)
        absent = []
        for path in files:
            if path not in per_file:
                with open(path) as handle:
                    if re.search(r"\balways\b", handle.read()):
                        absent.append(path)
        for path in absent:
            failures.append("build %s: no coverage point of %s in the data" % (name, path))
        lh = sum(per_file[p][0] for p in files if p in per_file)
        lt = sum(per_file[p][1] for p in files if p in per_file)
        bh = sum(per_file[p][2] for p in files if p in per_file)
        bt = sum(per_file[p][3] for p in files if p in per_file)
        report.append("build %-8s (%s, %d files%s)  lines %d/%d %.1f%%  branches %d/%d %.1f%%" % (
            name, filelist, len(files), ", %d without data" % len(absent) if absent else "",
            lh, lt, percent(lh, lt), bh, bt, percent(bh, bt)))
        if not files:
            failures.append("build %s: no rtl/*.v file in %s" % (name, filelist))
        if percent(lh, lt) < args.minimum:
            failures.append("build %s: line coverage %.1f%% below %.0f%%" % (name, percent(lh, lt), args.minimum))
        if percent(bh, bt) < args.minimum:
            failures.append("build %s: branch coverage %.1f%% below %.0f%%"
                            % (name, percent(bh, bt), args.minimum))

    # cover properties of the checkers
    report.append("")
    covers = cover_properties(args.checkers)
    known = {}
    if args.known:
        with open(args.known) as handle:
            for text in handle:
                words = text.split(None, 2)
                if len(words) == 3 and words[0] == "cover":
                    known[words[1]] = words[2].strip()
    if args.checkers and not covers:
        failures.append("no cover property in %s" % " ".join(args.checkers))
    for path, lines, label in covers:
        line = lines[0]
        found = [(os.path.normpath(path), number) for number in lines if (os.path.normpath(path), number) in user]
        key = found[0] if found else None
        if key is None:
            state = "not in the data"
            failures.append("cover %s (%s:%d) is not in the coverage data" % (label, path, line))
        elif not user[key] and label in known:
            state = "never hit, known: " + known[label]
        elif not user[key]:
            state = "never hit"
            failures.append("cover %s (%s:%d) is never hit" % (label, path, line))
        else:
            state = "hit %d" % user[key]
        report.append("cover %-40s %-34s %s" % (label, "%s:%d" % (os.path.basename(path), line), state))

    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write("\n".join(report + ["FAIL " + line for line in failures]) + "\n")
    print("\n".join(report))
    for line in failures:
        print("FAIL " + line)
    print("FAIL coverage" if failures else "PASS coverage")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

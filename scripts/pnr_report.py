#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
COUNTS = ("unrouted", "hold_buffers")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def read_metric(path, key):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from None
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise ReportError(f"{path}: {key} is {value!r}")
    return value


def read_corners(path):
    slacks, trees, counts = {}, {}, {}
    for line in read_text(path).splitlines():
        words = line.split()
        if len(words) == 5 and words[0] in CORNERS and words[1] in CHECKS:
            slacks[words[0], words[1]] = (float(words[2]), words[3], words[4])
        elif words[1:] == ["latency", "none", "none"] and words[0] in CORNERS:
            trees[words[0]] = None
        elif len(words) == 4 and words[0] in CORNERS and words[1] == "latency":
            trees[words[0]] = (float(words[2]), float(words[3]))
        elif len(words) == 2 and words[0] in COUNTS and words[1].isdigit():
            counts[words[0]] = int(words[1])
        else:
            raise ReportError(f"{path}: cannot parse {line!r}")
    missing = [f"{c} {k}" for c in CORNERS for k in CHECKS if (c, k) not in slacks]
    missing += [f"{c} latency" for c in CORNERS if c not in trees]
    missing += [name for name in COUNTS if name not in counts]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return slacks, trees, counts


def read_drc(path):
    # the router writes one "violation type:" line per violation, and an empty file if none
    count = 0
    for line in read_text(path).splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not re.match(r"\s+(srcs:|bbox = )", line):
            raise ReportError(f"{path}: cannot parse {line!r}")
    return count


def read_wall(path):
    fields = {}
    for line in read_text(path).splitlines():
        match = re.fullmatch(r"(\w+) = (.+)", line)
        if not match:
            raise ReportError(f"{path}: cannot parse {line!r}")
        fields[match[1]] = match[2]
    if not fields.get("wall_seconds", "").isdigit() or "load_start" not in fields:
        raise ReportError(f"{path}: no wall time or load")
    return int(fields["wall_seconds"]), fields["load_start"], fields.get("load_end", "")


def run_row(build, run):
    top = build / run
    logs = top / f"logs/asap7/fsl_{run}/base"
    reports = top / f"reports/asap7/fsl_{run}/base"
    final = logs / "6_report.json"
    cells = read_metric(final, "finish__design__instance__count__stdcell")
    macros = read_metric(final, "finish__design__instance__count__macros")
    area = read_metric(final, "finish__design__instance__area")
    utilisation = read_metric(final, "finish__design__instance__utilization")
    slacks, trees, counts = read_corners(reports / "6_corners.rpt")
    unrouted = counts["unrouted"]
    drc = read_drc(reports / "5_route_drc.rpt")
    router_drc = read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    if router_drc != drc:
        raise ReportError(f"{run}: router log counts {router_drc} DRC violations, report {drc}")
    seconds, load_start, load_end = read_wall(top / "wall.txt")
    row = [run, f"{cells:,}", str(macros), f"{area:,.0f}", f"{100 * utilisation:.0f} %"]
    row += [f"{slacks[c, k][0]:.1f}" for c in CORNERS for k in CHECKS]
    row += [f"{counts['hold_buffers']:,}"]
    row += ["no tree" if trees[c] is None else f"{trees[c][0]:.0f} to {trees[c][1]:.0f}"
            for c in CORNERS]
    row += [str(drc), str(unrouted), f"{seconds / 60:.0f} min", f"{load_start} / {load_end}"]
    failures = [f"{c} {k} slack {slacks[c, k][0]:.1f} ps, {slacks[c, k][1]} -> {slacks[c, k][2]}"
                for c in CORNERS for k in CHECKS if slacks[c, k][0] < 0]
    if drc:
        failures.append(f"{drc} DRC violations")
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    return row, failures


def main():
    build, runs = Path(sys.argv[1]), sys.argv[2:]
    if not runs:
        print("FAIL pnr: no run named")
        return 1
    header = ["run", "cells", "macros", "area (um2)", "utilisation",
              "WC setup (ps)", "WC hold (ps)", "BC setup (ps)", "BC hold (ps)",
              "hold buffers", "WC clock tree (ps)", "BC clock tree (ps)",
              "DRC", "unrouted", "wall time", "load at start / end"]
    lines = ["| " + " | ".join(header) + " |", "|" + "---|" * len(header)]
    failed = False
    for run in runs:
        try:
            row, failures = run_row(build, run)
        except (ReportError, ValueError) as error:
            print(f"FAIL pnr {run}: {error}")
            failed = True
            continue
        lines.append("| " + " | ".join(row) + " |")
        for failure in failures:
            print(f"FAIL pnr {run}: {failure}")
        failed |= bool(failures)
    table = "\n".join(lines) + "\n"
    (build / "report.md").write_text(table)
    print(table, end="")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Per-unit layout summary: size, slack per corner, router DRC, routing and equivalence."""
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SLACK_SECTIONS = [(delay, corner) for corner in CORNERS for delay in ("max", "min")]


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def unit_checks(path):
    figures = {}
    slack = {}
    section = None
    for line in read(path):
        words = line.split()
        if not words or set(line.strip()) == {"-"}:
            continue
        if words[0] in ("cells", "macros", "unrouted_nets") and len(words) == 2 and words[1].isdigit():
            figures[words[0]] = int(words[1])
        elif words[0] == "area_um2" and len(words) == 2:
            figures["area"] = float(words[1])
        elif words[0] == "slack" and len(words) == 3 and words[1] in ("max", "min"):
            section = (words[1], words[2])
            slack[section] = None
        elif words == ["Group", "Slack"] and section:
            continue
        elif section and len(words) == 2 and re.fullmatch(r"-?\d+(\.\d+)?", words[1]):
            value = float(words[1])
            slack[section] = value if slack[section] is None else min(slack[section], value)
        else:
            raise ReportError(f"unparsed line in {path}: {line!r}")
    for name in ("cells", "macros", "area", "unrouted_nets"):
        if name not in figures:
            raise ReportError(f"{path} lacks {name}")
    for key in SLACK_SECTIONS:
        if slack.get(key) is None:
            raise ReportError(f"{path} lacks the {key[0]} slack at {key[1]}")
    return figures, slack


def drc_count(report, log):
    entries = sum(1 for line in read(report) if line.startswith("violation type"))
    counts = [int(m.group(1)) for line in read(log)
              for m in [re.search(r"Number of violations = (\d+)", line)] if m]
    if not counts:
        raise ReportError(f"{log} lacks the router's violation count")
    return max(entries, counts[-1])


def equivalence(path):
    lines = read(path)
    m = re.fullmatch(r"equivalence (\d+|undefined)", lines[0]) if lines else None
    if not m or len(lines) != 1:
        raise ReportError(f"unparsed equivalence result {path}")
    return m.group(1)


def wall_times(path):
    times = {}
    for line in read(path):
        m = re.fullmatch(r"(synth|flow|eq) (\d+)", line)
        if not m:
            raise ReportError(f"unparsed line in {path}: {line!r}")
        times[m.group(1)] = int(m.group(2))
    return times


def summarize(root, unit):
    base = root / unit / "flow"
    reports = base / "reports" / "asap7" / unit / "base"
    logs = base / "logs" / "asap7" / unit / "base"
    figures, slack = unit_checks(reports / "unit_checks.rpt")
    drc = drc_count(reports / "5_route_drc.rpt", logs / "5_2_route.log")
    eq_status = equivalence(root / unit / "eq" / "result.txt")
    times = wall_times(root / unit / "times.txt")
    row = {
        "unit": unit,
        "cells": figures["cells"],
        "macros": figures["macros"],
        "area": figures["area"],
        "slack": slack,
        "drc": drc,
        "routed": figures["unrouted_nets"] == 0,
        "eq": eq_status,
        "wall": sum(times.values()),
    }
    faults = []
    faults += [f"{d} slack {slack[(d, c)]} ps at {c}" for d, c in SLACK_SECTIONS if slack[(d, c)] < 0]
    if drc:
        faults.append(f"{drc} DRC violations")
    if not row["routed"]:
        faults.append(f"{figures['unrouted_nets']} nets unrouted")
    if eq_status == "undefined":
        faults.append("the RTL leaves values undefined")
    elif eq_status != "0":
        faults.append(f"equivalence check ended with {eq_status}")
    return row, faults


def main():
    root = Path(sys.argv[1])
    units = sys.argv[2:]
    header = ("unit", "cells", "macros", "area um2", "setup WC", "hold WC", "setup BC", "hold BC",
              "DRC", "routed", "equiv", "wall s")
    print("%-12s %8s %6s %10s %9s %8s %9s %8s %5s %6s %5s %6s" % header)
    failed = False
    for unit in units:
        try:
            row, faults = summarize(root, unit)
        except ReportError as error:
            print(f"{unit:12s} FAIL: {error}")
            failed = True
            continue
        slack = row["slack"]
        print("%-12s %8d %6d %10.1f %9.1f %8.1f %9.1f %8.1f %5d %6s %5s %6d" % (
            unit, row["cells"], row["macros"], row["area"],
            slack[("max", "WC")], slack[("min", "WC")], slack[("max", "BC")], slack[("min", "BC")],
            row["drc"], "yes" if row["routed"] else "no",
            "pass" if row["eq"] == "0" else "fail", row["wall"]))
        for fault in faults:
            print(f"{'':12s} FAIL: {fault}")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

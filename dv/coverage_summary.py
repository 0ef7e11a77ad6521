#!/usr/bin/env python3
import argparse
import os
import re
import sys
from collections import defaultdict

ARMS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
COVER_KINDS = ("covergroup", "user")
COVER_SOURCES = "dv/tb/"
RANGE = re.compile(r"^(\d+)(?:-(\d+))?$")


class CoverageError(Exception):
    pass


# FILE LIST
def read_file_list(path, files):
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.split("//")[0].strip()
            if not text:
                continue
            if text.startswith("-f "):
                read_file_list(text[3:].strip(), files)
            elif text.startswith("-") or text.startswith("+"):
                raise CoverageError(f"{path}:{number}: option '{text}' in a file list")
            else:
                files.append(os.path.normpath(text))
    return files


# DATA FILES
def parse_lines(text):
    lines = set()
    if not text:
        return lines
    for part in text.split(","):
        match = RANGE.match(part)
        if not match:
            raise CoverageError(f"line range '{text}'")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        lines.update(range(first, last + 1))
    return lines


def read_data(path, rtl_files, points, cover_points):
    with open(path, encoding="latin-1") as handle:
        header = handle.readline().rstrip("\n")
        if not header.startswith("# SystemC::Coverage"):
            raise CoverageError(f"{path}: not a coverage data file")
        for number, raw in enumerate(handle, 2):
            text = raw.rstrip("\n")
            match = POINT_LINE.match(text)
            if not match:
                raise CoverageError(f"{path}:{number}: unparsed line")
            fields = {}
            for field in match.group(1).split("\x01"):
                if not field:
                    continue
                key, _, value = field.partition("\x02")
                fields[key] = value
            for key in ("f", "l", "n", "t"):
                if key not in fields:
                    raise CoverageError(f"{path}:{number}: point without field '{key}'")
            source = os.path.normpath(os.path.relpath(fields["f"]) if os.path.isabs(fields["f"]) else fields["f"])

            # Test plan points of the testbench, named by covergroup, coverpoint and bin
            if fields["t"] in COVER_KINDS:
                if source.startswith(COVER_SOURCES):
                    if "h" not in fields:
                        raise CoverageError(f"{path}:{number}: cover point without a name")
                    name = fields["h"] if fields["t"] == "covergroup" else f"{fields['h']}.{fields.get('o', '')}"
                    cover_points[name] += int(match.group(2))
                continue
            if "o" not in fields:
                raise CoverageError(f"{path}:{number}: point without field 'o'")
            if source not in rtl_files:
                continue
            if fields["t"] not in ("line", "branch"):
                raise CoverageError(f"{path}:{number}: point of type '{fields['t']}' in {source}")
            if not fields["l"].isdigit():
                raise CoverageError(f"{path}:{number}: line '{fields['l']}'")
            # An implied else carries no span and so adds no line
            span = fields.get("S", "")
            key = (source, int(fields["l"]), fields["n"], fields["t"], fields["o"], span)
            points[key] += int(match.group(2))


# EXCLUSIONS
def read_exclusions(path):
    exclusions = []
    cover_exclusions = {}
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 1)
            where = parts[0]
            reason = parts[1].strip() if len(parts) > 1 else ""
            if where.startswith("cover:"):
                if not reason:
                    raise CoverageError(f"{path}:{number}: exclusion without a reason")
                cover_exclusions[where[len("cover:"):]] = reason
                continue
            source, _, lines = where.rpartition(":")
            match = RANGE.match(lines)
            if not source or not match:
                raise CoverageError(f"{path}:{number}: expected FILE:LINE or FILE:FIRST-LAST")
            if not reason:
                raise CoverageError(f"{path}:{number}: exclusion without a reason")
            first = int(match.group(1))
            last = int(match.group(2) or first)
            exclusions.append({"file": os.path.normpath(source), "first": first, "last": last,
                               "where": where, "used": False})
    return exclusions, cover_exclusions


def excluded(exclusions, source, line):
    for exclusion in exclusions:
        if exclusion["file"] == source and exclusion["first"] <= line <= exclusion["last"]:
            exclusion["used"] = True
            return True
    return False


# TALLY
def unit_of(source):
    parts = source.split(os.sep)
    return parts[1] if len(parts) > 2 and parts[0] == "rtl" else parts[0]


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}" if total else "    -"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--summary", required=True)
    parser.add_argument("--uncovered", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    rtl_files = read_file_list(args.rtl, [])
    for source in rtl_files:
        if not os.path.isfile(source):
            raise CoverageError(f"{source} of {args.rtl} not found")
    exclusions, cover_exclusions = read_exclusions(args.exclude)

    points = defaultdict(int)
    cover_points = defaultdict(int)
    for path in args.data:
        if not os.path.isfile(path) or os.path.getsize(path) == 0:
            raise CoverageError(f"{path}: missing or empty")
        read_data(path, rtl_files, points, cover_points)

    # Lines from every point's span, hit when any point over them was hit
    line_counts = defaultdict(int)
    arms = {}
    excluded_lines = set()
    excluded_arms = 0
    for (source, line, column, kind, label, span), count in points.items():
        for number in parse_lines(span):
            if excluded(exclusions, source, number):
                excluded_lines.add((source, number))
                continue
            line_counts[(source, number)] = max(line_counts[(source, number)], count)
        if kind == "branch" or label in ARMS:
            if excluded(exclusions, source, line):
                excluded_arms += 1
                continue
            arm = (source, line, column, label)
            arms[arm] = arms.get(arm, 0) + count

    stale = [exclusion["where"] for exclusion in exclusions if not exclusion["used"]]
    stale += ["cover:" + name for name in cover_exclusions if name not in cover_points]
    if stale:
        raise CoverageError("exclusions that match no point: " + ", ".join(stale))

    per_file = {source: [0, 0, 0, 0] for source in rtl_files}
    for (source, _), count in line_counts.items():
        per_file[source][0] += count > 0
        per_file[source][1] += 1
    for (source, _, _, _), count in arms.items():
        per_file[source][2] += count > 0
        per_file[source][3] += 1

    empty = []
    for source in rtl_files:
        if per_file[source][1] == 0 and not any(k[0] == source for k in points):
            with open(source) as handle:
                code = re.sub(r"//.*", "", handle.read())
            if re.search(r"^\s*module\s", code, re.M) and re.search(r"\b(always\w*|if|case)\b|\?", code):
                empty.append(source)
    if empty:
        raise CoverageError("modules with branching code and no point in any run: " + ", ".join(empty))

    per_unit = defaultdict(lambda: [0, 0, 0, 0])
    for source, tally in per_file.items():
        for index in range(4):
            per_unit[unit_of(source)][index] += tally[index]
    total = [sum(tally[index] for tally in per_file.values()) for index in range(4)]

    # SUMMARY
    row = "{:<34} {:>7} {:>7} {:>6}   {:>7} {:>7} {:>6}"
    out = ["Line and branch coverage of the files of " + os.path.relpath(args.rtl),
           f"{len(args.data)} data files, exclusions from {os.path.relpath(args.exclude)}: "
           f"{len(excluded_lines)} lines, {excluded_arms} branches", ""]
    out.append(row.format("unit", "lines", "hit", "%", "branch", "hit", "%"))
    for unit in sorted(per_unit):
        tally = per_unit[unit]
        out.append(row.format(unit, tally[1], tally[0], percent(tally[0], tally[1]),
                              tally[3], tally[2], percent(tally[2], tally[3])))
    out.append(row.format("total", total[1], total[0], percent(total[0], total[1]),
                          total[3], total[2], percent(total[2], total[3])))
    out.append("")
    out.append(row.format("file", "lines", "hit", "%", "branch", "hit", "%"))
    for source in rtl_files:
        tally = per_file[source]
        out.append(row.format(source, tally[1], tally[0], percent(tally[0], tally[1]),
                              tally[3], tally[2], percent(tally[2], tally[3])))
    line_percent = 100.0 * total[0] / total[1]
    branch_percent = 100.0 * total[2] / total[3]
    out.append("")
    out.append(f"total: lines {line_percent:.1f} %, branches {branch_percent:.1f} %")
    with open(args.summary, "w") as handle:
        handle.write("\n".join(out) + "\n")

    # HOLES, as ranges of unhit lines and a list of unhit arms
    holes = []
    for source in rtl_files:
        missed = sorted(number for (name, number), count in line_counts.items() if name == source and count == 0)
        start = None
        for index, number in enumerate(missed):
            if start is None:
                start = number
            if index + 1 == len(missed) or missed[index + 1] != number + 1:
                holes.append(f"{source}:{start}" + (f"-{number}" if number != start else "") + " lines")
                start = None
        for (name, line, column, label), count in sorted(arms.items()):
            if name == source and count == 0:
                holes.append(f"{source}:{line}:{column} {label}")
    with open(args.uncovered, "w") as handle:
        handle.write("\n".join(holes) + "\n")

    # COVER POINTS
    if not cover_points:
        raise CoverageError("no cover point in any data file")
    missed = [name for name, count in cover_points.items() if count == 0 and name not in cover_exclusions]
    waived = [name for name, count in cover_points.items() if count == 0 and name in cover_exclusions]
    listing = [f"{'cover point':<64} {'count':>10}"]
    for name in sorted(cover_points):
        note = ""
        if name in missed:
            note = "   never hit"
        elif name in waived:
            note = "   excluded: " + cover_exclusions[name]
        listing.append(f"{name:<64} {cover_points[name]:>10}{note}")
    listing.append("")
    listing.append(f"cover points: {len(cover_points)}, hit {len(cover_points) - len(missed) - len(waived)}, "
                   f"excluded {len(waived)}, never hit {len(missed)}")
    with open(args.points, "w") as handle:
        handle.write("\n".join(listing) + "\n")

    print("\n".join(out[3:4 + len(per_unit) + 1]))
    print(out[-1])
    print(listing[-1])
    status = 0
    for name in sorted(missed):
        print(f"coverage: cover point {name} never hit")
        status = 1
    if line_percent < args.goal or branch_percent < args.goal:
        print(f"coverage: below the goal of {args.goal:.0f} % for lines and branches")
        status = 1
    return status


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, ValueError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        sys.exit(1)

#!/usr/bin/env python3
# Coverage report

import argparse
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

BRANCH_ARMS = {"if", "else", "elsif", "case"}


def read_points(path):
    points = []
    try:
        data = open(path, encoding="utf-8", errors="replace")
    except OSError as error:
        sys.exit(f"report: cannot read {path}: {error.strerror}")
    with data:
        for line in data:
            match = re.match(r"^C '(.*)' (\d+)\s*$", line)
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            fields["f"] = os.path.normpath(fields.get("f", ""))
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            match = re.match(r'^(\S+)\s+(\d+)(?:-(\d+))?\s+"([^"]+)"\s+(.*\S)', line)
            if not match:
                sys.exit(f"report: {path}:{number}: expected FILE LINES \"TEXT\" REASON")
            name, first, last, text, reason = match.groups()
            exclusions.append({
                "where": f"{path}:{number}",
                "file": os.path.normpath(name),
                "first": int(first),
                "last": int(last or first),
                "text": text,
                "reason": reason,
                "used": 0,
            })
    return exclusions


def read_plan(path):
    with open(path, encoding="utf-8") as plan:
        return re.findall(r"``(c_\w+)``", plan.read())


def check_exclusion_text(exclusion):
    try:
        with open(exclusion["file"], encoding="utf-8") as source:
            lines = source.read().splitlines()
    except OSError:
        return False
    if exclusion["last"] > len(lines):
        return False
    return exclusion["text"] in lines[exclusion["first"] - 1]


def excluded_by(point, exclusions):
    line = int(point.get("l", 0))
    for exclusion in exclusions:
        if point["f"] == exclusion["file"] and exclusion["first"] <= line <= exclusion["last"]:
            return exclusion
    return None


def expand(span):
    lines = []
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def compress(numbers):
    ranges = []
    for number in sorted(set(numbers)):
        if ranges and number == ranges[-1][1] + 1:
            ranges[-1][1] = number
        else:
            ranges.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in ranges)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--covers", default="dv/coverage")
    parser.add_argument("--plan", default="dv/coverage/test_plan.rst")
    parser.add_argument("--annotate")
    args = parser.parse_args()
    sys.stdout.reconfigure(line_buffering=True)

    failures = []
    points = read_points(args.data)
    if not points:
        sys.exit(f"report: {args.data} holds no coverage points")
    print(f"report: {len(points)} points read from {args.data}")

    # Check every exclusion against its source line
    exclusions = read_exclusions(args.exclusions)
    for exclusion in exclusions:
        if not check_exclusion_text(exclusion):
            failures.append(f"{exclusion['where']}: {exclusion['file']} line "
                            f"{exclusion['first']} no longer holds \"{exclusion['text']}\"")

    # Merge instances and parameter sets of each source point
    rtl_prefix = os.path.normpath(args.rtl) + os.sep
    merged = defaultdict(int)
    spans = {}
    for point in points:
        if not point["f"].startswith(rtl_prefix) or "macro_models" in point["f"]:
            continue
        kind = point.get("t", "")
        if kind not in ("line", "branch"):
            continue
        key = (point["f"], int(point.get("l", 0)), point.get("n", ""), kind, point.get("o", ""))
        merged[key] += point["count"]
        spans[key] = point.get("S", "")

    # Count source lines and branch arms per file
    files = defaultdict(lambda: {"lines": defaultdict(bool), "branch": [0, 0], "excluded": 0,
                                 "missed_arms": []})
    for key, count in merged.items():
        name, line, _column, kind, comment = key
        entry = files[name]
        exclusion = excluded_by({"f": name, "l": line}, exclusions)
        if exclusion:
            exclusion["used"] += 1
            entry["excluded"] += 1
            continue
        for covered_line in expand(spans[key]):
            entry["lines"][covered_line] |= count > 0
        if kind == "branch" or comment in BRANCH_ARMS:
            entry["branch"][1] += 1
            if count > 0:
                entry["branch"][0] += 1
            else:
                entry["missed_arms"].append(line)
    for entry in files.values():
        entry["line"] = [sum(entry["lines"].values()), len(entry["lines"])]
        entry["missed_lines"] = [line for line, hit in entry["lines"].items() if not hit]

    for exclusion in exclusions:
        if exclusion["used"] == 0:
            failures.append(f"{exclusion['where']}: exclusion matches no coverage point")

    # Name the sources that carry no points, such as packages and files of instances only
    for name in sorted(glob.glob(os.path.join(args.rtl, "*.sv"))):
        if os.path.normpath(name) not in files:
            print(f"report: {os.path.normpath(name)} has no line or branch points")

    # Report per file and in total
    total = {"line": [0, 0], "branch": [0, 0]}
    print(f"{'file':32} {'lines':>16} {'branches':>16} {'excluded':>9}")
    for name in sorted(files):
        entry = files[name]
        cells = []
        for metric in ("line", "branch"):
            hit, count = entry[metric]
            total[metric][0] += hit
            total[metric][1] += count
            cells.append(f"{hit:5}/{count:<5} {percent(hit, count):5.1f}%")
        under = any(percent(*entry[m]) < args.min for m in ("line", "branch"))
        print(f"{name:32} {cells[0]:>16} {cells[1]:>16} {entry['excluded']:9}"
              + ("  under limit" if under else ""))
    cells = [f"{total[m][0]:5}/{total[m][1]:<5} {percent(*total[m]):5.1f}%"
             for m in ("line", "branch")]
    print(f"{'total':32} {cells[0]:>16} {cells[1]:>16}")
    for metric in ("line", "branch"):
        if total[metric][1] == 0:
            failures.append(f"no {metric} points found under {args.rtl}/")
        elif percent(*total[metric]) < args.min:
            failures.append(f"total {metric} coverage {percent(*total[metric]):.1f}% "
                            f"is under {args.min:g}%")

    # List the gaps for follow-up
    for name in sorted(files):
        if files[name]["missed_lines"]:
            print(f"missed lines: {name}: {compress(files[name]['missed_lines'])}")
        if files[name]["missed_arms"]:
            print(f"missed branches: {name}: {compress(files[name]['missed_arms'])}")

    # Check the cover points of the test plan against the data
    cover_prefix = os.path.normpath(args.covers) + os.sep
    covers = defaultdict(int)
    for point in points:
        if point.get("t") == "user" and point["f"].startswith(cover_prefix):
            covers[point.get("o", "?")] += point["count"]
    planned = read_plan(args.plan)
    if not planned:
        failures.append(f"{args.plan} lists no cover points")
    for name in sorted(set(planned) | set(covers)):
        count = covers.get(name)
        print(f"cover: {name:28} {'absent' if count is None else count:>9}")
        if name not in planned:
            failures.append(f"cover point {name} is not in {args.plan}")
        elif count is None:
            failures.append(f"cover point {name} of {args.plan} is not in the data")
        elif count == 0:
            failures.append(f"cover point {name} was never hit")

    # Write annotated sources for reading the gaps
    if args.annotate:
        result = subprocess.run(["verilator_coverage", "--annotate", args.annotate, args.data],
                                stdout=subprocess.DEVNULL, stderr=subprocess.PIPE, text=True,
                                check=False)
        if result.returncode != 0:
            failures.append(f"verilator_coverage --annotate failed: {result.stderr.strip()}")
        else:
            print(f"report: annotated sources in {args.annotate}")

    for failure in failures:
        print(f"coverage: FAIL: {failure}")
    if failures:
        sys.exit(1)
    print("coverage: passed")


if __name__ == "__main__":
    main()

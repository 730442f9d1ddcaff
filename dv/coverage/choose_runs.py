#!/usr/bin/env python3
# Coverage run selection

import argparse
import glob
import os
import sys
from collections import defaultdict

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from report import BRANCH_ARMS, excluded_by, expand, percent, read_exclusions, read_points  # noqa: E402


def run_items(path, exclusions, rtl_prefix, cover_prefix):
    """Return the line, branch arm and cover point keys of one run, and those it hit."""
    lines = defaultdict(bool)
    arms = defaultdict(int)
    covers = defaultdict(int)
    for point in read_points(path):
        kind = point.get("t", "")
        if kind == "user" and point["f"].startswith(cover_prefix):
            covers[point.get("o", "?")] += point["count"]
            continue
        if not point["f"].startswith(rtl_prefix) or "macro_models" in point["f"]:
            continue
        if kind not in ("line", "branch"):
            continue
        line = int(point.get("l", 0))
        if excluded_by({"f": point["f"], "l": line}, exclusions):
            continue
        for covered_line in expand(point.get("S", "")):
            lines[(point["f"], covered_line)] |= point["count"] > 0
        if kind == "branch" or point.get("o", "") in BRANCH_ARMS:
            key = (point["f"], line, point.get("n", ""), kind, point.get("o", ""))
            arms[key] += point["count"]
    return {
        "lines": set(lines),
        "lines_hit": {key for key, hit in lines.items() if hit},
        "arms": set(arms),
        "arms_hit": {key for key, count in arms.items() if count > 0},
        "covers_hit": {name for name, count in covers.items() if count > 0},
    }


def figures(runs, chosen):
    union = defaultdict(set)
    for name in chosen:
        for field, items in runs[name].items():
            union[field] |= items
    return (percent(len(union["lines_hit"]), len(union["lines"])),
            percent(len(union["arms_hit"]), len(union["arms"])),
            union["covers_hit"])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", default="build/coverage/run")
    parser.add_argument("--costs", help="file of NAME SECONDS lines, compiles named compile-UNIT")
    parser.add_argument("--check", nargs="+", metavar="RUN",
                        help="check that these runs are enough instead of choosing")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--covers", default="dv/coverage")
    parser.add_argument("--tolerance", type=float, default=0.5)
    args = parser.parse_args()
    sys.stdout.reconfigure(line_buffering=True)

    if not args.check and not args.costs:
        sys.exit("choose: give --costs to choose or --check to check a set")

    # Read the costs of runs and compiles
    costs = {}
    with open(args.costs or os.devnull, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            fields = line.split()
            if len(fields) != 2:
                sys.exit(f"choose: {args.costs}:{number}: expected NAME SECONDS")
            costs[fields[0]] = float(fields[1])

    # Read the data of every run
    exclusions = read_exclusions(args.exclusions)
    rtl_prefix = os.path.normpath(args.rtl) + os.sep
    cover_prefix = os.path.normpath(args.covers) + os.sep
    runs = {}
    for path in sorted(glob.glob(os.path.join(args.runs, "*", "coverage.dat"))):
        name = os.path.basename(os.path.dirname(path))
        if args.costs and name not in costs:
            sys.exit(f"choose: no cost given for {name}")
        print(f"choose: reading {name}")
        runs[name] = run_items(path, exclusions, rtl_prefix, cover_prefix)
    if not runs:
        sys.exit(f"choose: no coverage.dat under {args.runs}")

    # Charge a unit run with its own compile
    def cost(name):
        if name.startswith("unit-"):
            return costs[name] + costs.get("compile-" + name[5:], 0.0)
        return costs[name]

    full_line, full_branch, full_covers = figures(runs, runs)
    print(f"choose: every run gives lines {full_line:.2f}%, branches {full_branch:.2f}%, "
          f"{len(full_covers)} cover points")

    def enough(chosen):
        line, branch, covers = figures(runs, chosen)
        return (covers >= full_covers and line >= full_line - args.tolerance
                and branch >= full_branch - args.tolerance)

    # Compare the given set with every run
    if args.check:
        missing = sorted(set(args.check) - set(runs))
        if missing:
            sys.exit(f"choose: FAIL: no data of {' '.join(missing)}")
        line, branch, covers = figures(runs, args.check)
        print(f"choose: {len(args.check)} of {len(runs)} runs give lines {line:.2f}%, "
              f"branches {branch:.2f}%, {len(covers)} cover points")
        for name in sorted(full_covers - covers):
            print(f"choose: FAIL: cover point {name} is hit only outside the set")
        for metric, value, full in (("line", line, full_line), ("branch", branch, full_branch)):
            if value < full - args.tolerance:
                print(f"choose: FAIL: {metric} coverage {value:.2f}% is more than "
                      f"{args.tolerance:g} points under {full:.2f}%")
        if not enough(args.check):
            sys.exit(1)
        print("choose: the set is enough")
        return

    # Add the run that gives most new points per second until the set is enough
    chosen = []
    while not enough(chosen):
        _, _, have_covers = figures(runs, chosen)
        have = defaultdict(set)
        for name in chosen:
            for field in ("lines_hit", "arms_hit"):
                have[field] |= runs[name][field]
        best, best_score = None, -1.0
        for name in runs:
            if name in chosen:
                continue
            gain = (100 * len(runs[name]["covers_hit"] - have_covers)
                    + len(runs[name]["lines_hit"] - have["lines_hit"])
                    + len(runs[name]["arms_hit"] - have["arms_hit"]))
            score = gain / max(cost(name), 1.0)
            if score > best_score:
                best, best_score = name, score
        chosen.append(best)
        print(f"choose: adding {best}")

    # Drop the costliest runs that the rest make up for
    for name in sorted(chosen, key=cost, reverse=True):
        trial = [other for other in chosen if other != name]
        if enough(trial):
            chosen = trial
            print(f"choose: dropping {name}")

    line, branch, covers = figures(runs, chosen)
    total = sum(cost(name) for name in runs)
    print(f"choose: {len(chosen)} of {len(runs)} runs give lines {line:.2f}%, "
          f"branches {branch:.2f}%, {len(covers)} cover points")
    print(f"choose: cost {sum(cost(name) for name in chosen):.0f} s of {total:.0f} s, "
          "without the tb_top compile")
    for name in sorted(chosen):
        print(f"chosen: {name} {cost(name):.0f}")


if __name__ == "__main__":
    main()

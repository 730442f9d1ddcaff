#!/usr/bin/env python3
"""Mutant runs: each row of the table on its own copy of the tree."""

import argparse
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from draw_mutants import ROOT, read_table  # noqa: E402

WORK = ROOT / "build" / "mutants"
COPY_ITEMS = ["Makefile", "tools", "rtl", "dv"]
TIMEOUT = 900
KILL_WORDS = ("failed", "assert", "fatal", "watchdog", "mismatch")


def make_copy(row):
    copy = WORK / f'm{int(row["id"]):03d}'
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for item in COPY_ITEMS:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("build"))
        else:
            shutil.copy2(source, copy / item)
    return copy


def apply(row, copy):
    path = copy / row["file"]
    if not path.exists():
        return "line gone"
    lines = path.read_text().splitlines(keepends=True)

    # Follow a line that edits above it have moved, taking the nearest copy of its text
    matches = [number for number, text in enumerate(lines)
               if text.rstrip("\n").partition("//")[0].rstrip() == row["old"]]
    if not matches:
        return "line gone"
    index = min(matches, key=lambda number: abs(number - (int(row["line"]) - 1)))
    comment = lines[index].rstrip("\n").partition("//")[2]
    lines[index] = row["new"] + (" //" + comment if comment else "") + "\n"
    path.write_text("".join(lines))
    return ""


def run(row):
    copy = make_copy(row)
    problem = apply(row, copy)
    if problem:
        return row, problem
    command = ["make", "--no-print-directory", "-C", str(copy), f'test-{row["test"]}']
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return row, "survived (wall-clock time-out)"
    log = (result.stdout + result.stderr).lower()
    (copy / "mutant.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0:
        return row, "survived"
    if "running" in log and any(word in log for word in KILL_WORDS):
        return row, "killed"
    return row, "build error"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--id", type=int, action="append")
    args = parser.parse_args()

    rows = [row for row in read_table() if row["test"] and not row["waiver"]]
    if args.id:
        rows = [row for row in rows if int(row["id"]) in args.id]
    waived = [row for row in read_table() if row["waiver"]]
    if not rows:
        print("mutants: no rows with a catching test")
        return 1
    print(f"mutants: running {len(rows)} rows on {args.jobs} jobs, {len(waived)} waived")

    failures = 0
    known = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome in pool.map(run, rows):
            # A survivor listed as a known issue is reported but does not fail the run
            note = ""
            if outcome == "survived" and row.get("known"):
                note = f' (known issue: {row["known"]})'
                known += 1
            elif outcome != "killed":
                failures += 1
            print(f'mutants: {row["id"]:>3} {row["unit"]:<9} {row["file"]}:{row["line"]} '
                  f'test-{row["test"]}: {outcome}{note}', flush=True)
    killed = len(rows) - failures - known
    print(f"mutants: {killed} killed, {known} known survivors, {len(waived)} waived")
    print(f"{killed} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

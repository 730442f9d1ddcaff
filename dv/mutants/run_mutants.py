#!/usr/bin/env python3
"""Mutant runs: each row of the table on its own copy of the tree."""

import argparse
import csv
import difflib
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from draw_mutants import ROOT, read_table  # noqa: E402

WORK = ROOT / os.environ.get("BUILD_DIR", "build") / "mutants"
COPY_ITEMS = ["Makefile", "tools", "rtl", "dv"]
TIMEOUT = 900
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed$", re.MULTILINE)
EXIT_STATUS = re.compile(r"^simulator exit status (\d+)$", re.MULTILINE)
WATCHDOG = re.compile(r"watchdog|timed out", re.IGNORECASE)


def git(*args):
    result = subprocess.run(["git", "-C", str(ROOT), *args], capture_output=True, text=True)
    return result.stdout if result.returncode == 0 else None


def code_of(text):
    return text.rstrip("\n").partition("//")[0].rstrip()


def drawn_commits():
    # Map each row id to the first commit whose table holds it
    first = {}
    for commit in (git("log", "--reverse", "--format=%H", "--", "dv/mutants/mutants.csv") or "").split():
        table = git("show", f"{commit}:dv/mutants/mutants.csv") or ""
        lines = [line for line in table.splitlines() if not line.startswith("#")]
        for row in csv.DictReader(lines):
            first.setdefault((row["id"], row["old"]), commit)
    return first


DRAWN = drawn_commits()


def locate(row, lines):
    """Index of the row's line in the current file, or None when the line is gone."""
    current = [code_of(text) for text in lines]
    base_line = int(row["line"]) - 1

    # Map the line through the edits since the commit that drew it
    commit = DRAWN.get((row["id"], row["old"]))
    base_text = git("show", f'{commit}:{row["file"]}') if commit else None
    if base_text is not None:
        base = [code_of(text) for text in base_text.splitlines()]
        if base_line < len(base) and base[base_line] == row["old"]:
            matcher = difflib.SequenceMatcher(None, base, current, autojunk=False)
            for tag, base_start, base_end, new_start, new_end in matcher.get_opcodes():
                if not base_start <= base_line < base_end:
                    continue
                if tag == "equal":
                    return new_start + base_line - base_start
                # A rewritten block keeps the line only if it holds exactly one copy of its text
                hits = [index for index in range(new_start, new_end) if current[index] == row["old"]]
                return hits[0] if len(hits) == 1 else None
            return None

    # Otherwise take the nearest copy of the text
    matches = [index for index, text in enumerate(current) if text == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda index: abs(index - base_line))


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
    index = locate(row, lines)
    if index is None:
        return "line gone"
    comment = lines[index].rstrip("\n").partition("//")[2]
    lines[index] = row["new"] + (" //" + comment if comment else "") + "\n"
    path.write_text("".join(lines))
    row["now"] = index + 1
    return ""


def judge(returncode, log):
    # A kill needs a simulation that ran: a failing summary, a failed assertion or the watchdog
    summaries = SUMMARY.findall(log)
    statuses = [int(status) for status in EXIT_STATUS.findall(log)]
    if returncode == 0:
        return "survived"
    if summaries and (int(summaries[-1][1]) > 0 or any(statuses)):
        return "killed"
    if WATCHDOG.search(log):
        return "killed"
    return "build error"


def run(row):
    start = time.monotonic()
    row["seconds"] = 0
    copy = make_copy(row)
    problem = apply(row, copy)
    if problem:
        return row, problem
    command = ["make", "--no-print-directory", "-C", str(copy), f'test-{row["test"]}']

    # Keep the caller's make settings out of the copy, so that every copy builds in its own folder
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "BUILD_DIR")}
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=TIMEOUT, env=environment)
    except subprocess.TimeoutExpired:
        return row, "survived (wall-clock time-out)"
    log = result.stdout + result.stderr
    (copy / "mutant.log").write_text(log)
    row["seconds"] = time.monotonic() - start
    return row, judge(result.returncode, log)


def main():
    global WORK
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--id", type=int, action="append")
    parser.add_argument("--work", type=Path, default=WORK, help="folder for the copies and their logs")
    args = parser.parse_args()
    WORK = args.work.resolve()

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
            line = row.get("now", row["line"])
            print(f'mutants: {row["id"]:>3} {row["unit"]:<10} {row["file"]}:{line} '
                  f'test-{row["test"]}: {outcome}{note} ({row["seconds"]:.0f} s)', flush=True)
    killed = len(rows) - failures - known
    print(f"mutants: {killed} killed, {known} known survivors, {len(waived)} waived")
    print(f"{killed} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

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
from concurrent.futures import ThreadPoolExecutor, as_completed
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


# Flatten one design of the formal build into a single module named after its side
EQUIVALENCE_READ = """read_slang -F {tree}/rtl/formal.f -F {tree}/rtl/sim_models.f --top {scope}
hierarchy -top {scope}
proc
flatten
chformal -remove
memory -nomap
memory_map
opt_clean
rename {scope} {side}
design -stash {side}
"""

# Compare both from the all-zero state, so that a changed reset value counts only where it is seen
EQUIVALENCE_MITER = """design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten gold gate miter
hierarchy -top miter
setundef -zero -init
async2sync
dffunmap
techmap
opt -fast -nodffe -nosdff
abc -g AND
opt_clean
write_aiger -zinit miter.aig
"""


def prove(row, copy, scope):
    # Build the miter of the unit as it is and as mutated, then prove it with an unbounded engine
    script = (EQUIVALENCE_READ.format(tree=copy / "gold", scope=scope, side="gold")
              + EQUIVALENCE_READ.format(tree=copy, scope=scope, side="gate") + EQUIVALENCE_MITER)
    (copy / "equivalence.ys").write_text(script)
    # Hand a miter that the reductions leave undecided to property-directed reachability
    environment = dict(os.environ, TMPDIR="/tmp")
    steps = [["yosys", "-q", "-l", "miter.log", "equivalence.ys"],
             ["yosys-abc", "-c", "read_aiger miter.aig; print_stats; dprove"],
             ["yosys-abc", "-c", f"read_aiger sm01.aig; print_stats; pdr -T {TIMEOUT - 60}"]]
    log = ""
    outcome = "proof undecided"
    for command in steps:
        try:
            result = subprocess.run(command, cwd=copy, capture_output=True, text=True, timeout=TIMEOUT,
                                    env=environment)
        except subprocess.TimeoutExpired:
            outcome = "proof timed out"
            break
        log += result.stdout + result.stderr
        if result.returncode != 0:
            outcome = "proof error"
            break
        if "Networks are equivalent" in result.stdout or "Property proved" in result.stdout:
            outcome = "proved equivalent"
            break
        if "Networks are not equivalent" in result.stdout or "was asserted in frame" in result.stdout:
            outcome = "not equivalent"
            break
        if command[0] == "yosys-abc" and not (copy / "sm01.aig").exists():
            break
    (copy / "mutant.log").write_text(log)
    return outcome


def run(row):
    start = time.monotonic()
    row["seconds"] = 0
    copy = make_copy(row)
    if row["test"].startswith("equivalence:"):
        shutil.copytree(copy / "rtl", copy / "gold" / "rtl")
    problem = apply(row, copy)
    if problem:
        return row, problem
    if row["test"].startswith("equivalence:"):
        outcome = prove(row, copy, row["test"].partition(":")[2])
        row["seconds"] = time.monotonic() - start
        return row, outcome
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
    proved = 0
    # Start the proofs first, because they take longest, and report each row as it ends
    rows.sort(key=lambda row: not row["test"].startswith("equivalence:"))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for future in as_completed([pool.submit(run, row) for row in rows]):
            row, outcome = future.result()
            # A survivor listed as a known issue is reported but does not fail the run
            note = ""
            if outcome == "survived" and row.get("known"):
                note = f' (known issue: {row["known"]})'
                known += 1
            elif outcome == "proved equivalent":
                proved += 1
            elif outcome != "killed":
                failures += 1
            line = row.get("now", row["line"])
            check = row["test"] if row["test"].startswith("equivalence:") else f'test-{row["test"]}'
            print(f'mutants: {row["id"]:>3} {row["unit"]:<10} {row["file"]}:{line} '
                  f'{check}: {outcome}{note} ({row["seconds"]:.0f} s)', flush=True)
    killed = len(rows) - failures - known - proved
    print(f"mutants: {killed} killed, {proved} proved equivalent, {known} known survivors, "
          f"{len(waived)} waived")
    print(f"{killed + proved} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

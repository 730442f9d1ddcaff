#!/usr/bin/env python3
"""Mutant runs: each row of the table on its own copy of the tree."""

import argparse
import csv
import difflib
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from draw_mutants import ROOT, read_table  # noqa: E402

BUILD = (ROOT / os.environ.get("BUILD_DIR", "build")).resolve()
WORK = BUILD / "mutants"
COPY_ITEMS = ["Makefile", "tools", "rtl", "dv"]
TIMEOUT = 900
# Give eqy this long, after which the miter decides the row
EQY_LIMIT = 600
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


def clean_environment():
    # Keep the caller's make settings out, so that every make call builds in its own folder
    return {key: value for key, value in os.environ.items()
            if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "BUILD_DIR")}


def stimulus_dir(row):
    return Path("test") / row["test"] if row["test"].startswith("top-") else None


def prepare_stimulus(rows, jobs):
    """Generate the stimulus of every top-level row once in the tree, for the copies to share."""
    targets = sorted({str(BUILD / stimulus_dir(row) / "stimulus.done")
                      for row in rows if stimulus_dir(row)})
    if not targets:
        return True
    print(f"mutants: preparing the stimulus of {len(targets)} top-level tests", flush=True)
    command = ["make", "--no-print-directory", "-C", str(ROOT), f"-j{jobs}",
               f"BUILD_DIR={BUILD}", *targets]
    result = subprocess.run(command, capture_output=True, text=True, env=clean_environment())
    if result.returncode != 0:
        print(result.stdout[-3000:] + result.stderr[-3000:])
        print("mutants: the stimulus could not be generated")
        return False
    return True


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

    # Copy the stimulus with its times, which make then finds newer than the copied sources
    folder = stimulus_dir(row)
    if folder:
        shutil.copytree(BUILD / folder, copy / "build" / folder,
                        ignore=shutil.ignore_patterns("sim.log", "sim.f"))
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


# Flatten one design of the formal build, starting every flop at 0. Reset stays a free input, so
# a mutated reset value is seen after every reset that the solver chooses.
EQUIVALENCE_READ = """read_slang -F {tree}/rtl/formal.f -F {tree}/rtl/sim_models.f {observe} --top {scope}
hierarchy -top {scope}
proc
flatten
chformal -remove
memory -nomap
memory_map
opt_clean
setundef -zero -init
"""

# Join both sides into one miter of the unit for ABC
MITER = """rename {scope} {side}
design -stash {side}
"""
MITER_JOIN = """design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten gold gate miter
hierarchy -top miter
async2sync
dffunmap
techmap
opt -fast -nodffe -nosdff
abc -g AND
opt_clean
write_aiger -zinit miter.aig
"""

# Wrappers that show a unit as the rest of the design reads it, read on both sides
OBSERVE = " ".join(str(path) for path in sorted((Path(__file__).resolve().parent / "observe").glob("*.sv")))

# Registers that each proof leaves unmatched, one row a line: ID PATTERN...
UNMATCHED_FILE = Path(__file__).resolve().parent / "unmatched.txt"

# Rows that eqy cannot decide, which go straight to the miter
MITER_FILE = Path(__file__).resolve().parent / "miter_rows.txt"


def unmatched_patterns():
    table = {}
    for text in UNMATCHED_FILE.read_text().splitlines():
        fields = text.partition("#")[0].split()
        if fields:
            table[fields[0]] = [field for field in fields[1:] if field != "-"]
    return table


def miter_rows():
    rows = set()
    for text in MITER_FILE.read_text().splitlines():
        fields = text.partition("#")[0].split()
        if fields:
            rows.add(fields[0])
    return rows


def eqy_config(copy, scope, patterns):
    sections = ["[gold]", EQUIVALENCE_READ.format(tree=copy / "gold", scope=scope, observe=OBSERVE),
                "[gate]", EQUIVALENCE_READ.format(tree=copy, scope=scope, observe=OBSERVE), "[match *]"]
    sections += [f"gold-nomatch {pattern}" for pattern in patterns]
    # Induction in Yosys settles most partitions at a fraction of the cost of a SymbiYosys run,
    # and hands the ones it cannot settle in 20 s on. Property-directed reachability then finds
    # the invariant that ties the unmatched copies together in the rest.
    sections += ["", "[strategy sat]", "use sat", "depth 5", "timeout 20", "",
                 "[strategy sby]", "use sby", "engine abc pdr", "xprop off", f"timeout {TIMEOUT // 2}", ""]
    return "\n".join(sections)


def run_step(command, copy, log, limit=TIMEOUT, environment=None):
    # Keep the temporary path short, because abc can hang on a long one. The step runs in its own
    # process group, so that a time-out also stops the simulator or solvers that it started.
    environment = dict(environment or os.environ, TMPDIR="/tmp")
    process = subprocess.Popen(command, cwd=copy, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, env=environment, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=limit)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        log.append(f"{command[0]}: stopped after {limit} s\n")
        return None
    log.append(output)
    return subprocess.CompletedProcess(command, process.returncode, output, "")


def prove_eqy(copy, scope, patterns, log):
    (copy / "equivalence.eqy").write_text(eqy_config(copy, scope, patterns))
    result = run_step(["eqy", "-f", "-j", "1", "-d", "eqy", "equivalence.eqy"], copy, log, EQY_LIMIT)
    if result is None:
        return f"stopped after {EQY_LIMIT} s"
    if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
        return "proved"
    statuses = [path.read_text().split()[0] for path in (copy / "eqy" / "strategies").glob("*/*/status")
                if path.read_text().split()]
    failed = len([status for status in statuses if status != "PASS"])
    if statuses:
        return f"{failed} of {len(statuses)} partitions not proved"
    return "error"


def prove_miter(copy, scope, log):
    script = (EQUIVALENCE_READ.format(tree=copy / "gold", scope=scope, observe=OBSERVE) + MITER.format(scope=scope, side="gold")
              + EQUIVALENCE_READ.format(tree=copy, scope=scope, observe=OBSERVE) + MITER.format(scope=scope, side="gate") + MITER_JOIN)
    (copy / "equivalence.ys").write_text(script)
    # Hand a miter that the reductions leave undecided to property-directed reachability
    steps = [["yosys", "-q", "-l", "miter.log", "equivalence.ys"],
             ["yosys-abc", "-c", "read_aiger miter.aig; print_stats; dprove"],
             ["yosys-abc", "-c", f"read_aiger sm01.aig; print_stats; pdr -T {TIMEOUT - 60}"]]
    for command in steps:
        result = run_step(command, copy, log)
        if result is None:
            return "timed out"
        if result.returncode != 0:
            return "error"
        if "Networks are equivalent" in result.stdout or "Property proved" in result.stdout:
            return "proved"
        if "Networks are not equivalent" in result.stdout or "was asserted in frame" in result.stdout:
            return "not equivalent"
        if command[0] == "yosys-abc" and not (copy / "sm01.aig").exists():
            break
    return "undecided"


def prove(row, copy, scope):
    """Prove the row with eqy, and where eqy leaves it open, with a miter of the unit and ABC."""
    log = []
    if row["id"] in miter_rows():
        miter = prove_miter(copy, scope, log)
        (copy / "mutant.log").write_text("".join(log))
        if miter == "proved":
            return f"proved equivalent by the miter and ABC (eqy skipped, listed in {MITER_FILE.name})"
        return f"not proved (eqy skipped, miter: {miter})"

    patterns = unmatched_patterns().get(row["id"])
    if patterns is None:
        (copy / "mutant.log").write_text(f"row {row['id']} is missing from {UNMATCHED_FILE.name}\n")
        return "proof error (row missing from unmatched.txt)"
    eqy = prove_eqy(copy, scope, patterns, log)
    if eqy == "proved":
        outcome = "proved equivalent by eqy"
    else:
        miter = prove_miter(copy, scope, log)
        if miter == "proved":
            outcome = f"proved equivalent by the miter and ABC (eqy: {eqy})"
        else:
            outcome = f"not proved (eqy: {eqy}, miter: {miter})"
    (copy / "mutant.log").write_text("".join(log))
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
    log = []
    result = run_step(command, copy, log, environment=clean_environment())
    (copy / "mutant.log").write_text("".join(log))
    row["seconds"] = time.monotonic() - start
    if result is None:
        return row, "survived (wall-clock time-out)"
    return row, judge(result.returncode, result.stdout)


class Jobserver:
    """Job slots of a calling make, so that the rows share the cores with the rest of its run."""

    def __init__(self):
        self.read_fd = self.write_fd = None
        self.implicit = threading.Lock()
        self.held = threading.local()
        flags = os.environ.get("MAKEFLAGS", "")
        match = re.search(r"--jobserver-auth=(?:fifo:(\S+)|(\d+),(\d+))", flags)
        if not match:
            return
        try:
            if match.group(1):
                self.read_fd = os.open(match.group(1), os.O_RDONLY)
                self.write_fd = os.open(match.group(1), os.O_WRONLY)
            else:
                self.read_fd, self.write_fd = int(match.group(2)), int(match.group(3))
                os.fstat(self.read_fd)
                os.fstat(self.write_fd)
        except OSError:
            self.read_fd = self.write_fd = None

    def active(self):
        return self.read_fd is not None

    def acquire(self):
        # Every process owns one slot without a token, and takes a token for each further row
        if self.implicit.acquire(blocking=False):
            self.held.token = None
            return
        self.held.token = os.read(self.read_fd, 1)

    def release(self):
        if self.held.token is None:
            self.implicit.release()
        else:
            os.write(self.write_fd, self.held.token)


def main():
    global WORK
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--id", type=int, action="append")
    parser.add_argument("--work", type=Path, default=WORK, help="folder for the copies and their logs")
    args = parser.parse_args()
    WORK = args.work.resolve()

    rows = [row for row in read_table() if row["test"] and not row["waiver"]]
    # A drawn row without a test or a waiver is a check that cannot run, so it fails
    untested = [row for row in read_table() if not row["test"] and not row["waiver"]]
    if args.id:
        rows = [row for row in rows if int(row["id"]) in args.id]
        untested = [row for row in untested if int(row["id"]) in args.id]
    waived = [row for row in read_table() if row["waiver"]]
    for row in untested:
        print(f'mutants: {row["id"]:>3} {row["unit"]:<10} {row["file"]}:{row["line"]} no test named')
    if not rows:
        print("mutants: no rows with a catching test")
        return 1
    print(f"mutants: running {len(rows)} rows on {args.jobs} jobs, {len(waived)} waived")
    if not prepare_stimulus(rows, args.jobs):
        print(f"0 passed, {len(rows)} failed")
        return 1

    failures = len(untested)
    known = 0
    proved = 0
    # Start the proofs first, because they take longest, and report each row as it ends
    rows.sort(key=lambda row: not row["test"].startswith("equivalence:"))
    jobserver = Jobserver()
    if jobserver.active():
        print("mutants: taking job slots from make", flush=True)

    def run_in_slot(row):
        if not jobserver.active():
            return run(row)
        jobserver.acquire()
        try:
            return run(row)
        finally:
            jobserver.release()

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for future in as_completed([pool.submit(run_in_slot, row) for row in rows]):
            row, outcome = future.result()
            # A survivor listed as a known issue is reported but does not fail the run
            note = ""
            if outcome == "survived" and row.get("known"):
                note = f' (known issue: {row["known"]})'
                known += 1
            elif outcome.startswith("proved equivalent"):
                proved += 1
            elif outcome != "killed":
                failures += 1
            line = row.get("now", row["line"])
            check = row["test"] if row["test"].startswith("equivalence:") else f'test-{row["test"]}'
            print(f'mutants: {row["id"]:>3} {row["unit"]:<10} {row["file"]}:{line} '
                  f'{check}: {outcome}{note} ({row["seconds"]:.0f} s)', flush=True)
    killed = len(rows) + len(untested) - failures - known - proved
    print(f"mutants: {killed} killed, {proved} proved equivalent, {known} known survivors, "
          f"{len(waived)} waived")
    print(f"{killed + proved} passed, {failures} failed")
    if failures:
        return 1
    print("mutants: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())

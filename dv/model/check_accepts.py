#!/usr/bin/env python3
"""Check of a run with recorded accepts"""

import argparse
import os
import sys
from dataclasses import dataclass

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from build import (  # noqa: E402
    BUILDS, RESET_PIN_DELAY, TYPE_CLUSTER, AmbiguousStimulus, cluster_seed_from_record, mask_words)
from readout import (  # noqa: E402
    BUSY_DELAY, RING_WRITE_DELAY, SWITCH_CYCLES, DrainBound, deadline, event_bound, frame_bound, queue_level,
    window_bound_met)
import regs  # noqa: E402
from tct_model import read_stimulus, run_model  # noqa: E402

TRUNC_BIT = 54
LOST_BIT = 53
COUNT_MASK = 0xFFFF
REPORT_LIMIT = 10

# Past the window bound o_busy falls only on an idle readout. The next accept then follows a trailer within
# the idle cycle, the cycle in which o_busy falls and the wait for the next trigger word, with one to spare.
LONE_ACCEPT_GAP = 4

# Fewest accepts a busy-gated case must have room for, so that an o_busy stuck high fails it
MIN_ACCEPTS = 2

# The ports do not show when the reader takes an event from the queue, only when its header leaves.
# The queue term is left unchecked in the cycles in which it depends on a take up to this many cycles
# before the header.
TAKE_LEAD = 16


@dataclass
class Received:
    header: int
    trailer: int
    first_record: int
    words: list


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, message):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            if self.failed <= REPORT_LIMIT:
                print(f"error: {message}", flush=True)
        return ok

    def summary(self):
        print(f"{self.passed} passed, {self.failed} failed")
        return 1 if self.failed else 0


class Unparsed(Exception):
    pass


def read_record(folder, name, fields, convert):
    """Lines of a file the testbench wrote, each converted, or Unparsed at the first bad line"""
    path = os.path.join(folder, name)
    if not os.path.exists(path):
        raise Unparsed(f"{path} is missing")
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split()
            try:
                if len(parts) != fields:
                    raise ValueError(f"{len(parts)} fields, expected {fields}")
                rows.append(convert(parts))
            except ValueError as error:
                raise Unparsed(f"{path} line {number}: {error}") from None
    return rows


def flag(text):
    if text not in ("0", "1"):
        raise ValueError(f"{text} is not 0 or 1")
    return int(text)


def split_events(build, stream):
    """Events of the recorded stream, and the words of an event left open at the end"""
    events = []
    words = []
    cycles = []
    for cycle, word, last in stream:
        words.append(word)
        cycles.append(cycle)
        if last:
            first_record = cycles[1] if len(words) > build.mask_words + 2 else None
            events.append(Received(cycles[0], cycle, first_record, words))
            words = []
            cycles = []
    return events, len(words)


def compare_event(build, expected, words):
    """None when the event is right, else what is wrong"""
    want = expected.words
    if not expected.lossy:
        for index, (seen, wanted) in enumerate(zip(words, want)):
            if seen != wanted:
                return f"word {index} is {seen:016x}, expected {wanted:016x}"
        if len(words) != len(want):
            return f"{len(words)} words, expected {len(want)}"
        return None

    # Records may be missing when the trailer flags lost data
    masks = build.mask_words
    if len(words) < masks + 2:
        return f"only {len(words)} words"
    if words[0] != want[0]:
        return f"header {words[0]:016x}, expected {want[0]:016x}"
    want_records = want[1:-1 - masks]
    records = words[1:-1 - masks]
    trailer, want_trailer = words[-1], want[-1]
    keep = expected.keep or 0
    if records[:keep] != want_records[:keep]:
        return f"a record of the first {keep}, which the full-load bound keeps, is missing"

    # Records in order, each from the window
    next_record = 0
    for index, record in enumerate(records):
        while next_record < len(want_records) and want_records[next_record] != record:
            next_record += 1
        if next_record == len(want_records):
            return f"record {index} ({record:016x}) is not in the expected window"
        if next_record == expected.absent:
            return f"record {expected.absent} of the window arrived, the full-load bound has it lost"
        next_record += 1
    missing = len(want_records) - len(records)

    # Masks of the records sent
    seeds = [cluster_seed_from_record(build, w) for w in records if w >> 55 == TYPE_CLUSTER]
    wanted_masks = mask_words(build, seeds) if missing else want[-1 - masks:-1]
    if words[-1 - masks:-1] != wanted_masks:
        return "mask words differ from those of the records sent"

    # Trailer flags and word count
    if missing and not trailer >> LOST_BIT & 1:
        return f"{missing} records missing without DATA_LOST"
    trunc, want_trunc = trailer >> TRUNC_BIT & 1, want_trailer >> TRUNC_BIT & 1
    if (not missing and trunc != want_trunc) or (missing and trunc and not want_trunc):
        return f"trailer TRUNC_LIMIT is {trunc}"
    upper = ((1 << (LOST_BIT)) - 1) & ~COUNT_MASK
    if (trailer >> 55 != want_trailer >> 55 or trailer & upper != want_trailer & upper
            or trailer & COUNT_MASK != len(words) & COUNT_MASK):
        return f"trailer {trailer:016x}, expected {want_trailer:016x} with DATA_LOST allowed and {len(words)} words"
    return None


def check_accepts(tally, stim, sent):
    """The accepts the testbench sent against the mode of the run"""
    if stim.accepts == "RECORD":
        listed = [(cycle, frame) for cycle, frame in stim.l1a]
        tally.check([(c, f) for c, f, _ in sent] == listed,
                    f"accepts: {len(sent)} recorded accepts differ from the {len(listed)} of l1a.txt")
        return
    tally.check(not stim.l1a, f"accepts: l1a.txt lists {len(stim.l1a)} accepts in a busy-gated run")
    for cycle, frame, busy in sent:
        tally.check(busy == 0, f"accepts: the testbench sent an accept in cycle {cycle} while o_busy was high")
        tally.check(stim.accept_first <= frame <= stim.accept_last,
                    f"accepts: frame {frame} in cycle {cycle} lies outside {stim.accept_first} to {stim.accept_last}")


def check_events(tally, build, model, received):
    """Each event within E of the moment it could start, and its records by the bound at its own timing"""
    tally.check(len(received) == len(model.events),
                f"stream: {len(received)} events, the model gives {len(model.events)}")
    previous_trailer = -1
    for seen, event in zip(received, model.events):
        label = f"event {event.number} (frame {event.frame}, accept in cycle {event.arrival}, header in cycle {seen.header})"
        ready = model.ready_cycle(event)
        start = max(ready if ready is not None else event.arrival + 1, event.arrival + 1, previous_trailer + 1)
        bound = event_bound(build, event.settings)
        tally.check(seen.header >= start,
                    f"{label}: the header leaves before cycle {start}, in which the event can start")
        tally.check(seen.trailer - start + 1 <= bound,
                    f"{label}: the trailer leaves in cycle {seen.trailer}, {seen.trailer - start + 1} cycles "
                    f"from cycle {start} in which the event could start, beyond E = {bound}")
        previous_trailer = seen.trailer

        # Records leave one a cycle from the first, so the bound is applied from the cycle before it
        model.window_rule(event, seen.header if seen.first_record is None else seen.first_record - 1,
                          full_load_header=seen.header)
        problem = compare_event(build, event, seen.words)
        tally.check(problem is None, f"{label}: {problem}")


def block_switch(model, commit):
    """Cycle in which the block switches the readout to a commit, None when it never does"""
    switch = model.switch_cycle(commit)

    # Switch at the next frame written when a lowered ALIGN_DELAY skips frame C
    if switch is None:
        later = [model.ring_frames[frame][2] for frame in model.written_order if frame > commit.frame]
        switch = min(later) if later else None

    # Shift the model's write by the ring write delay, because the model writes a row in the cycle in
    # which its trigger word is formed
    return None if switch is None else switch + RING_WRITE_DELAY


def commit_windows(model):
    """(access, switch) cycles of every commit, the switch None when it never happens"""
    return [(commit.access, block_switch(model, commit)) for commit in model.commits]


def check_guarantee(tally, model, stim, sent, received):
    """No accept taken while o_busy is low is sent with DATA_LOST, under the conditions of the guarantee"""
    events = {event.arrival: (index, event) for index, event in enumerate(model.events)}
    dropped = set(model.drops)
    commits = commit_windows(model)
    checked = 0
    beyond = 0
    arrivals = {cycle for cycle, _, _ in sent}
    for cycle, frame, busy in sent:
        if busy:
            continue
        if cycle in dropped:
            tally.check(False, f"guarantee: the accept for frame {frame} in cycle {cycle} was dropped "
                               "while o_busy was low")
            continue
        if cycle not in events or events[cycle][0] >= len(received):
            continue
        index, event = events[cycle]
        s = event.settings
        seen = received[index]
        counter = model.counter_at(cycle)
        window = range(event.frame - s.before, event.frame + s.after + 1)
        covered = (event.frame + s.latency <= counter <= event.frame + s.latency + 512
                   and all(f in model.released and f >= model.sync_frame for f in window)
                   and stim.backpressure == 0
                   and cycle - 1 not in arrivals
                   and not any(access <= cycle and (switch is None or switch >= cycle)
                               for access, switch in commits)
                   and not any(switch is not None and cycle <= switch <= seen.trailer for _, switch in commits))
        if not covered:
            continue
        if not window_bound_met(model.build, s):
            # Past the window bound only the full-load bound of check_events decides which frames are lost
            beyond += 1
            continue
        checked += 1
        tally.check(not seen.words[-1] >> LOST_BIT & 1,
                    f"guarantee: the accept for frame {frame} in cycle {cycle}, taken while o_busy was low, "
                    f"came back with DATA_LOST (header in cycle {seen.header}, {len(seen.words)} words, "
                    f"trailer {seen.words[-1]:016x})")
    print(f"check: {checked} accepts taken while o_busy was low fall under the guarantee, {beyond} more "
          f"would but for P > D", flush=True)


def expected_busy(build, model, taken, received, end):
    """o_busy of each cycle by the rule, None where the ports leave it open, with Q"""
    switches = sorted((switch, commit.settings) for commit in model.commits
                      for switch in [block_switch(model, commit)] if switch is not None)
    settings = model.reset_settings
    drain = DrainBound()
    level = queue_level(build)
    taken_frames = dict(taken)
    taken = [cycle for cycle, _ in taken]
    headers = [seen.header for seen in received] + [None] * (len(taken) - len(received))
    trailers = [seen.trailer for seen in received] + [None] * (len(taken) - len(received))
    expected = {RESET_PIN_DELAY: (False, 0, 0, False, 0)}
    latest_trailer = -1
    before = 0
    for cycle in range(RESET_PIN_DELAY + 1 - BUSY_DELAY, end):
        switched = False
        while switches and switches[0][0] <= cycle:
            settings = switches.pop(0)[1]
            switched = True

        # Every event accepted before this cycle has sent its trailer by its end
        while before < len(taken) and taken[before] < cycle:
            trailer = trailers[before]
            latest_trailer = max(latest_trailer, trailer if trailer is not None else end + 1)
            before += 1
        all_sent = latest_trailer <= cycle
        accept = None
        if cycle in taken_frames:
            accept = (taken_frames[cycle], model.counter_at(cycle))
        drain.update(all_sent, False, accept, build, settings, switched)
        window = drain.window_term(build, settings)

        # Accepts still waiting at the end of the cycle, with and without a take before the header
        arrived = [k for k in range(len(taken)) if taken[k] <= cycle]
        possible = sum(1 for k in arrived if headers[k] is None or headers[k] > cycle)
        certain = sum(1 for k in arrived if headers[k] is None or headers[k] - TAKE_LEAD > cycle)
        queue = True if certain >= level else False if possible < level else None
        if window or queue:
            value = True
        elif queue is None:
            value = None
        else:
            value = False
        room = deadline(build, settings) - frame_bound(build, settings)
        expected[cycle + BUSY_DELAY] = (value, drain.value, room, drain.hold, possible)
    return expected


def check_busy(tally, build, model, stim, sent, received, trace):
    """o_busy cycle by cycle against the rule"""
    if stim.resets:
        tally.check(False, "busy: the trace is not checked across resets")
        return
    dropped = set(model.drops)
    taken = [(cycle, frame) for cycle, frame, _ in sent if cycle not in dropped]
    end = stim.cycles
    expected = expected_busy(build, model, taken, received, end)
    skipped = set()
    for _, switch in commit_windows(model):
        if switch is not None:
            skipped.update(range(switch + 1, switch + SWITCH_CYCLES + 1))
    changes = dict(trace)
    value = 0
    compared = 0
    open_cycles = 0
    high = 0
    wrong = []
    for cycle in range(RESET_PIN_DELAY, end + 1):
        value = changes.get(cycle, value)
        high += value
        rule = expected.get(cycle)
        if cycle in skipped or rule is None:
            continue
        if rule[0] is None:
            open_cycles += 1
            continue
        compared += 1
        if bool(value) != rule[0]:
            wrong.append((cycle, value, rule))
    print(f"check: o_busy high in {high} cycles, {compared} cycles compared with the rule, {open_cycles} "
          f"left open by the queue term, {len(wrong)} differ", flush=True)
    tally.check(compared > 0, "busy: no cycle compared with the rule")
    for cycle, value, (rule, drain, room, hold, waiting) in wrong[:REPORT_LIMIT]:
        tally.check(False, f"busy: cycle {cycle}: o_busy is {value}, the rule gives {int(rule)} "
                           f"(Q {drain} against D - P = {room}, H {int(hold)}, {waiting} accepts waiting)")
    tally.check(not wrong, f"busy: o_busy differs from the rule in {len(wrong)} cycles")


def check_counters(tally, model, counters, received):
    """Every counter against the model, and the lost-data count against the trailers it counts"""
    seen = dict(counters)
    flagged = sum(1 for event in received if event.words[-1] >> LOST_BIT & 3)
    for address, value in model.final_counters.items():
        if not tally.check(address in seen, f"counter {address:04x} was not read"):
            continue
        if address == regs.TRUNC_COUNT:
            # Frames near the bound may go either way, so the count follows the trailers the model allows
            certain = sum(1 for event in model.events
                          if event.truncated or event.unavailable or event.absent is not None)
            possible = sum(1 for event in model.events if event.truncated or event.lost or event.lossy)
            tally.check(seen[address] == flagged and certain <= flagged <= possible,
                        f"counter {address:04x} reads {seen[address]}, {flagged} trailers flag lost or truncated "
                        f"data, the model allows {certain} to {possible}")
            continue
        tally.check(seen[address] == value,
                    f"counter {address:04x} reads {seen[address]:08x}, the model gives {value:08x}")


def check_rate(tally, build, model, stim, sent):
    """Busy-gated accepts reach one accept per E cycles, or one per E + LONE_ACCEPT_GAP past the window bound"""
    s = model.settings_for(stim.accept_first)
    frames = stim.accept_last - stim.accept_first + 1
    bound = event_bound(build, s)
    if not window_bound_met(build, s):
        bound += LONE_ACCEPT_GAP
    needed = 2 * frames // bound
    print(f"check: {len(sent)} accepts over {frames} frames, one per {frames / max(len(sent), 1):.1f} frames, "
          f"at least {needed} needed at one per {bound} cycles", flush=True)
    tally.check(needed >= MIN_ACCEPTS,
                f"rate: {frames} frames give room for {needed} accepts, fewer than the {MIN_ACCEPTS} that show "
                f"accepts flowing")
    tally.check(len(sent) >= needed,
                f"rate: {len(sent)} accepts over {frames} frames, fewer than the {needed} of one per {bound} cycles")


def main():
    parser = argparse.ArgumentParser(description="Thame-CTP check of recorded accepts")
    parser.add_argument("--build", required=True, choices=sorted(BUILDS))
    parser.add_argument("--dir", required=True)
    args = parser.parse_args()
    build = BUILDS[args.build]
    tally = Tally()

    # Read what the testbench recorded
    stim = read_stimulus(args.dir)
    print(f"check: accepts {stim.accepts}, reading the recorded run", flush=True)
    try:
        if stim.accepts not in ("RECORD", "BUSY"):
            raise Unparsed(f"params.txt gives ACCEPTS {stim.accepts}, which records nothing")
        if stim.backpressure:
            raise Unparsed("the full-load bound is checked without backpressure only")
        sent = read_record(args.dir, "sent_l1a.txt", 3, lambda p: (int(p[0]), int(p[1]), flag(p[2])))
        stream = read_record(args.dir, "seen_stream.txt", 3, lambda p: (int(p[0]), int(p[1], 16), flag(p[2])))
        trace = read_record(args.dir, "busy_trace.txt", 2, lambda p: (int(p[0]), flag(p[1])))
        counters = read_record(args.dir, "seen_counters.txt", 2, lambda p: (int(p[0], 16), int(p[1], 16)))
    except Unparsed as error:
        tally.check(False, f"input: {error}")
        return tally.summary()
    received, open_words = split_events(build, stream)
    tally.check(open_words == 0, f"stream: the run ends inside an event after {open_words} words")
    print(f"check: {len(sent)} accepts, {len(received)} events and {len(trace)} changes of o_busy recorded",
          flush=True)
    check_accepts(tally, stim, sent)

    # Run the model on the accepts that were sent
    stim.l1a = [(cycle, frame) for cycle, frame, _ in sent]
    stim.window_rule = False
    try:
        # Take each event's timing from the run, which check_events bounds by E
        model = run_model(args.build, stim, verbose=False,
                          observed=[(seen.header, seen.trailer) for seen in received])
    except AmbiguousStimulus as error:
        tally.check(False, f"model: the recorded accepts leave an outcome open: {error}")
        return tally.summary()
    print(f"check: the model gives {len(model.events)} events and {len(model.drops)} dropped accepts", flush=True)

    check_events(tally, build, model, received)
    lossy = sum(1 for event in model.events if event.absent is not None)
    whole = sum(1 for event in model.events if not event.lossy)
    flagged = sum(1 for seen in received if seen.words[-1] >> LOST_BIT & 1)
    print(f"check: {lossy} events lose frames by the full-load bound at their own timing, {whole} must come "
          f"back whole, {flagged} came back with DATA_LOST", flush=True)
    check_guarantee(tally, model, stim, sent, received)
    check_busy(tally, build, model, stim, sent, received, trace)
    check_counters(tally, model, counters, received)
    if stim.accepts == "BUSY":
        check_rate(tally, build, model, stim, sent)
    return tally.summary()


if __name__ == "__main__":
    sys.exit(main())

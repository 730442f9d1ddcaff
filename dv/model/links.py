"""Link lock, checker and buffer"""

from dataclasses import dataclass, field

from build import (
    DUPLICATE, FLUSHED, INCOMPLETE, KIND_AUX, KIND_EMPTY, KIND_HIT, KIND_SYNC, LATE,
    LINK_EARLY_LIMIT, LINK_FAR_LIMIT, LINK_LOST_LIMIT, LINK_STALE_LIMIT, MISSING, OVERFLOW, PROTOCOL,
    UNLOCKED, split_link_record)
from clusters import calibrate
from regs import LINK_COUNT

# Cycles from the port to the check and to the buffer write
CHECK_DELAY = 2
WRITE_DELAY = 10

# Cycles after the check in which its counter event may land
COUNT_SLACK = 4


@dataclass
class Stored:
    arrival: int
    frame: int
    freed: int = None


@dataclass
class FrameState:
    in_time: bool = False
    closed: bool = False
    marked: bool = False
    hits: dict = field(default_factory=dict)
    aux: dict = field(default_factory=dict)


def signed_step(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Link:
    def __init__(self, index, crystal, depth):
        self.index = index
        self.crystal = crystal
        self.depth = depth
        self.locked = False
        self.cur = 0
        self.closed = True
        self.frames = {}
        self.stored = []
        self.table = None
        self.last_stored = None
        self.channel_frame = None
        self.channels = set()
        self.lines = set()
        self.revisited = False
        self.lock_changes = []

    def count(self, model, counter, first, last=None):
        model.counters.add(LINK_COUNT + 0x20 * self.index + 4 * counter, first, last)

    def set_locked(self, cycle, locked):
        if locked != self.locked:
            self.lock_changes.append(cycle)
        self.locked = locked

    def state(self, frame):
        return self.frames.setdefault(frame, FrameState())

    def held(self, arrival):
        """Entries held for a record arriving in the cycle"""
        self.stored = [e for e in self.stored if e.freed is None or e.freed >= arrival - 64]
        return sum(1 for e in self.stored
                   if e.arrival < arrival and (e.freed is None or e.freed > arrival))

    # Table in use at the check, switched at the first record of frame C in time or by the release of C
    def settings_at(self, model, check, frame):
        for commit in model.commits:
            if commit.access >= check:
                break
            if self.table is not None and commit.frame <= self.table.frame:
                continue
            released = model.release_of_at_least(commit.frame)
            if frame >= commit.frame or (released is not None and released <= check):
                self.table = commit
        return self.table.settings if self.table is not None else model.reset_settings

    # Check one record, called once the release pointer at its write is known
    def arrive(self, model, arrival, word):
        frame8, kind, last, channel, value = split_link_record(word)
        check = arrival + CHECK_DELAY
        window = (check, check + COUNT_SLACK)
        # A record in the cycle of the sync pulse is still unlocked
        if not model.synced or arrival <= model.sync_cycle or (not self.locked and kind != KIND_SYNC):
            self.count(model, UNLOCKED, *window)
            return

        # Lock or check the sequence on a sync record
        if kind == KIND_SYNC:
            counter = model.counter_at(arrival)
            announced = counter + signed_step(value - counter, 16)
            stale = model.released_up_to - self.cur > LINK_STALE_LIMIT
            if self.locked and (announced != self.cur + 1 or stale):
                self.count(model, PROTOCOL, *window)
            self.set_locked(check, True)
            self.cur = announced - 1
            self.closed = True
            self.channel_frame = None
            return

        # Extend the frame number
        step = signed_step(frame8 - self.cur, 8)
        if step < 0 or (step == 0 and self.closed):
            self.count(model, DUPLICATE, *window)
            return
        frame = self.cur + step
        pointer = model.released_up_to
        if frame >= pointer + LINK_FAR_LIMIT:
            self.count(model, PROTOCOL, *window)
            return
        self.cur = frame
        self.closed = bool(last)
        if frame < pointer - LINK_LOST_LIMIT:
            self.set_locked(check, False)
            self.count(model, LATE, *window)
            return
        if frame < pointer:
            self.count(model, LATE, *window)
            return
        if frame > pointer + LINK_EARLY_LIMIT:
            self.state(frame).marked = True
            self.count(model, PROTOCOL, *window)
            return

        # Arrived in time
        settings = self.settings_at(model, check, frame)
        if frame != self.channel_frame:
            self.visit(frame)
        state = self.state(frame)
        state.in_time = True
        if last:
            state.closed = True
        enabled = kind == KIND_HIT and settings.channel(self.index, channel)[0]
        if (kind > KIND_SYNC or (kind == KIND_AUX and (self.crystal or channel > 2))
                or (kind == KIND_EMPTY and not last) or (kind == KIND_HIT and not enabled)):
            self.count(model, PROTOCOL, *window)
            return
        if kind == KIND_EMPTY:
            return
        seen = self.channels if kind == KIND_HIT else self.lines
        if channel in seen:
            self.count(model, DUPLICATE, *window)
            return
        if self.revisited:
            state.marked = True
            self.count(model, DUPLICATE, *window)
            return
        if self.held(arrival) >= self.depth:
            state.marked = True
            self.count(model, OVERFLOW, *window)
            return

        # Store the calibrated entry
        self.stored.append(Stored(arrival, frame))
        self.last_stored = frame
        seen.add(channel)
        if kind == KIND_HIT:
            _, gain, pedestal = settings.channel(self.index, channel)
            state.hits[channel] = calibrate(value, pedestal, gain, settings.nsamples)
        else:
            state.aux[channel] = value

    # Start a visit of the frame, revisited when an entry of it or of a later frame is already stored
    def visit(self, frame):
        self.channel_frame = frame
        self.channels = set()
        self.lines = set()
        self.revisited = self.last_stored is not None and self.last_stored >= frame

    # Read the frame at its release and judge it
    def release(self, model, cycle, frame):
        state = self.frames.pop(frame, FrameState())
        for entry in self.stored:
            if entry.frame == frame and entry.freed is None:
                entry.freed = cycle
            elif entry.freed is None and entry.frame < frame:
                raise AssertionError(f"link {self.index} holds frame {entry.frame} at the release of {frame}")
        mark = True
        if state.marked:
            self.count(model, INCOMPLETE, cycle, cycle + COUNT_SLACK)
        elif not state.in_time:
            self.count(model, MISSING, cycle, cycle + COUNT_SLACK)
        elif not state.closed:
            self.count(model, INCOMPLETE, cycle, cycle + COUNT_SLACK)
        else:
            mark = False
        return mark, state.hits, state.aux

    # Forget a frame that a lowered ALIGN_DELAY passes over
    def skip(self, frame):
        self.frames.pop(frame, None)

    # Drop the entries of frames after C and mark those frames
    def flush(self, model, cycle, commit_frame, release_cycle):
        for entry in self.stored:
            if entry.freed is None and entry.frame > commit_frame:
                entry.freed = release_cycle
                self.count(model, FLUSHED, cycle, cycle + COUNT_SLACK)
        for frame, state in self.frames.items():
            if frame > commit_frame and state.in_time:
                state.marked = True
                state.hits.clear()
                state.aux.clear()

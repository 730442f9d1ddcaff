"""Link lock, sequence, buffer and staging"""

from collections import deque
from dataclasses import dataclass

from build import (
    DUPLICATE, INCOMPLETE, KIND_AUX, KIND_EMPTY, KIND_HIT, KIND_SYNC, LATE, LINK_EARLY_LIMIT,
    LINK_LOST_LIMIT, MISSING, PROTOCOL, UNLOCKED, AmbiguousStimulus,
    split_link_record)
from regs import LINK_COUNT

# Cycles from the link port to the staging slot with an empty buffer
STORE_LIMIT = 12


@dataclass
class Entry:
    frame: int
    kind: int
    last: int
    channel: int
    value: int
    arrival: int
    protocol: bool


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
        self.buffer = deque()
        self.last_pop = -1
        self.last_store = -1
        self.staged = {}
        self.lock_changes = []

    def count(self, model, counter, first, last=None):
        model.counters.add(LINK_COUNT + 0x20 * self.index + 4 * counter, first, last)

    def set_locked(self, cycle, locked):
        if locked != self.locked:
            self.lock_changes.append(cycle)
        self.locked = locked

    # Classify one record at the port
    def arrive(self, model, cycle, word):
        frame8, kind, last, channel, value = split_link_record(word)
        window = (cycle, cycle + STORE_LIMIT)
        if not model.synced or (not self.locked and kind != KIND_SYNC):
            self.count(model, UNLOCKED, *window)
            return

        # Lock or check the sequence on a sync record
        if kind == KIND_SYNC:
            announced = model.counter + signed_step(value - model.counter, 16)
            if self.locked and announced != self.cur + 1:
                self.count(model, PROTOCOL, *window)
            self.set_locked(cycle, True)
            self.cur = announced - 1
            self.closed = True
            return

        # Extend the frame number
        step = signed_step(frame8 - self.cur, 8)
        if step < 0 or (step == 0 and self.closed):
            self.count(model, DUPLICATE, *window)
            return
        frame = self.cur + step
        if frame < model.released_up_to - LINK_LOST_LIMIT:
            self.set_locked(cycle, False)
            self.count(model, LATE, *window)
            return
        if frame >= model.released_up_to + LINK_EARLY_LIMIT:
            self.count(model, PROTOCOL, *window)
            return
        self.cur = frame
        self.closed = bool(last)
        if frame < model.released_up_to:
            self.count(model, LATE, *window)
            return

        # Keep records that only close their frame
        protocol = (kind > KIND_SYNC or (kind == KIND_AUX and (self.crystal or channel > 2))
                    or (kind == KIND_EMPTY and not last))
        if protocol:
            self.count(model, PROTOCOL, *window)
        if len(self.buffer) >= self.depth:
            raise AmbiguousStimulus(f"link {self.index} buffer may be full in cycle {cycle}")
        self.buffer.append(Entry(frame, kind, last, channel, value, cycle, protocol))

    # Read one record from the buffer, as late as the reader may
    def read(self, model, cycle):
        if not self.buffer:
            return
        head = self.buffer[0]
        entry_cycle = model.window_entry(head.frame)
        if entry_cycle is None or cycle < max(head.arrival, entry_cycle, self.last_pop) + 1:
            return
        self.buffer.popleft()
        self.last_pop = cycle
        earliest = max(head.arrival, entry_cycle, self.last_store + 1)
        self.last_store = earliest
        latest = cycle + STORE_LIMIT - 1
        if head.frame < model.released_up_to:
            released = model.passed_cycle[head.frame]
            if earliest < released:
                raise AmbiguousStimulus(
                    f"link {self.index} frame {head.frame} record arriving in cycle {head.arrival} "
                    f"may or may not meet its release in cycle {released}")
            self.count(model, LATE, earliest, latest)
            return
        self.staged.setdefault(head.frame, []).append((head, earliest, latest))

    # Take the frame at its release
    def release(self, model, cycle, frame, settings):
        records = self.staged.pop(frame, [])
        present = False
        closed = False
        hits = {}
        aux = {}
        for entry, earliest, latest in records:
            if latest >= cycle:
                raise AmbiguousStimulus(
                    f"link {self.index} frame {frame} record arriving in cycle {entry.arrival} "
                    f"may or may not meet its release in cycle {cycle}")
            present = True
            closed = closed or bool(entry.last)
            if entry.protocol:
                continue
            if entry.kind == KIND_HIT:
                enabled = settings.channel(self.index, entry.channel)[0]
                if not enabled:
                    self.count(model, PROTOCOL, earliest, latest)
                elif entry.channel in hits:
                    self.count(model, DUPLICATE, earliest, latest)
                else:
                    hits[entry.channel] = entry.value
            elif entry.kind == KIND_AUX:
                if entry.channel in aux:
                    self.count(model, DUPLICATE, earliest, latest)
                else:
                    aux[entry.channel] = entry.value
        mark = False
        if not present:
            self.count(model, MISSING, cycle, cycle + 4)
            mark = True
        elif not closed:
            self.count(model, INCOMPLETE, cycle, cycle + 4)
            mark = True
        return mark, hits, aux

    def drop_staged_before(self, frame):
        for old in [f for f in self.staged if f < frame]:
            del self.staged[old]

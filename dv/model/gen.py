#!/usr/bin/env python3
"""Thame-CTP stimulus generator"""

import argparse
import contextlib
import io
import json
from fractions import Fraction
import math
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from build import (  # noqa: E402
    BUILDS, CH_PER_LINK, COMMIT_HOLD, COMMIT_LEAD, DUPLICATE, FLUSHED, INCOMPLETE, KIND_AUX, KIND_EMPTY,
    KIND_HIT, KIND_SYNC, LATE, LINK_EARLY_LIMIT, MISSING, OVERFLOW, PROTOCOL, RESET_PIN_DELAY,
    WORD_READY_FRAMES, AmbiguousStimulus, link_record, split_link_record)
from clusters import calibrate  # noqa: E402
from links import WRITE_DELAY  # noqa: E402
import hist  # noqa: E402
import position  # noqa: E402
import regs  # noqa: E402
from readout import event_words  # noqa: E402
from tct_model import (  # noqa: E402
    SLOW_START, SLOW_WORD_PERCENT, Model, Stimulus, Transfer, format_apb, read_stimulus, write_expected)

APB_SPACING = 3
SYNC_CYCLE = 40
SYNC_EVERY = 64
PHYSICS_MARGIN = 80

# Front-end lead ahead of the release, in frames
LEAD_MIN = 20
LEAD_MAX = 56

# Frames between a late frame and the next frame its front end sends
LATE_RESUME = 20

# Link counters that stay at 0 while a link keeps to the latency rules
ERROR_COUNTERS = {"LATE": LATE, "MISSING": MISSING, "DUPLICATE": DUPLICATE, "INCOMPLETE": INCOMPLETE,
                  "PROTOCOL": PROTOCOL, "OVERFLOW": OVERFLOW, "FLUSHED": FLUSHED}

# Aux amplitude of the LED pulse in frames at full load
LED_AMPLITUDE = 1000

# Records one link may carry, per frame and over a run of frames
LINK_FRAME_LIMIT = 10
LINK_RUN_SLACK = 4

# Cycles added to a run whose events may not have left, and the most that may be added
TAIL_STEP = 400
TAIL_LIMIT = 4000

DEFAULTS = {
    "build": "small",
    "seed": 1,
    "backpressure": 20,
    "sync_frame": 1000,
    "align_delay": 48,
    "latency": 256,
    "nsamples": 4,
    "seed_threshold": 100,
    "hit_window": 4,
    "ro_before": 2,
    "ro_after": 2,
    "ro_word_limit": 4095,
    "gain_range": [0.6, 1.0],
    "pedestal_range": [20.0, 60.0],
    "physics_frames": 200,
    "showers_per_frame": 0.8,
    "shower_energy": [150, 2500],
    "pileup": 0.3,
    "noise_per_frame": 2.0,
    "tiles_per_frame": 0.5,
    "aux_per_frame": 0.1,
    "l1a_every": 25,
    "singles": [
        {"ctrl": 1, "emin": 300, "emax": 131071, "nmin": 2},
        {"ctrl": 7, "emin": 200, "nmin": 1, "xmin": -8, "pde": [30000000, 0, 100000, 0]},
    ],
    "trig_map": {"0": 0, "1": 4, "2": 1, "3": 5, "4": 0, "5": 12, "6": 17, "7": 1},
    "prescale": {"0": 1, "1": 1, "2": 1, "3": 1, "4": 3, "5": 1, "6": 1, "7": 0},
    "directed": [],
}


class Generator:
    def __init__(self, case, build):
        self.case = dict(DEFAULTS)
        self.case.update(case)
        self.build = build
        self.rng = random.Random(self.case["seed"])
        self.apb = []
        self.next_apb = RESET_PIN_DELAY
        self.energy = {}
        self.quiet = []
        self.link_edits = []
        self.tiles = {}
        self.aux = {}
        self.resets = []
        self.sync = []
        self.l1a = []
        self.first_after_reset = []
        self.last_in_reset = []
        self.directed_accepts = []
        self.extra_tail = 0
        self.pending_until = 0
        self.commits = []
        self.delay_changes = []
        self.latency_changes = []
        self.word_checks = []
        self.physics = []
        self.quiet_frames = set()
        self.sync_cycle = SYNC_CYCLE
        self.sync_frame = self.case["sync_frame"]
        self.link_leads = {}
        self.link_plans = {}
        self.quiet_links = []
        self.renumbered = []
        self.frame_checks = []
        self.counter_checks = []
        self.accept_mode = "RECORD" if self.case.get("record_accepts") else "FILE"
        self.accept_range = None

    def log(self, text):
        print(f"gen: {text}", flush=True)

    # Time base shared with the design
    def cycle_of(self, frame, phase=0):
        return self.sync_cycle + 2 * (frame - self.sync_frame) + phase

    def counter_at(self, cycle):
        return self.sync_frame + (cycle - self.sync_cycle) // 2

    def release_delay(self, frame):
        delay = 48
        for commit_frame, value in self.delay_changes:
            if frame > commit_frame:
                delay = value
        return delay

    def release_cycle(self, frame):
        return self.cycle_of(frame + self.release_delay(frame))

    # APB transfers
    def transfer(self, write, address, data=0, at=None, strobe=0xF, phase=None):
        cycle = max(self.next_apb, at or 0)
        if phase is not None:
            while (cycle + 1 - self.sync_cycle) % 2 != phase:
                cycle += 1
        t = Transfer(cycle, write, address, data, "-", 0, strobe)
        self.apb.append(t)
        self.next_apb = cycle + APB_SPACING
        if not write and hist.is_histogram(self.build, address):
            self.next_apb += hist.READ_WAITS
        return t

    def write(self, address, data, **kwargs):
        return self.transfer(True, address, data, **kwargs)

    def read(self, address, **kwargs):
        return self.transfer(False, address, **kwargs)

    # Calibration constants of every channel
    def make_table(self):
        b = self.build
        lo, hi = self.case["gain_range"]
        plo, phi = self.case["pedestal_range"]
        self.cal = {}
        for link in range(b.num_links):
            for channel in range(CH_PER_LINK):
                if not b.channel_enabled_by_geometry(link, channel):
                    continue
                gain = int(self.rng.uniform(lo, hi) * 4096)
                gain = min(max(gain, 1), 0x7FFF)
                pedestal = int(self.rng.uniform(plo, phi) * 16)
                self.cal[link * CH_PER_LINK + channel] = (gain, pedestal)
        self.tie_raws = {}
        for item in self.case["directed"]:
            if item["type"] == "calib_ties":
                for col, row, lower, factor in item["hits"]:
                    self.tie_channel(b.crystal(col, row), lower, factor)

    def tie_channel(self, entry, lower, factor):
        """Gain and pedestal of one channel, and a raw value whose exact MeV is lower + 1/2

        The gain is an odd factor times 2^11, so the product is (16 * raw - pedestal * nsamples) * factor * 2^11
        and lies halfway between two integers when 16 * raw - pedestal * nsamples is 16 modulo 32.
        """
        if (2 * lower + 1) % factor or not 1 <= factor * 2048 <= 0x7FFF:
            raise SystemExit(f"gen: {lower} + 1/2 MeV is not reached with gain {factor} * 2048")
        step = ((2 * lower + 1) // factor - 1) // 2
        pedestal = 16 * self.rng.randint(1, 8)
        raw = 2 * step + 1 + pedestal * self.case["nsamples"] // 16
        gain = factor * 2048
        if Fraction((16 * raw - pedestal * self.case["nsamples"]) * gain, 65536) != Fraction(2 * lower + 1, 2):
            raise SystemExit(f"gen: raw {raw} of channel {entry} is not a tie")
        self.cal[entry] = (gain, pedestal)
        self.tie_raws[entry] = raw

    def raw_for(self, entry, energy, exact=False):
        gain, pedestal = self.cal[entry]
        nsamples = self.case["nsamples"]
        guess = round((energy * 65536 / gain + pedestal * nsamples) / 16)
        best = None
        for raw in range(guess - 4, guess + 5):
            if 0 <= raw <= 0xFFFF and calibrate(raw, pedestal, gain, nsamples) == energy:
                best = raw
                break
        if best is None:
            if exact:
                raise SystemExit(f"gen: channel {entry} cannot give exactly {energy} MeV")
            best = min(max(guess, 0), 0xFFFF)
        return best

    def shadow_registers(self):
        c = self.case
        values = {
            regs.ALIGN_DELAY: c["align_delay"],
            regs.LATENCY: c["latency"],
            regs.NSAMPLES: c["nsamples"],
            regs.SEED_THRESHOLD: c["seed_threshold"],
            regs.HIT_WINDOW: c["hit_window"],
            regs.RO_BEFORE: c["ro_before"],
            regs.RO_AFTER: c["ro_after"],
            regs.RO_WORD_LIMIT: c["ro_word_limit"],
        }
        for i, single in enumerate(c["singles"][:self.build.num_singles]):
            base = regs.SINGLE_BASE + regs.SINGLE_STRIDE * i
            values[base + regs.SINGLE_CTRL] = single.get("ctrl", 0)
            values[base + regs.SINGLE_EMIN] = single.get("emin", 0)
            values[base + regs.SINGLE_EMAX] = single.get("emax", 0x1FFFF)
            values[base + regs.SINGLE_NMIN] = single.get("nmin", 0)
            values[base + regs.SINGLE_XMIN] = single.get("xmin", -32) & 0x3F
            for n, coefficient in enumerate(single.get("pde", [0, 0, 0, 0])):
                values[base + regs.SINGLE_PDE + 4 * n] = coefficient & 0xFFFFFFFF
        values.update(self.unit_registers())
        for bit, source in c["trig_map"].items():
            values[regs.TRIG_MAP + 4 * int(bit)] = source
        for bit, factor in c["prescale"].items():
            values[regs.PRESCALE + 4 * int(bit)] = factor
        return values

    # Programming, sync and first commit
    def program(self, block_sync_frame):
        self.read(regs.ID)
        self.read(regs.BUILD_REG)
        for entry, (gain, pedestal) in sorted(self.cal.items()):
            self.write(regs.CAL_TABLE + 4 * entry, 1 << 31 | gain << 16 | pedestal)
        for address, value in self.shadow_registers().items():
            self.write(address, value)
        self.read(regs.SYNC_STATUS)
        self.read(regs.CAL_TABLE + 4 * 5)
        if self.case.get("commit_at_sync") and not self.sync:
            self.sync_at_commit()
        self.delay_changes = [(f, d) for f, d in self.delay_changes if f < block_sync_frame]
        self.delay_changes.append((block_sync_frame - 1, 48))
        at_request = self.case.get("enable_at_request", False)
        commit_frame = self.commit(block_sync_frame, status=not at_request)
        self.delay_changes.append((commit_frame, self.case["align_delay"]))
        self.latency_changes.append((commit_frame - 1, self.case["latency"]))
        self.programmed_frame = commit_frame

        # Enable the trigger port once words of the old latency have left, or right after the request
        latency = self.case["latency"]
        delay = self.case["align_delay"]
        late = latency < delay + WORD_READY_FRAMES + 1
        if at_request:
            self.next_apb = self.commits[-1][0] + 1
            self.write(regs.CTRL, 1)
        else:
            if latency < 256 and not late:
                self.next_apb = max(self.next_apb, self.cycle_of(commit_frame + 256 + 2))
            self.write(regs.CTRL, 1, phase=1)
        enable_cycle = self.apb[-1].cycle + 2
        self.next_apb = max(self.next_apb, self.pending_until + 2)
        self.read(regs.COMMIT_STATUS)
        first_sent = self.counter_at(enable_cycle) - min(latency, delay + WORD_READY_FRAMES + 1) + 4
        physics_start = max(commit_frame + PHYSICS_MARGIN, first_sent)
        self.log(f"sync frame {block_sync_frame}, commit frame {commit_frame}, "
                 f"physics from frame {physics_start}")
        return physics_start

    def sync_at_commit(self):
        """Move the first sync pulse to the setup cycle of the programming commit, so C = S + 72"""
        cycle = self.next_apb + (self.next_apb - SYNC_CYCLE) % 2
        self.sync_cycle = cycle
        self.next_apb = cycle
        self.log(f"sync pulse in cycle {cycle}, in which the commit is set up")

    def commit(self, block_sync_frame, at=None, status=True):
        """Write COMMIT in a phase 1 access and return the commit frame"""
        self.next_apb = max(self.next_apb, self.pending_until + 2)
        access = self.write(regs.COMMIT, 1, phase=1, at=at).cycle + 1
        counter = self.counter_at(access)
        released_up_to = block_sync_frame
        while self.release_cycle(released_up_to) < access:
            released_up_to += 1
        frame = released_up_to + COMMIT_LEAD
        self.pending_until = self.release_cycle(frame + COMMIT_HOLD)
        if status:
            self.read(regs.COMMIT_STATUS)
        self.commits.append((access, frame))
        return frame

    # Energy deposits
    def deposit(self, frame, col, row, energy):
        b = self.build
        if not (0 <= col < b.cols and 0 <= row < b.rows) or energy < 1:
            return
        crystal = b.crystal(col, row)
        slot = self.energy.setdefault(frame, {})
        if not isinstance(slot.get(crystal), tuple):
            slot[crystal] = slot.get(crystal, 0) + energy

    def shower(self, frame, col, row, energy, spread=None):
        b = self.build
        spread = spread if spread is not None else self.rng.uniform(0.5, 1.1)
        top = b.is_top(row)
        deposits = []
        radius = 1 if spread < 0.8 else 2
        weights = {}
        for dc in range(-radius, radius + 1):
            for dr in range(-radius, radius + 1):
                c, r = col + dc, row + dr
                if not (0 <= c < b.cols and 0 <= r < b.rows) or b.is_top(r) != top:
                    continue
                weights[(c, r)] = math.exp(-(dc * dc + dr * dr) / (2 * spread * spread))
        total = sum(weights.values())
        for (c, r), w in weights.items():
            e = int(energy * w / total)
            if e >= 1:
                deposits.append((c, r, e))
        return deposits

    def link_load(self, frame, deposits):
        """True when the deposits keep every link within its record budget"""
        b = self.build
        touched = {}
        for c, r, _ in deposits:
            link = b.crystal(c, r) // CH_PER_LINK
            touched.setdefault(link, set()).add(b.crystal(c, r))
        for link, crystals in touched.items():
            counts = []
            for f in range(frame - 11, frame + 12):
                slot = self.energy.get(f, {})
                n = sum(1 for x in slot if x // CH_PER_LINK == link)
                if f == frame:
                    n += len(crystals - set(slot))
                counts.append(max(n, 1))
            if counts[11] > LINK_FRAME_LIMIT:
                return False
            for w in range(2, 13):
                for start in range(0, len(counts) - w + 1):
                    if start <= 11 < start + w and sum(counts[start:start + w]) > 2 * w + LINK_RUN_SLACK:
                        return False
        return True

    def in_quiet(self, frame, deposits):
        for c, r, _ in deposits:
            if self.link_quiet(self.build.crystal(c, r) // CH_PER_LINK, frame):
                return True
        for qframe, qcol, qrow, margin in self.quiet:
            if abs(frame - qframe) <= margin:
                for c, r, _ in deposits:
                    if abs(c - qcol) <= 3 and abs(r - qrow) <= 3:
                        return True
        return False

    def random_showers(self):
        b = self.build
        c = self.case
        lo, hi = c["shower_energy"]
        placed = 0
        for frame in self.physics_frames():
            if frame in self.quiet_frames:
                continue
            count = self.poisson(c["showers_per_frame"])
            for _ in range(count):
                col = self.rng.randrange(b.cols)
                row = self.rng.randrange(b.rows)
                energy = int(math.exp(self.rng.uniform(math.log(lo), math.log(hi))))
                frames = [frame]
                if self.rng.random() < c["pileup"]:
                    frames.append(frame + self.rng.choice([0, 1, 2]))
                for f in frames:
                    dc = 0 if f == frame else self.rng.randint(-2, 2)
                    dr = 0 if f == frame else self.rng.randint(-1, 1)
                    deposits = self.shower(f, col + dc, row + dr, energy if f == frame else energy // 2)
                    if f in self.quiet_frames or not self.in_physics(f):
                        continue
                    if deposits and not self.in_quiet(f, deposits) and self.link_load(f, deposits):
                        for cc, rr, e in deposits:
                            self.deposit(f, cc, rr, e)
                        placed += 1
            for _ in range(self.poisson(c["noise_per_frame"])):
                col, row = self.rng.randrange(b.cols), self.rng.randrange(b.rows)
                deposits = [(col, row, self.rng.randint(1, 40))]
                if not self.in_quiet(frame, deposits) and self.link_load(frame, deposits):
                    self.deposit(frame, col, row, deposits[0][2])
        self.log(f"{placed} showers placed")

    def poisson(self, mean):
        limit, k, p = math.exp(-mean), 0, 1.0
        while True:
            p *= self.rng.random()
            if p < limit:
                return k
            k += 1

    def hodoscope(self):
        b = self.build
        c = self.case
        for frame in self.physics_frames():
            for _ in range(self.poisson(c["tiles_per_frame"])):
                tile = self.rng.randrange(b.num_tiles)
                raw = self.rng.randint(30, 3000)
                if not self.link_quiet(b.num_xlinks + tile // CH_PER_LINK, frame):
                    self.tiles.setdefault(frame, {})[tile] = raw
            for _ in range(self.poisson(c["aux_per_frame"])):
                link = b.num_xlinks + self.rng.randrange(b.num_hlinks)
                value = self.rng.randint(1, 0xFFFF)
                line = self.rng.randrange(3)
                if not self.link_quiet(link, frame):
                    self.aux.setdefault(frame, {}).setdefault(link, {})[line] = value

    # Records of one link and frame
    def frame_records(self, link, frame):
        b = self.build
        records = []
        if link < b.num_xlinks:
            for crystal, energy in sorted(self.energy.get(frame, {}).items()):
                if crystal // CH_PER_LINK == link:
                    entry = crystal
                    exact = isinstance(energy, tuple)
                    value = energy[0] if exact else min(int(energy), 8191)
                    raw = energy[1] if exact and len(energy) > 1 else self.raw_for(entry, value, exact)
                    records.append([KIND_HIT, crystal % CH_PER_LINK, raw])
        else:
            first_tile = (link - b.num_xlinks) * CH_PER_LINK
            for tile, raw in sorted(self.tiles.get(frame, {}).items()):
                if first_tile <= tile < first_tile + CH_PER_LINK:
                    records.append([KIND_HIT, tile - first_tile, raw])
            for line, value in sorted(self.aux.get(frame, {}).get(link, {}).items()):
                records.append([KIND_AUX, line, value])
        if len(records) > 2 and self.rng.random() < 0.3:
            self.rng.shuffle(records)
        if not records:
            records.append([KIND_EMPTY, 0, 0])
        return [link_record(frame, kind, i == len(records) - 1, channel, value)
                for i, (kind, channel, value) in enumerate(records)]

    # Front ends
    def front_ends(self):
        b = self.build
        self.link_words = []
        blocked = {self.sync_cycle}
        last_frame = self.counter_at(self.end_cycle) + 8
        lead_min, lead_max = self.case.get("link_lead", (LEAD_MIN, LEAD_MAX))
        for link in range(b.num_links):
            lead = self.rng.randint(lead_min, lead_max)
            sync_offset = self.rng.randrange(SYNC_EVERY)
            lead = self.link_leads.get(link, lead)
            cycle = RESET_PIN_DELAY
            frame = self.counter_at(2) - 48 + lead
            synced_once = False
            while frame < last_frame:
                due = self.release_cycle(frame) - 2 * lead + self.rng.randint(0, 1)
                free = cycle
                cycle = max(cycle, due)
                if cycle > self.end_cycle:
                    break
                words = []
                edit = self.link_edit(link, frame)
                if not synced_once and cycle > self.sync_cycle + 4:
                    words.append(link_record(frame, KIND_SYNC, 0, 0, frame))
                    synced_once = True
                elif (frame - sync_offset) % SYNC_EVERY == 0 and not self.link_quiet(link, frame):
                    words.append(link_record(frame, KIND_SYNC, 0, 0, frame))
                records = self.frame_records(link, frame)
                if edit:
                    records, cycle = self.apply_edit(edit, link, frame, records, cycle)
                words += records
                cycle = self.planned_cycle(link, frame, cycle, free, len(words), blocked)
                for word in words:
                    while cycle in blocked:
                        cycle += 1
                    self.link_words.append((cycle, link, word))
                    cycle += 1
                frame += 1

                # Skip the frames that can no longer meet their release after a late frame
                if edit and edit["type"] == "late":
                    while self.release_cycle(frame) < cycle + 2 * LATE_RESUME:
                        frame += 1
        # Make sure a record arrives in the first cycle after each reset, and one in the last cycle in reset
        for after in self.first_after_reset:
            busy = {link for cycle, link, _ in self.link_words if cycle == after}
            if not busy:
                frame = self.counter_at(after)
                self.link_words.append((after, b.num_links - 1, link_record(frame, KIND_EMPTY, 1, 0, 0)))
                busy_next = [w for w in self.link_words if w[1] == b.num_links - 1 and w[0] == after]
                if len(busy_next) > 1:
                    raise SystemExit("gen: cannot place a record in the first cycle after reset")
        for last in self.last_in_reset:
            free = [link for link in range(b.num_links)
                    if not any(c == last and l == link for c, l, _ in self.link_words)]
            if not free:
                raise SystemExit("gen: cannot place a record in the last cycle in reset")
            frame = self.counter_at(last)
            self.link_words.append((last, free[0], link_record(frame, KIND_EMPTY, 1, 0, 0)))
        self.link_words.sort(key=lambda item: (item[0], item[1]))
        seen = set()
        for cycle, link, _ in self.link_words:
            if (cycle, link) in seen:
                raise SystemExit(f"gen: two records on link {link} in cycle {cycle}")
            seen.add((cycle, link))

    def link_edit(self, link, frame):
        for edit in self.link_edits:
            if edit["link"] == link and edit["frame"] == frame:
                return edit
        return None

    def apply_edit(self, edit, link, frame, records, cycle):
        kind = edit["type"]
        if kind == "skip_frame":
            return [], cycle
        if kind == "duplicate_after_last":
            return records + [records[-1]], cycle
        if kind == "duplicate_channel":
            first = records[0]
            duplicate = first & ~(1 << 20)
            return [duplicate] + records, cycle
        if kind == "incomplete":
            return [r & ~(1 << 20) for r in records], cycle
        if kind == "late":
            late_cycle = self.release_cycle(frame) + edit.get("after", 6)
            return records, max(cycle, late_cycle)
        if kind == "relock_revisit":
            return records + edit["words"], cycle
        if kind == "protocol":
            what = edit["what"]
            if what == "reserved":
                extra = link_record(frame, 5, 0, 0, 0)
            elif what == "aux_crystal":
                extra = link_record(frame, KIND_AUX, 0, 0, 100)
            elif what == "aux_channel":
                extra = link_record(frame, KIND_AUX, 0, 3, 100)
            elif what == "empty_no_last":
                extra = link_record(frame, KIND_EMPTY, 0, 0, 0)
            elif what == "switched_off":
                extra = link_record(frame, KIND_HIT, 0, edit["channel"], 500)
            elif what == "reserved_last":
                return [r & ~(1 << 20) for r in records] + [link_record(frame, 6, 1, 0, 0)], cycle
            return [extra] + records, cycle
        raise SystemExit(f"gen: unknown link edit {kind}")

    # Link bursts, arrival limits and realignment
    def link_quiet(self, link, frame):
        return any(l == link and first <= frame <= last for l, first, last in self.quiet_links)

    def planned_cycle(self, link, frame, cycle, free, count, blocked):
        """First cycle of a frame whose records the case places exactly"""
        plan = self.link_plans.get((link, frame))
        if plan is None:
            return cycle
        start = plan["first"] if "first" in plan else plan["last"] - count + 1
        if start < free or any(start <= c < start + count for c in blocked):
            raise SystemExit(f"gen: link {link} frame {frame} cannot start in cycle {start}, "
                             f"the link is busy until cycle {free}")
        return start

    def early_limit_cycle(self, frame):
        """First arrival cycle at which the frame is no more than 64 frames beyond R_w"""
        return self.release_cycle(frame - LINK_EARLY_LIMIT - 1) - WRITE_DELAY

    def latest_cycle(self, frame):
        return self.release_cycle(frame) - WRITE_DELAY - 1

    def hold_link(self, link, first, last, lead=None):
        self.quiet_links.append((link, first, last))
        if lead is not None:
            if lead > LINK_EARLY_LIMIT + 6:
                raise SystemExit(f"gen: link {link} would run beyond the early limit")
            self.link_leads[link] = max(self.link_leads.get(link, 0), lead)

    def expect_link_counters(self, link, counters, value=0):
        for counter in counters:
            self.counter_checks.append((regs.LINK_COUNT + 0x20 * link + 4 * counter, value))

    def directed_link(self, kind, item, frame):
        if kind == "link_burst":
            self.directed_burst_links(item, frame)
        elif kind == "arrival":
            self.directed_arrival(item, frame)
        elif kind == "realign":
            self.directed_realign(item, frame)
        elif kind == "quiet_spell":
            self.directed_quiet_spell(item, frame)
        elif kind == "relock_revisit":
            self.directed_relock_revisit(item, frame)
        elif kind == "late_wrap":
            self.directed_late_wrap(item, frame)
        elif kind == "clear_counters":
            self.next_apb = max(self.next_apb, self.cycle_of(frame))
            self.write(regs.MON_CTRL, 2)
            self.next_apb += 2
        else:
            return False
        return True

    def directed_burst_links(self, item, frame):
        """Back-to-back frames of every channel, the last record a given number of frames early"""
        b = self.build
        frames = item.get("frames", 8)
        early = item.get("early", 0)
        lo, hi = item.get("energy", [20, 3000])
        links = list(range(b.num_xlinks)) if item.get("links") == "crystal" else item["links"]
        for link in links:
            crystal = link < b.num_xlinks
            per_frame = CH_PER_LINK if crystal else CH_PER_LINK + 3
            end = self.latest_cycle(frame + frames - 1) - 2 * early
            start = end - frames * per_frame + 1

            # Run the link far enough ahead that frame F-1 leaves before the burst, with a frame to
            # spare unless that would pass the early limit
            needed = -(-(self.release_cycle(frame - 1) + 2 - start) // 2)
            lead = max(needed, min(needed + 2, LINK_EARLY_LIMIT + 6))
            self.hold_link(link, frame - LINK_EARLY_LIMIT - 8, frame + frames + 8, lead)
            for k in range(frames):
                f = frame + k
                for channel in range(CH_PER_LINK):
                    energy = self.rng.randint(lo, hi)
                    if crystal:
                        col, row = self.build.position(link * CH_PER_LINK + channel)
                        self.deposit_exact(f, col, row, energy)
                    else:
                        tile = (link - b.num_xlinks) * CH_PER_LINK + channel
                        entry = link * CH_PER_LINK + channel
                        self.tiles.setdefault(f, {})[tile] = self.raw_for(entry, energy, True)
                if not crystal:
                    amplitudes = item.get("aux", [1000, 1000, 1000])
                    self.aux.setdefault(f, {})[link] = {line: amplitudes[line] for line in range(3)}
                self.link_plans[(link, f)] = {"first": start + k * per_frame}
                if item.get("accepts") and link == links[0] and k % 3 == 1:
                    self.directed_accepts.append(f)
                if item.get("check", True):
                    self.frame_checks.append((f, 0))
            if item.get("check", True):
                self.expect_link_counters(link, ERROR_COUNTERS.values())
            self.log(f"link {link} burst of frames {frame} to {frame + frames - 1} in cycles {start} to {end}")

    def directed_arrival(self, item, frame):
        """One frame placed at the early limit or at the latest arrival, shifted by whole cycles"""
        link = item["link"]
        shift = item.get("shift", 0)
        for channel, energy in item["hits"]:
            col, row = self.build.position(link * CH_PER_LINK + channel)
            self.deposit_exact(frame, col, row, energy)
        if item["at"] == "early_limit":
            self.hold_link(link, frame - 4, frame + 4, LINK_EARLY_LIMIT + 6)
            self.link_plans[(link, frame - 1)] = {"first": self.early_limit_cycle(frame - 1)}
            self.link_plans[(link, frame)] = {"first": self.early_limit_cycle(frame) + shift}
        else:
            self.hold_link(link, frame - 4, frame + 6)
            self.link_plans[(link, frame)] = {"last": self.latest_cycle(frame) + shift}
        if "flag" in item:
            self.frame_checks.append((frame, item["flag"]))
        if "counters" in item:
            for name, counter in ERROR_COUNTERS.items():
                self.expect_link_counters(link, (counter,), item["counters"].get(name, 0))
        window = min(self.case["hit_window"], 4) + 2
        self.quiet_frames.update(range(frame - window, frame + window + 1))

    def directed_quiet_spell(self, item, frame):
        """Records on every link around a spell of frames that are each one empty record"""
        b = self.build
        spell = item["frames"]
        active = item.get("active", 100)
        last = frame + spell - 1
        lead = item.get("lead")
        for link in range(b.num_links):
            self.hold_link(link, frame, last, lead)
        self.quiet_frames.update(range(frame, last + 1))
        before = range(frame - active, frame)
        after = range(last + 1, last + 1 + active)
        for f in list(before) + list(after):
            self.spell_records(f)
            self.frame_checks.append((f, 0))
        accepts = item.get("accept_every", 50)
        if accepts:
            self.directed_accepts += [f for f in list(before) + list(after)
                                      if (f - before.start) % accepts == accepts // 2]
        for link in range(b.num_links):
            self.expect_link_counters(link, ERROR_COUNTERS.values())
        self.log(f"records in frames {before.start} to {before.stop - 1} and {after.start} to {after.stop - 1}, "
                 f"empty frames {frame} to {last}")

    def spell_records(self, frame):
        """One record per link: a crystal hit, and on a hodoscope link a tile hit or an LED pulse in turn"""
        b = self.build
        for link in range(b.num_xlinks):
            col, row = b.position(link * CH_PER_LINK + self.rng.randrange(CH_PER_LINK))
            self.deposit_exact(frame, col, row, self.rng.randint(150, 2500))
        for link in range(b.num_xlinks, b.num_links):
            first_tile = (link - b.num_xlinks) * CH_PER_LINK
            if frame % 2:
                tile = first_tile + self.rng.randrange(min(CH_PER_LINK, b.num_tiles - first_tile))
                self.tiles.setdefault(frame, {})[tile] = self.raw_for(link * CH_PER_LINK + tile - first_tile,
                                                                      self.rng.randint(30, 300), True)
            else:
                self.aux.setdefault(frame, {}).setdefault(link, {})[0] = LED_AMPLITUDE

    def directed_relock_revisit(self, item, frame):
        """A record of F + ahead, a sync record back to F, then F to F + ahead with a record each on one line"""
        b = self.build
        link = item["link"]
        channel = item["channel"]
        ahead = item.get("ahead", 5)
        first_value, value = item.get("values", [700, 300])
        crystal = link < b.num_xlinks
        self.hold_link(link, frame - 8, frame + ahead + 8)
        self.quiet_frames.update(range(frame - 8, frame + ahead + 9))
        if crystal:
            col, row = b.position(link * CH_PER_LINK + channel)
            record = link_record(frame + ahead, KIND_HIT, 1, channel,
                                 self.raw_for(link * CH_PER_LINK + channel, first_value, True))
            for f in range(frame, frame + ahead + 1):
                self.deposit_exact(f, col, row, value)
        else:
            record = link_record(frame + ahead, KIND_AUX, 1, channel, first_value)
            for f in range(frame, frame + ahead + 1):
                self.aux.setdefault(f, {}).setdefault(link, {})[channel] = value
        sync = link_record(frame, KIND_SYNC, 0, 0, frame)
        self.link_edits.append({"type": "relock_revisit", "link": link, "frame": frame - 1, "words": [record, sync]})
        self.directed_accepts += [frame + 1, frame + ahead]
        for f in range(frame, frame + ahead + 1):
            self.frame_checks.append((f, 1))
        for name, counter in ERROR_COUNTERS.items():
            self.expect_link_counters(link, (counter,), item.get("counters", {}).get(name, 0))
        self.log(f"link {link} sends frame {frame + ahead} after frame {frame - 1}, then relocks to frame {frame}")

    def directed_late_wrap(self, item, frame):
        """A hit in time on one channel, every frame late up to 2^16 frames later, then a hit there in time"""
        b = self.build
        link = item["link"]
        channel = item["channel"]
        lag = item.get("lag", 10)
        last = frame + item.get("frames", 1 << 16)
        col, row = b.position(link * CH_PER_LINK + channel)
        for f in (frame, last):
            self.deposit_exact(f, col, row, item.get("energy", 800))
            self.frame_checks.append((f, 0))
        self.hold_link(link, frame + 1, last - 1)

        # Send each frame lag frames after its release, then catch up one record a cycle, every record late,
        # so that the last frame is the first in time since the first
        catch_up = 2 * lag + 12
        for f in range(frame + 1, last - catch_up):
            self.link_plans[(link, f)] = {"first": self.release_cycle(f) + 2 * lag}
        for f in range(last - catch_up, last + 1):
            self.link_plans[(link, f)] = {"last": self.latest_cycle(last) - (last - f)}
        late = last - frame - 1
        counts = {"LATE": late, "MISSING": late}
        for name, counter in ERROR_COUNTERS.items():
            self.expect_link_counters(link, (counter,), counts.get(name, 0))
        self.log(f"link {link} sends frames {frame + 1} to {last - 1} late, channel {channel} hit in time "
                 f"in frames {frame} and {last}")

    def directed_realign(self, item, frame):
        """ALIGN_DELAY, and LATENCY when given, changed with the trigger port off, C near the given frame"""
        value = item["align_delay"]
        delay = self.release_delay(frame)
        latency = item.get("latency", self.latency_at(frame))
        enable = item.get("enable", "done")
        transfers = 6 if "latency" in item else 4
        self.next_apb = max(self.next_apb, self.pending_until + 2,
                            self.cycle_of(frame - COMMIT_LEAD + delay - 1) - transfers * APB_SPACING)
        self.write(regs.CTRL, 0, phase=self.quiet_phase(self.next_apb))
        self.write(regs.ALIGN_DELAY, value)
        self.read(regs.ALIGN_DELAY)
        if "latency" in item:
            self.write(regs.LATENCY, latency)
            self.read(regs.LATENCY)
        commit_frame = self.commit(self.block_sync_frame, status=enable == "done")
        old_schedule_hold = self.pending_until
        self.delay_changes.append((commit_frame, value))
        self.latency_changes.append((commit_frame - 1, latency))
        self.log(f"ALIGN_DELAY {delay} to {value}, LATENCY {latency}, at commit frame {commit_frame}")

        # PENDING lasts until the 32nd release after that of C, which a raise puts off by its pause
        self.pending_until = self.cycle_of(commit_frame + max(delay, value) + COMMIT_HOLD)

        # Enable the port 32 frames after C on the old schedule by default, before PENDING clears after a raise
        if enable == "done":
            self.next_apb = max(self.next_apb, old_schedule_hold + 2)
            self.read(regs.COMMIT_STATUS)
            self.read(regs.FRAME)
            self.write(regs.CTRL, 1, phase=self.quiet_phase(self.next_apb))
        else:
            # Set TRIG_OUT_EN again right after the COMMIT access phase, or in the cycle after the release of
            # C + 1, the first release under the new value
            if enable == "request":
                at = self.commits[-1][0] + 3
                self.next_apb = at - 2
            elif enable == "effect":
                at = self.release_cycle(commit_frame + 1) + 1
            else:
                raise SystemExit(f"gen: unknown enable {enable} of a realignment")
            enabled = self.write(regs.CTRL, 1, at=at - 2)
            if enabled.cycle + 2 != at:
                raise SystemExit(f"gen: CTRL cannot be written to enable the port in cycle {at}")
            self.word_checks.append((commit_frame, delay, value, at, "latency" not in item))
            self.log(f"trigger port enabled again from cycle {at}")
        if item.get("read_late"):
            self.read_word_counters(commit_frame, value)
        if "accepts" in item:
            self.realign_accepts(item["accepts"], commit_frame)

    def realign_accepts(self, accepts, commit_frame):
        """Accepts for the frames from C + first to C + last, each in phase 1 of counter frame F + after"""
        first, last = accepts["frames"]
        after = accepts.get("after", self.case["latency"])
        for frame in range(commit_frame + first, commit_frame + last + 1):
            self.l1a.append((self.cycle_of(frame + after, 1), frame & 0xFFFF))
        self.log(f"accepts for frames {commit_frame + first} to {commit_frame + last} in counter frame F + {after}")

    def latency_at(self, frame):
        latency = 256
        for after, value in self.latency_changes:
            if frame > after:
                latency = value
        return latency

    def quiet_phase(self, cycle):
        """Access phase of a CTRL write that meets no word, because on-time words leave in phase 0 and late ones in 1"""
        frame = self.counter_at(cycle) - self.release_delay(self.counter_at(cycle)) - WORD_READY_FRAMES
        late = self.latency_at(frame) < self.release_delay(frame) + WORD_READY_FRAMES + 1
        return 0 if late else 1

    def read_word_counters(self, commit_frame, value):
        """Snapshot and read the word counters once the words of the frames around C have left"""
        last = commit_frame + 2
        leave = last + max(self.latency_at(last), value + WORD_READY_FRAMES + 1) + 1
        self.next_apb = max(self.next_apb, self.cycle_of(leave))
        self.write(regs.MON_CTRL, 1)
        self.next_apb += 2
        self.read(regs.TRIG_LATE_COUNT)
        self.read(regs.TRIG_SENT_COUNT)

    def check_link_expectations(self, model):
        """Outcomes that the case states, against the model"""
        failures = 0
        for frame, flag in self.frame_checks:
            released = model.released.get(frame)
            if released is None or released[1] != flag:
                self.log(f"frame {frame} is expected released with flag {flag}, the model gives {released}")
                failures += 1
        for address, value in self.counter_checks:
            if model.final_counters[address] != value:
                self.log(f"counter {address:04x} is expected {value}, the model gives {model.final_counters[address]}")
                failures += 1
        if self.frame_checks or self.counter_checks:
            self.log(f"{len(self.frame_checks)} frame flags and {len(self.counter_checks)} counters checked, "
                     f"{failures} wrong")
        return failures == 0 and self.check_raise_words(model)

    def check_raise_words(self, model):
        """Words of the frames around each realignment with the port enabled early

        Every word from C - 29 on must leave unless the commit also changes LATENCY, which can drop them.
        """
        sent = {}
        for cycle, frame, _, late in model.trig_words:
            sent[frame] = (cycle, late)
        missing = 0
        for commit_frame, delay, value, at, complete in self.word_checks:
            frames = range(commit_frame - WORD_READY_FRAMES - 1, commit_frame + 2)
            on_time = [f for f in frames if f in sent and not sent[f][1]]
            late = [f for f in frames if f in sent and sent[f][1]]
            absent = [f for f in frames if f not in sent]
            self.log(f"ALIGN_DELAY {delay} to {value} at C {commit_frame}, port enabled from cycle {at}: frames "
                     f"{frames[0]} to {frames[-1]} have {len(on_time)} words on time, {len(late)} late and "
                     f"{len(absent)} not sent")
            if complete:
                missing += sum(1 for f in absent if f > commit_frame - WORD_READY_FRAMES)
        if missing:
            self.log(f"{missing} words of frames from C - 29 on are not sent, so the case does not check them")
        return missing == 0

    # L1 accepts
    def accepts(self):
        c = self.case
        latency = c["latency"]
        for first, last in self.physics if c["l1a_every"] else []:
            frame = first + self.rng.randint(2, 10)
            while frame < last:
                arrival = self.cycle_of(frame + latency, self.rng.randint(0, 1)) + 2 * self.rng.randint(1, 20)
                if not any(self.cycle_of(frame) - 600 < a < arrival + 600 for a, _ in self.resets):
                    self.l1a.append((arrival, frame & 0xFFFF))
                frame += max(1, int(self.rng.expovariate(1 / c["l1a_every"])))

        for frame in self.directed_accepts:
            arrival = self.cycle_of(frame + latency, 1) + 2 * self.rng.randint(1, 6)
            self.l1a.append((arrival, frame & 0xFFFF))

    def physics_frames(self):
        for first, last in self.physics:
            yield from range(first, last)

    def in_physics(self, frame):
        return any(first <= frame < last for first, last in self.physics)

    def schedule_end(self):
        c = self.case
        last = self.physics[-1][1]
        latency = self.latency_at(last)
        tail = last + max(latency, self.release_delay(last) + WORD_READY_FRAMES + 1) + 60
        self.cycles = self.cycle_of(tail) + 200 + 8 * c["backpressure"] + self.extra_tail
        self.cycles = max(self.cycles, self.next_apb + 60)
        counters = len(regs.RegisterMap(self.build).counters)
        self.end_cycle = self.cycles + 16 + 3 * counters

    def finish(self):
        # Disable the trigger port before the final snapshot
        self.next_apb = max(self.next_apb, self.cycles - 40)
        self.write(regs.CTRL, 0, phase=self.quiet_phase(self.next_apb))
        self.read(regs.SYNC_STATUS)
        self.read(regs.COMMIT_STATUS)
        if self.next_apb > self.cycles - 4:
            raise SystemExit("gen: APB transfers run past the end of the run")

    # Directed items in frame order
    def directed(self):
        items = sorted(self.case["directed"], key=lambda item: item.get("frame_offset", 0))
        base = self.physics[0][0]
        for item in items:
            kind = item["type"]
            frame = base + item.get("frame_offset", 0)
            if kind == "hits":
                for offset, col, row, energy in item["hits"]:
                    self.deposit_exact(frame + offset, col, row, energy)
                    self.quiet.append((frame + offset, col, row, 10))
                self.directed_accepts.append(frame)
            elif kind in ("skip_frame", "duplicate_after_last", "duplicate_channel", "incomplete",
                          "late", "protocol"):
                edit = dict(item)
                edit["frame"] = frame
                self.link_edits.append(edit)
                window = min(self.case["hit_window"], 4) + 2
                skipped = LATE_RESUME + 12 if kind == "late" else 0
                self.quiet_frames.update(range(frame - window, frame + skipped + window + 1))
            elif kind == "commit":
                self.directed_commit(item, frame)
            elif kind == "apb":
                self.directed_apb(item, frame)
            elif kind == "l1a_burst":
                self.directed_burst(item, frame)
            elif kind == "full_load":
                self.directed_full_load(item, frame)
            elif kind == "accept_pair":
                self.directed_accept_pair(item, frame)
            elif kind == "accept_burst":
                self.directed_accept_burst(item, frame)
            elif kind == "busy_accepts":
                self.directed_busy_accepts(item, frame)
            elif kind == "accept":
                self.directed_accept(item)
            elif kind == "reset":
                base = self.directed_reset(item, frame)
            elif kind == "calib_ties":
                self.directed_ties(item, frame)
            elif kind == "led":
                self.directed_led(item, frame)
            elif not self.directed_unit(kind, item, frame) and not self.directed_link(kind, item, frame):
                raise SystemExit(f"gen: unknown directed item {kind}")

    def register_address(self, name):
        """Address of a register named as in the register table, with an index suffix"""
        for prefix, base, stride in (("SINGLE", regs.SINGLE_BASE, regs.SINGLE_STRIDE),):
            if name.startswith(prefix) and name[len(prefix)].isdigit():
                index = int(name[len(prefix)])
                field = name[len(prefix) + 2:]
                offsets = {"CTRL": regs.SINGLE_CTRL, "EMIN": regs.SINGLE_EMIN, "EMAX": regs.SINGLE_EMAX,
                           "NMIN": regs.SINGLE_NMIN, "XMIN": regs.SINGLE_XMIN, "PDE_C0": regs.SINGLE_PDE,
                           "PDE_C1": regs.SINGLE_PDE + 4, "PDE_C2": regs.SINGLE_PDE + 8,
                           "PDE_C3": regs.SINGLE_PDE + 12}
                return base + stride * index + offsets[field]
        if name.startswith("PAIR") and name[4].isdigit():
            index = int(name[4])
            return regs.PAIR_BASE + regs.PAIR_STRIDE * index + getattr(regs, "PAIR_" + name[6:])
        for prefix, base in (("TRIG_MAP", regs.TRIG_MAP), ("PRESCALE", regs.PRESCALE), ("GEO_COL", regs.GEO_COL),
                             ("GEO_ROW", regs.GEO_ROW), ("HODO_MATCH", regs.HODO_MATCH),
                             ("HODO_RANGE", regs.HODO_RANGE)):
            if name.startswith(prefix):
                return base + 4 * int(name[len(prefix):])
        return getattr(regs, name)

    def directed_commit(self, item, frame):
        """Shadow writes and a commit whose frame C lands near the given frame"""
        delay = self.release_delay(frame)
        writes = [(self.register_address(n), v) for n, v in item["set"].items()]
        table = self.table_changes(item.get("cal", {}))
        at = self.cycle_of(frame - COMMIT_LEAD + delay - 1) - APB_SPACING * (len(writes) + len(table) + 1)
        self.next_apb = max(self.next_apb, self.pending_until + 2, at)
        for address, value in writes:
            self.write(address, value & 0xFFFFFFFF)
            self.read(address)
        for entry, value in table:
            self.write(regs.CAL_TABLE + 4 * entry, value)
        commit_frame = self.commit(self.block_sync_frame)
        self.log(f"commit for frame {commit_frame}")
        self.read(regs.COMMIT_STATUS, at=self.pending_until + 2)
        self.read(regs.IRQ_STATUS)
        self.write(regs.IRQ_STATUS, 1)

    def table_changes(self, change):
        """Calibration entries of the given links with their gains scaled"""
        entries = []
        for link in change.get("links", []):
            for channel in range(CH_PER_LINK):
                entry = link * CH_PER_LINK + channel
                if entry in self.cal:
                    gain, pedestal = self.cal[entry]
                    gain = min(max(int(gain * change["gain_scale"]), 1), 0x7FFF)
                    entries.append((entry, 1 << 31 | gain << 16 | pedestal))
        return entries

    def directed_apb(self, item, frame):
        """Transfers from the case file, written as [op, address, data, strobe]"""
        self.next_apb = max(self.next_apb, self.cycle_of(frame))
        spacing = item.get("spacing", APB_SPACING)
        if spacing < 2:
            raise SystemExit("gen: a transfer cannot be set up before the access phase of the one before it")
        transfers = item["transfers"]
        for index, op in enumerate(transfers):
            if op[0] == "C":
                self.commit(self.block_sync_frame)
            elif op[0] == "WAIT":
                self.next_apb = max(self.next_apb, self.pending_until + 2)
            elif op[0] == "R":
                self.read(int(op[1], 16))
            else:
                strobe = int(op[3], 16) if len(op) > 3 else 0xF
                address = int(op[1], 16)
                self.write(address, int(op[2], 16), strobe=strobe,
                           phase=1 if address == regs.CTRL else None)

                # Leave the snapshot one frame before the next read
                if address == regs.MON_CTRL:
                    self.next_apb += 2

            # Set up the next transfer of the item as early as it asks, down to the cycle after this access phase
            if op[0] in ("R", "W") and index + 1 < len(transfers):
                self.next_apb -= APB_SPACING - spacing

    def directed_burst(self, item, frame):
        """Accepts on consecutive cycles, all before the first can be served"""
        count = item["count"]
        delay = self.release_delay(frame)
        start = self.release_cycle(frame + count - 1) + 4
        for k in range(count):
            self.l1a.append((start + k, (frame + k) & 0xFFFF))
        last_written = self.release_cycle(frame + self.case["ro_after"] + WORD_READY_FRAMES)
        if start + count >= last_written:
            raise SystemExit("gen: the accept burst is too long to fill the queue")

    def directed_full_load(self, item, frame):
        """Isolated seeds, several per half and frame, one or two per link"""
        b = self.build
        lo, hi = item["per_half"]
        for f in range(frame, frame + item["frames"]):
            for top in (0, 1):
                wanted = self.rng.randint(lo, hi)
                links = [l for l in range(b.num_xlinks) if (l + f + top) % 2 == 0]
                placed = []
                for k in range(wanted):
                    link = links[k % len(links)]
                    second = k >= len(links)
                    col = 2 * link + (1 if second else 0)
                    half = b.half_rows
                    row = (half if top else 0) + (2 if second else 0) + self.rng.randrange(half // 2 - 1 if half > 2 else 1)
                    placed.append((col, row))
                for col, row in placed:
                    self.deposit_exact(f, col, row, self.rng.randint(150, 3000))

    def directed_accept_pair(self, item, frame):
        """Two accepts a given number of frames apart, with every frame of both windows at full load"""
        before, after = self.case["ro_before"], self.case["ro_after"]
        second = frame + item["gap"]
        self.directed_full_load({"per_half": item["per_half"], "frames": second + after + 3 - (frame - before - 2)},
                                frame - before - 2)
        self.directed_accepts += [frame, second]
        self.log(f"accepts for frames {frame} and {second}, full load from frame {frame - before - 2}")

    def full_load_windows(self, item, first, count):
        """Full load with an LED pulse on aux line 0 in every frame, so that a calibration record can
        fill the row when the case enables the LED source"""
        self.directed_full_load({"per_half": item["per_half"], "frames": count}, first)
        for f in range(first, first + count):
            self.aux.setdefault(f, {}).setdefault(self.build.num_xlinks, {})[0] = LED_AMPLITUDE

    def directed_led(self, item, frame):
        """An LED pulse on aux line 0 in every frame of a run of frames"""
        for f in range(frame, frame + item["frames"]):
            self.aux.setdefault(f, {}).setdefault(self.build.num_xlinks, {})[0] = LED_AMPLITUDE

    def directed_accept_burst(self, item, frame):
        """Accepts for consecutive frames at full load, each in the cycle after its trigger word leaves"""
        before, after = self.case["ro_before"], self.case["ro_after"]
        count = item["count"]
        first = frame - before - 2
        self.full_load_windows(item, first, count + before + after + 5)
        latency = self.case["latency"]
        for f in range(frame, frame + count):
            self.l1a.append((self.cycle_of(f + latency, 1), f & 0xFFFF))
        self.extra_tail += count * (2 * event_words(self.build, before, after) + SLOW_START) + 200
        self.log(f"{count} accepts for frames {frame} to {frame + count - 1}, full load from frame {first}")

    def directed_accept(self, item):
        """One accept for a frame counted from the sync or the programming commit, in a chosen counter frame"""
        origin = {"sync": self.block_sync_frame, "commit": self.programmed_frame}[item["from"]]
        frame = origin + item["frame_offset"]
        arrival = self.cycle_of(frame + item["after"], item.get("phase", 0))
        self.l1a.append((arrival, frame & 0xFFFF))
        self.log(f"accept for frame {frame} in cycle {arrival}, counter frame {frame + item['after']}")

    def directed_busy_accepts(self, item, frame):
        """Frames that the testbench accepts whenever o_busy is low, with every window at full load"""
        b = self.build
        before, after = self.case["ro_before"], self.case["ro_after"]
        last = frame + item["frames"] - 1
        if self.case["l1a_every"] or self.accept_range is not None:
            raise SystemExit("gen: busy-gated accepts take every accept of the case")
        if last > 0xFFFF:
            raise SystemExit("gen: busy-gated accept frames pass the 16-bit frame wrap")
        first_load = frame - before - 2
        self.full_load_windows(item, first_load, last + after + 3 - first_load)
        self.accept_mode = "BUSY"
        self.accept_range = (frame, last)

        # Leave room for a full queue to drain at the slowest rate the model allows. A wide window keeps
        # the queue short under o_busy, so its case can name fewer events to save cycles of the run.
        waiting = item.get("drain_events", b.l1a_depth)
        self.extra_tail += waiting * (2 * event_words(b, before, after) + SLOW_START) + 200
        self.log(f"busy-gated accepts for frames {frame} to {last}, full load from frame {first_load}")

    def directed_reset(self, item, frame):
        """Reset in mid-traffic, then sync, program and commit again"""
        length = item["length"]
        start = self.cycle_of(frame) + item.get("phase", 0)
        self.next_apb = max(self.next_apb, start + 2)
        first, _ = self.physics[-1]
        self.physics[-1] = (first, frame - 40)
        self.resets.append((start, length))

        # The block is in reset from start + RESET_PIN_DELAY up to the cycle before after
        after = start + length + RESET_PIN_DELAY
        self.log(f"reset pin low in cycles {start} to {start + length - 1}, block in reset up to cycle {after - 1}")
        held = item.get("held_apb")
        if held in ("write_before", "hist_before"):
            self.held_before_reset(item, start, after)
        elif held == "write":
            # Set up in the last cycle in reset, so the transfer is held until reset ends
            self.apb.append(Transfer(after - 1, True, regs.GEO_COL + 4, 0x1234))
        elif held:
            self.apb.append(Transfer(after - 1, False, regs.CTRL, 0))
        else:
            self.apb.append(Transfer(after, False, regs.ID, 0))
        self.first_after_reset.append(after)
        self.next_apb = after + APB_SPACING
        if held == "hist_before":
            self.next_apb += hist.READ_WAITS
        if held == "write_before":
            # Read back in the first free setup cycle, right after the held write completes
            self.next_apb = after + 2
        if held in ("write", "write_before"):
            self.read(regs.GEO_COL + 4)
        self.read(regs.SYNC_STATUS)
        sync_cycle = after + item.get("sync_after", 20)
        if (sync_cycle - self.sync_cycle) % 2:
            if "sync_after" in item:
                raise SystemExit(f"gen: the sync pulse in cycle {sync_cycle} would fall in phase 1")
            sync_cycle += 1
        self.block_sync_frame = self.counter_at(sync_cycle)
        self.sync.append((sync_cycle, self.block_sync_frame & 0xFFFF))
        if "at_sync" in item:
            self.transfers_at_sync(item["at_sync"], sync_cycle)
        if item.get("edge_pulses"):
            self.edge_pulses(start, after, length)
        if "at_sync" not in item:
            self.pending_until = 0
        self.next_apb = max(self.next_apb, sync_cycle + 2)
        self.read(regs.CAL_TABLE + 4 * 7)
        physics_start = self.program(self.block_sync_frame)
        self.physics.append((physics_start, physics_start + item["frames_after"]))
        if item.get("edge_pulses"):
            self.edge_accepts(after, sync_cycle, physics_start)
        if "sync_frame" in item:
            self.resync(item, start, physics_start)
        return physics_start

    def held_before_reset(self, item, start, after):
        """A write or histogram read set up in the cycle before the block enters reset"""
        setup = start + RESET_PIN_DELAY - 1
        if item["held_apb"] == "write_before":
            transfer = Transfer(setup, True, regs.GEO_COL + 4, 0x1234)
        else:
            col, row = item["hist_crystal"]
            address = regs.HIST_RATE + 4 * self.build.crystal(col, row)

            # Read the bin once before reset too, so the held read shows the cleared count
            if self.apb and self.apb[-1].cycle > setup - 9:
                raise SystemExit(f"gen: the bin cannot be read in cycle {setup - 6}")
            self.apb.append(Transfer(setup - 6, False, address, 0))
            transfer = Transfer(setup, False, address, 0)
        if self.apb and self.apb[-1].cycle > setup - 3:
            raise SystemExit(f"gen: the transfer in cycle {self.apb[-1].cycle} meets the one held over reset")
        self.apb.append(transfer)
        self.log(f"{'write' if transfer.write else 'read'} of {transfer.address:04x} set up in cycle {setup}, "
                 f"held until reset ends in cycle {after - 1}")

    def transfers_at_sync(self, transfers, sync_cycle):
        """COMMIT writes and register reads set up at a fixed offset from the sync pulse"""
        self.pending_until = 0
        for offset, op, *name in transfers:
            cycle = sync_cycle + offset
            if self.next_apb > cycle:
                raise SystemExit(f"gen: APB is busy in cycle {cycle}, {offset} from the sync pulse")
            if op == "C":
                self.write(regs.COMMIT, 1, at=cycle)

                # Keep the programming clear of a commit that is taken
                if offset >= 0:
                    frame = self.block_sync_frame + COMMIT_LEAD
                    self.pending_until = self.cycle_of(frame + COMMIT_HOLD + 48)
                self.log(f"COMMIT set up in cycle {cycle}, {offset} from the sync pulse")
            else:
                self.read(getattr(regs, name[0]), at=cycle)
                self.log(f"{name[0]} read set up in cycle {cycle}, {offset} from the sync pulse")
            self.next_apb = cycle + 2

        # Program only once a commit taken at the pulse has cleared
        self.next_apb = max(self.next_apb, self.pending_until + 2)

    def edge_pulses(self, start, after, length):
        """Sync pulses in the four cycles after each edge of the reset pin and a record in its last cycle"""
        falling = range(start, start + RESET_PIN_DELAY)
        rising = range(start + length, start + length + RESET_PIN_DELAY)
        for cycle in sorted(set(falling) | set(rising)):
            # Give each pulse a frame that no sync of the run uses, so that a pulse taken wrongly shows
            self.sync.append((cycle, (self.counter_at(cycle) + 0x4000 + 17 * (cycle - start)) & 0xFFFF))
        self.last_in_reset.append(after - 1)
        self.log(f"sync pulses in cycles {falling.start} to {falling.stop - 1} and "
                 f"{rising.start} to {rising.stop - 1}")

    def edge_accepts(self, after, sync_cycle, physics_start):
        """An accept in the last cycle in reset, which is ignored, and one in the first cycle after it"""
        if sync_cycle != after:
            raise SystemExit("gen: an accept in the first cycle after reset needs the sync in that cycle")
        self.l1a.append((after - 1, (physics_start + 7) & 0xFFFF))
        self.l1a.append((after, (physics_start + 5) & 0xFFFF))
        self.log(f"accepts in cycles {after - 1} (in reset) and {after}")

    def resync(self, item, reset_cycle, physics_start):
        """Sync to a frame number of the case's choice after a reset, optionally realigning soon after"""
        offset = self.block_sync_frame - item["sync_frame"]
        self.renumbered.append((reset_cycle, offset))
        self.log(f"frames from cycle {reset_cycle} on are numbered {offset} lower, sync to frame {item['sync_frame']}")

        # Realign relative to the new physics start, which a later directed item cannot reach. The commit
        # of the programming raised ALIGN_DELAY, so its PENDING lasts longer than commit() assumed.
        if "realign" in item:
            _, programmed = self.commits[-1]
            self.pending_until = max(self.pending_until, self.release_cycle(programmed + COMMIT_HOLD))
            realign = item["realign"]
            self.directed_realign(realign, physics_start + realign.get("frame_offset", 0))

    # Position, hodoscope, pair, multiplicity, calibration and histogram settings
    def unit_registers(self):
        """Shadow registers and tables that the case sets"""
        b = self.build
        c = self.case
        values = {}
        names = {"ctrl": "CTRL", "emin": "EMIN", "emax": "EMAX", "nmin": "NMIN", "sum_min": "SUM_MIN",
                 "sum_max": "SUM_MAX", "diff_max": "DIFF_MAX", "edist_f": "EDIST_F",
                 "edist_threshold": "EDIST_THRESHOLD", "coplanar_max": "COPLANAR_MAX", "window": "WINDOW"}
        columns, rows = self.geometry()
        for i, pair in enumerate(c.get("pairs", [])[:b.num_pairs]):
            base = regs.PAIR_BASE + regs.PAIR_STRIDE * i
            for key, value in pair.items():
                if isinstance(value, dict):
                    value = self.angle_difference(columns, rows, value["angle_difference"]) + value.get("plus", 0)
                values[base + getattr(regs, "PAIR_" + names[key])] = value
        plain = {
            "hodo": {"hit_threshold": regs.HODO_HIT_THRESHOLD, "tile_threshold": regs.HODO_TILE_THRESHOLD,
                     "persist": regs.HODO_PERSIST},
            "mult": {"ctrl": regs.MULT_CTRL, "emin": regs.MULT_EMIN, "emax": regs.MULT_EMAX,
                     "nmin": regs.MULT_NMIN, "window": regs.MULT_WINDOW},
            "calib": {"ctrl": regs.CALIB_CTRL, "led_threshold": regs.LED_THRESHOLD,
                      "cosmic_threshold": regs.COSMIC_THRESHOLD, "cosmic_window": regs.COSMIC_WINDOW,
                      "pulser_step": regs.PULSER_STEP},
            "hist": {"ctrl": regs.HIST_CTRL},
        }
        for group, fields in plain.items():
            for key, value in c.get(group, {}).items():
                if key in fields:
                    values[fields[key]] = value
        mult = c.get("mult", {})
        if any(k in mult for k in ("top_min", "bottom_min", "total_min")):
            values[regs.MULT_MIN] = (mult.get("top_min", 0) | mult.get("bottom_min", 0) << 8
                                     | mult.get("total_min", 0) << 16)
        tables = c.get("hodo_tables", {})
        if "random" in tables:
            rng = random.Random(tables["random"])
            for entry in range(2 * b.tiles):
                values[regs.HODO_MATCH + 4 * entry] = rng.randrange(1 << b.tiles)
            for entry in range(4 * b.tiles):
                if tables.get("wide"):
                    low = rng.randint(-b.half_cols - 1, 0)
                    high = rng.randint(0, b.half_cols + 1)
                else:
                    low = rng.randint(-b.half_cols - 1, b.half_cols)
                    high = rng.randint(low - 2, b.half_cols + 1)
                values[regs.HODO_RANGE + 4 * entry] = (low & 0x3F) | (high & 0x3F) << 8
        for entry, mask in c.get("hodo_match", {}).items():
            values[regs.HODO_MATCH + 4 * int(entry)] = mask
        for entry, (low, high) in c.get("hodo_range", {}).items():
            values[regs.HODO_RANGE + 4 * int(entry)] = (low & 0x3F) | (high & 0x3F) << 8
        if "geometry" in c:
            for col, value in enumerate(columns):
                values[regs.GEO_COL + 4 * col] = value & 0xFFFF
            for row, value in enumerate(rows):
                values[regs.GEO_ROW + 4 * row] = value & 0xFFFF
        return values

    def geometry(self):
        """Column and row positions that the case loads, the defaults otherwise"""
        b = self.build
        columns = position.default_columns(b)
        rows = position.default_rows(b)
        geometry = self.case.get("geometry", {})
        if "random" in geometry:
            rng = random.Random(geometry["random"])
            columns = sorted(rng.randrange(-32768, 32768) for _ in range(b.cols))
            bottom = sorted(rng.randrange(-32768, 0) for _ in range(b.half_rows))
            top = sorted(rng.randrange(1, 32768) for _ in range(b.half_rows))
            rows = bottom + top
        for col, value in geometry.get("cols", {}).items():
            columns[int(col)] = value
        for row, value in geometry.get("rows", {}).items():
            rows[int(row)] = value
        return columns, rows

    def angle_difference(self, columns, rows, crystals):
        """|AT - AB| of two single-crystal clusters given as (col, row, energy)"""
        angles = []
        for col, row, energy in crystals:
            angles.append(position.position(energy * columns[col], energy * rows[row], energy).angle)
        return abs(angles[0] - angles[1])

    def directed_unit(self, kind, item, frame):
        """Directed items of the hodoscope, pair, trigger and histogram tests"""
        b = self.build
        if kind == "tiles":
            for offset, half, layer, tile, energy in item["tiles"]:
                index = (2 * half + layer) * b.tiles + tile
                entry = b.num_xlinks * CH_PER_LINK + index
                self.tiles.setdefault(frame + offset, {})[index] = self.raw_for(entry, energy, True)
        elif kind == "aux":
            link = b.num_xlinks + item.get("link", 0)
            for offset, line, amplitude in item["aux"]:
                self.aux.setdefault(frame + offset, {}).setdefault(link, {})[line] = amplitude
        elif kind == "register_sweep":
            self.directed_register_sweep(frame)
        elif kind == "hodo_sweep":
            self.directed_hodo_sweep(item, frame)
        elif kind == "pair_showers":
            self.directed_pair_showers(item, frame)
        elif kind == "repeat_hits":
            for f in range(frame, frame + item["frames"]):
                self.deposit_exact(f, item["col"], item["row"], item["energy"])
        elif kind == "hist_read":
            # Read once the frames before this one have been evaluated
            self.next_apb = max(self.next_apb, self.release_cycle(frame) + 8)
            for crystal in range(b.num_xtals):
                self.read(regs.HIST_RATE + 4 * crystal)
            for bin_index in range(hist.bins(b)):
                self.read(regs.HIST_ENERGY + 4 * bin_index)
        else:
            return False
        return True

    def directed_register_sweep(self, frame):
        """All-ones writes and reads of the unit registers and table ends, and the addresses just past them"""
        b = self.build
        self.next_apb = max(self.next_apb, self.cycle_of(frame))
        addresses = [regs.HODO_HIT_THRESHOLD, regs.HODO_TILE_THRESHOLD, regs.HODO_PERSIST, regs.MULT_CTRL,
                     regs.MULT_EMIN, regs.MULT_EMAX, regs.MULT_NMIN, regs.MULT_WINDOW, regs.MULT_MIN,
                     regs.CALIB_CTRL, regs.LED_THRESHOLD, regs.COSMIC_THRESHOLD, regs.COSMIC_WINDOW,
                     regs.PULSER_STEP, regs.HIST_CTRL]
        for i in range(b.num_pairs + 1):
            addresses += [regs.PAIR_BASE + regs.PAIR_STRIDE * i + offset for offset in range(0, 0x30, 4)]
        for base, count in ((regs.GEO_COL, b.cols), (regs.GEO_ROW, b.rows), (regs.HODO_MATCH, 2 * b.tiles),
                            (regs.HODO_RANGE, 4 * b.tiles), (regs.SOURCE_COUNT, regs.NUM_SOURCES),
                            (regs.HIST_RATE, b.num_xtals), (regs.HIST_ENERGY, hist.bins(b))):
            addresses += [base, base + 4 * (count - 1), base + 4 * count]
        addresses += [0x1058, 0x1074, 0x1084, 0x102C]
        for address in addresses:
            self.read(address)
            self.write(address, 0xFFFFFFFF)
            self.read(address)

    def directed_hodo_sweep(self, item, frame):
        """Every layer-1 and layer-2 tile pair of each half, with one cluster of that half"""
        b = self.build
        spacing = item.get("spacing", 3)
        energy = item.get("energy", 100)
        f = frame
        for half in (0, 1):
            for a in range(b.tiles):
                for t in range(b.tiles):
                    for layer, tile in ((0, a), (1, t)):
                        index = (2 * half + layer) * b.tiles + tile
                        entry = b.num_xlinks * CH_PER_LINK + index
                        self.tiles.setdefault(f, {})[index] = self.raw_for(entry, energy, True)
                    col = (5 * a + 3 * t + half) % b.cols
                    row = self.rng.randrange(b.half_rows) + (b.half_rows if half else 0)
                    self.deposit_exact(f, col, row, item.get("cluster_energy", 500))
                    self.quiet.append((f, col, row, 10))
                    f += spacing
        for accept in range(frame, f, item.get("accept_every", 5)):
            self.directed_accepts.append(accept)

    def directed_pair_showers(self, item, frame):
        """Top and bottom showers 0 to 4 frames apart"""
        b = self.build
        lo, hi = item.get("energy", [150, 2500])
        dt_lo, dt_hi = item.get("dt", [0, 4])
        placed = 0
        for f in range(frame, frame + item["frames"]):
            if self.rng.random() >= item.get("rate", 0.5):
                continue
            dt = self.rng.randint(dt_lo, dt_hi)
            first_top = self.rng.random() < 0.5
            col = self.rng.randrange(b.cols)
            top_row = self.rng.randrange(b.half_rows, b.rows)
            bottom_row = self.rng.randrange(b.half_rows)
            other_col = min(max(b.cols - 1 - col + self.rng.randint(-2, 2), 0), b.cols - 1)
            showers = [(f, col, top_row if first_top else bottom_row),
                       (f + dt, other_col, bottom_row if first_top else top_row)]
            groups = []
            for sf, sc, sr in showers:
                energy = int(math.exp(self.rng.uniform(math.log(lo), math.log(hi))))
                groups.append((sf, self.shower(sf, sc, sr, energy)))
            if all(d and self.link_load(sf, d) and not self.in_quiet(sf, d) for sf, d in groups):
                for sf, deposits in groups:
                    for cc, rr, e in deposits:
                        self.deposit(sf, cc, rr, e)
                placed += 1
        self.log(f"{placed} shower pairs placed")

    def directed_ties(self, item, frame):
        """Single hits whose exact calibrated MeV lies halfway between two integers"""
        nsamples = self.case["nsamples"]
        for col, row, lower, _ in item["hits"]:
            crystal = self.build.crystal(col, row)
            gain, pedestal = self.cal[crystal]
            raw = self.tie_raws[crystal]
            energy = calibrate(raw, pedestal, gain, nsamples)
            self.energy.setdefault(frame, {})[crystal] = (energy, raw)
            self.quiet.append((frame, col, row, 10))
            self.log(f"tie at crystal {crystal}: raw {raw}, exactly {lower}.5 MeV")
        self.directed_accepts.append(frame)

    def deposit_exact(self, frame, col, row, energy):
        crystal = self.build.crystal(col, row)
        self.energy.setdefault(frame, {})[crystal] = (energy,)

    def stimulus(self):
        stim = Stimulus(self.cycles, self.case["seed"], self.case["backpressure"])
        stim.window_rule = self.case.get("window_rule", False)
        stim.accepts = self.accept_mode
        if self.accept_range is not None:
            stim.accept_first, stim.accept_last = self.accept_range
        stim.links = self.link_words
        stim.sync = self.sync + [(self.sync_cycle, self.sync_frame & 0xFFFF)]
        stim.sync.sort()
        stim.resets = self.resets
        stim.apb = self.apb
        stim.l1a = []
        for cycle, frame in sorted(self.l1a):
            # Move an accept that meets another to the next free cycle, one port takes one a cycle
            if stim.l1a and cycle <= stim.l1a[-1][0]:
                cycle = stim.l1a[-1][0] + 1
            stim.l1a.append((cycle, frame))
        self.renumber(stim)
        return stim

    def renumber(self, stim):
        """Give sync pulses, link records and accepts after each resync the block's own frame numbers"""
        if not self.renumbered:
            return

        def offset_at(cycle):
            return next((offset for start, offset in reversed(self.renumbered) if cycle >= start), 0)

        stim.sync = [(c, (f - offset_at(c)) & 0xFFFF) for c, f in stim.sync]
        stim.l1a = [(c, (f - offset_at(c)) & 0xFFFF) for c, f in stim.l1a]
        words = []
        for cycle, link, word in stim.links:
            offset = offset_at(cycle)
            if offset:
                frame, kind, last, channel, value = split_link_record(word)
                if kind == KIND_SYNC:
                    value = (value - offset) & 0xFFFF
                word = link_record(frame - offset, kind, last, channel, value)
            words.append((cycle, link, word))
        stim.links = words

    def generate(self):
        self.make_table()
        self.block_sync_frame = self.sync_frame
        start = self.program(self.sync_frame)
        self.physics = [(start, start + self.case["physics_frames"])]
        self.directed()
        self.random_showers()
        self.hodoscope()
        self.accepts()
        self.schedule_end()
        self.finish()
        self.front_ends()
        return self.stimulus()


def write_files(stim, folder):
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "params.txt"), "w") as handle:
        handle.write(f"CYCLES {stim.cycles}\nSEED {stim.seed}\nBACKPRESSURE {stim.backpressure}\n")
        if stim.window_rule:
            handle.write("WINDOW_RULE 1\n")
        if stim.accepts != "FILE":
            handle.write(f"ACCEPTS {stim.accepts}\n")
        if stim.accepts == "BUSY":
            handle.write(f"ACCEPT_FIRST {stim.accept_first}\nACCEPT_LAST {stim.accept_last}\n")
    with open(os.path.join(folder, "links.txt"), "w") as handle:
        for cycle, link, word in stim.links:
            handle.write(f"{cycle} {link} {word:08x}\n")
    with open(os.path.join(folder, "sync.txt"), "w") as handle:
        for cycle, frame in stim.sync:
            handle.write(f"{cycle} {frame}\n")
    with open(os.path.join(folder, "reset.txt"), "w") as handle:
        for cycle, length in stim.resets:
            handle.write(f"{cycle} {length}\n")
    with open(os.path.join(folder, "apb.txt"), "w") as handle:
        handle.write("\n".join(format_apb(stim.apb)) + "\n")
    with open(os.path.join(folder, "l1a.txt"), "w") as handle:
        for cycle, frame in stim.l1a:
            handle.write(f"{cycle} {frame}\n")


def slow_end_estimate(model, stim):
    """Last cycle of the model's slow bound over every event of a run that ended too early, or None.

    Events still queued at the end are chained at the slow rate from the last one placed, as the
    model places them. This is an estimate, and the model run on the longer stimulus decides."""
    factor = -(-SLOW_WORD_PERCENT // max(100 - stim.backpressure, 1))
    free = model.slow_free
    last = max([a.slow_end for a in model.events + model.queue if a.slow_end is not None], default=0)
    for accept in model.queue:
        if accept.slow_end is not None:
            continue
        if accept.fast_start is None or accept.words is None:
            return None
        start = max(free, accept.arrival, accept.fast_start) + SLOW_START
        free = start + factor * len(accept.words) + SLOW_START
        last = max(last, free)
    return last


def run_once(build, stim):
    """Model run with its log kept aside, as (model, log text, error)"""
    model = Model(BUILDS[build], stim, verbose=True)
    model.observed = None
    text = io.StringIO()
    try:
        with contextlib.redirect_stdout(text):
            model.run()
    except AmbiguousStimulus as error:
        return model, text.getvalue(), error
    return model, text.getvalue(), None


def same_files(stim, folder):
    """Stimulus read back from the folder against the one written, field by field"""
    back = read_stimulus(folder)
    fields = ["cycles", "seed", "backpressure", "window_rule", "accepts", "links", "sync", "resets", "l1a"]
    if stim.accepts == "BUSY":
        fields += ["accept_first", "accept_last"]
    wrong = [name for name in fields if getattr(back, name) != getattr(stim, name)]
    if format_apb(back.apb) != format_apb(stim.apb):
        wrong.append("apb")
    return wrong


def main():
    parser = argparse.ArgumentParser(description="Thame-CTP stimulus generator")
    parser.add_argument("--case", required=True)
    parser.add_argument("--build", required=True, choices=sorted(BUILDS))
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    with open(args.case) as handle:
        case = json.load(handle)
    build = BUILDS[args.build]
    if case.get("build", "small") != args.build:
        print(f"gen: note, {args.case} is written for the {case.get('build', 'small')} build")

    # Lengthen the run until every event has surely left. After the first short run, jump to the
    # length that the model's slow bound gives, so that a long backlog costs one more run, not one
    # run per step.
    extra_tail = 0
    while True:
        generator = Generator(case, build)
        generator.extra_tail = extra_tail
        stim = generator.generate()
        generator.log(f"{len(stim.links)} link records, {len(stim.apb)} APB transfers, "
                      f"{len(stim.l1a)} accepts, {stim.cycles} cycles")
        model, model_log, error = run_once(args.build, stim)
        if error is None:
            break
        if "may not be finished" not in str(error) or extra_tail >= TAIL_LIMIT:
            print(f"gen: the stimulus leaves an outcome open: {error}")
            return 1
        steps = 1
        last = slow_end_estimate(model, stim)
        if last is not None and last >= stim.cycles:
            steps = (last - stim.cycles) // TAIL_STEP + 1
        extra_tail = min(extra_tail + steps * TAIL_STEP, TAIL_LIMIT)
        generator.log(f"{error}, lengthening the run by {steps * TAIL_STEP} cycles")
    if not generator.check_link_expectations(model):
        return 1

    # A case of the full-load rule must lose at least one frame, or it checks nothing of the bound
    if stim.window_rule:
        lost = sum(1 for event in model.events if event.absent is not None)
        generator.log(f"{lost} of {len(model.events)} events have a frame that the full-load bound loses")
        if not lost:
            return 1

    # Write the stimulus and the expected files of the same model run
    stim.apb = model.apb_results
    write_files(stim, args.out)
    write_expected(model, args.out)
    with open(os.path.join(args.out, "model.log"), "w") as handle:
        handle.write(model_log)
        handle.write(f"model: wrote {len(model.trig_words)} trigger words, {len(model.events)} events and "
                     f"{len(model.final_counters)} counters to {args.out}\n")
    generator.log(f"wrote {args.out}")

    # Check that the files hold exactly the stimulus that the model ran
    wrong = same_files(stim, args.out)
    if wrong:
        print(f"gen: the files in {args.out} differ from the stimulus in {', '.join(wrong)}")
        return 1
    generator.log("stimulus files read back unchanged")
    return 0


if __name__ == "__main__":
    sys.exit(main())

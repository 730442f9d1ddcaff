#!/usr/bin/env python3
"""Thame-CTP transaction-level model"""

import argparse
import os
import sys
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from readout import HEADER_DELAY, RING_WRITE_DELAY  # noqa: E402
from build import (  # noqa: E402
    BUILDS, CH_PER_LINK, COMMIT_HOLD, COMMIT_LEAD, KIND_SYNC, EVAL_OFFSET, ID_VALUE, RESET_PIN_DELAY, TRIG_BITS,
    WORD_READY_FRAMES, AmbiguousStimulus, cluster_record, cluster_seed_from_record, header_word,
    mask_words, single_record, trailer_word, TYPE_CLUSTER)
from clusters import compact, find_seeds, single_decisions  # noqa: E402
from links import WRITE_DELAY, Link  # noqa: E402
import hodo  # noqa: E402
from hist import READ_WAITS, Histograms  # noqa: E402
from multcalib import MultCalib  # noqa: E402
from pair import PairCluster, evaluate_pairs  # noqa: E402
from position import cluster_position, float_position, position_records  # noqa: E402
import regs  # noqa: E402
from regs import Counters, RegisterMap, Settings  # noqa: E402

# Cycles a counter event may trail its cause inside the pipeline
PIPELINE_SLACK = 64

# Cycle after the release of frame F+4 from whose end the top clusters of F are in the histograms
HIST_TOP = 13

# Slowest service assumed for one event word under backpressure, in percent of a cycle
SLOW_WORD_PERCENT = 150
SLOW_START = 8

# Cycles by which the header may trail the fast estimate, and the margin of the full-load rule
HEADER_SLACK = 0
WINDOW_MARGIN = 4

# Cycles by which a row's rewrite must precede an event's start to lose the frame for certain, besides the
# mask words during which the next event may already start, and by which it may follow the last read and
# still reach it, because the reader checks the index ahead of its reads
ROW_LOSS_MARGIN = HEADER_DELAY
ROW_RISK_MARGIN = 16

# Commit fields that change the window of an event
READOUT_FIELDS = ("before", "after", "word_limit")


@dataclass
class Transfer:
    cycle: int
    write: bool
    address: int
    data: int
    expect: str = "-"
    error: int = 0
    strobe: int = 0xF


@dataclass
class Stimulus:
    cycles: int
    seed: int = 1
    backpressure: int = 0
    links: list = field(default_factory=list)
    sync: list = field(default_factory=list)
    resets: list = field(default_factory=list)
    apb: list = field(default_factory=list)
    l1a: list = field(default_factory=list)
    window_rule: bool = False
    accepts: str = "FILE"
    accept_first: int = None
    accept_last: int = None


@dataclass
class Commit:
    frame: int
    config: dict
    settings: Settings
    access: int
    done: int = None


@dataclass
class Accept:
    frame: int
    arrival: int
    number: int = None
    fast_start: int = None
    fast_end: int = None
    slow_start: int = None
    slow_end: int = None
    words: list = None
    lossy: bool = False
    lost: bool = False
    unavailable: bool = False
    keep: int = None
    absent: int = None


class Model:
    def __init__(self, build, stimulus, verbose=True):
        self.build = build
        self.stim = stimulus
        self.regmap = RegisterMap(build)
        self.verbose = verbose
        self.cal_data = {}
        self.trig_words = []
        self.events = []
        self.apb_results = []
        self.final_counters = None
        self.observed = None
        self.reset_state(0)

    def log(self, text):
        if self.verbose:
            print(f"model: {text}", flush=True)

    # Clear every state as a reset does
    def reset_state(self, cycle):
        b = self.build
        self.counters = Counters()
        self.counters.clear(cycle)
        self.synced = False
        self.sync_cycle = None
        self.sync_frame = 0
        self.mismatch = False
        self.counter = 0
        self.released_up_to = 0
        self.release_cycles = []
        self.flush_at = None
        self.released = {}
        self.energies = {}
        self.pending_records = {}
        self.links = [Link(i, i < b.num_xlinks, b.link_buffer) for i in range(b.num_links)]
        config = regs.reset_config(self.regmap)
        config["cal"] = {e: v & 0x7FFFFFFF for e, v in self.cal_data.items()}
        self.shadow = config
        self.reset_settings = Settings(b, regs.copy_config(config))
        self.commits = []
        self.pending = None
        self.refused = False
        self.commit_frame = 0
        self.trig_out_en = 0
        self.ctrl_changes = []
        self.irq_mask = 0
        self.irq_events = []
        self.irq_clears = [(bit, cycle) for bit in range(8)]
        self.snapshot_cycle = None
        self.snapshot_request = None
        self.prescale_count = [0] * TRIG_BITS
        self.last_candidate = None
        self.trig_schedule = {}
        self.ring_position = 0
        self.ring_frames = {}
        self.float_positions = {}
        self.written_order = []
        self.deferred_writes = {}
        self.queue = []
        self.drops = []
        self.event_number = 0
        self.fast_free = -1
        self.slow_free = -1
        self.last_fast_start = -1
        self.last_slow_start = -1
        self.reset_units()

    # Configuration in force for one frame
    def settings_for(self, frame, strict=False):
        chosen = self.reset_settings
        for commit in self.commits:
            if commit.frame < frame or (not strict and commit.frame == frame):
                chosen = commit.settings
        return chosen

    def active_settings(self):
        return self.commits[-1].settings if self.commits else self.reset_settings

    def readout_settings(self, cycle, frame, start=False):
        """Readout settings in force in a cycle, which switch at the block's write of frame C"""
        chosen = self.reset_settings
        for commit in self.commits:
            switch = self.switch_cycle(commit)

            # Take a commit whose frame is never written, such as one made before sync, by frame
            if switch is None:
                if commit.frame <= frame:
                    chosen = commit.settings
                continue
            switch += RING_WRITE_DELAY

            # Leave open an event that starts near a switch of its window, because the block decides up
            # to HEADER_DELAY cycles before its header
            changed = any(getattr(commit.settings, name) != getattr(chosen, name) for name in READOUT_FIELDS)
            if start and changed and cycle - 2 * HEADER_DELAY <= switch <= cycle + HEADER_DELAY:
                raise AmbiguousStimulus(f"an event that starts in cycle {cycle} may or may not take the "
                                        f"readout settings that switch in cycle {switch}")
            if switch <= cycle:
                chosen = commit.settings
        return chosen

    def frame_cycle(self, frame, phase=0):
        return self.sync_cycle + 2 * (frame - self.sync_frame) + phase

    def counter_at(self, cycle):
        return self.sync_frame + (cycle - self.sync_cycle) // 2

    def release_of_at_least(self, frame):
        """Cycle of the first release of the frame or a later one, or None"""
        for released, cycle in self.release_cycles:
            if released >= frame:
                return cycle
        return None

    def irq(self, bit, first, last=None):
        self.irq_events.append((bit, first, first if last is None else last))

    # Run every cycle
    def run(self):
        stim = self.stim
        links_by_cycle = {}
        for cycle, link, word in stim.links:
            links_by_cycle.setdefault(cycle, []).append((link, word))
        self.links_by_cycle = links_by_cycle
        sync_by_cycle = {cycle: frame for cycle, frame in stim.sync}
        l1a_by_cycle = {}
        for cycle, frame in stim.l1a:
            l1a_by_cycle.setdefault(cycle, []).append(frame)

        # The block follows the pin RESET_PIN_DELAY cycles late, the initial reset included
        reset_end = RESET_PIN_DELAY
        reset_cycles = set(range(RESET_PIN_DELAY))
        reset_starts = {}
        for start, length in stim.resets:
            reset_starts[start + RESET_PIN_DELAY] = length
            reset_cycles.update(range(start + RESET_PIN_DELAY, start + RESET_PIN_DELAY + length))
        transfers = list(stim.apb)
        setup_at = {}
        for transfer in transfers:
            setup = transfer.cycle
            waits = READ_WAITS if not transfer.write and self.regmap.kind(transfer.address) == "hist" else 0
            if any(c in reset_cycles for c in range(setup, setup + waits + 2)):
                # Held with PREADY low, then run as if set up in the first cycle after reset
                while setup not in reset_cycles:
                    setup += 1
                while setup in reset_cycles:
                    setup += 1
            if setup in setup_at:
                raise AmbiguousStimulus(f"two APB transfers set up in cycle {setup}")
            setup_at[setup] = transfer
        final = Transfer(stim.cycles, True, regs.MON_CTRL, 1)
        transfers.append(final)
        setup_at[final.cycle] = final
        self.final_snapshot = None
        end = stim.cycles + 16 + 3 * len(self.regmap.counters)
        self.log(f"running {end} cycles")

        for cycle in range(end):
            if cycle in reset_starts:
                self.check_reset(cycle)
                self.reset_state(cycle)
                reset_end = cycle + reset_starts[cycle]
            if cycle in reset_cycles:
                continue
            if cycle % 500 == 0:
                self.log(f"cycle {cycle}, released {len(self.released)} frames")

            # Time base
            if self.synced:
                offset = cycle - self.sync_cycle
                self.counter = self.sync_frame + offset // 2
                phase = offset % 2
            else:
                phase = None
            if self.pending is not None and self.pending.done is not None:
                self.pending = None

            # Register reads see the state at the start of the setup and access cycles
            transfer = setup_at.get(cycle)
            if transfer is not None and not transfer.write:
                transfer.setup_value = self.read_value(transfer.address, cycle)
            access = setup_at.get(cycle - 1)
            if access is not None and not access.write:
                self.finish_read(access, cycle)

            # Snapshot and clear at phase 0
            if phase == 0 and self.snapshot_request is not None:
                snapshot, clear = self.snapshot_request
                if snapshot:
                    self.snapshot_cycle = cycle
                    if self.final_snapshot == "requested":
                        self.final_snapshot = cycle
                if clear:
                    self.counters.clear(cycle)
                    self.histograms.clear(cycle)
                self.snapshot_request = None

            # Sync pulse
            if cycle in sync_by_cycle:
                self.take_sync(cycle, sync_by_cycle[cycle], phase)
                if self.synced and phase is None:
                    self.counter = self.sync_frame
                    phase = 0

            # Release
            self.release_cycle = False
            if phase == 0:
                self.release(cycle)

            # Check the records whose buffer write falls in this cycle, so the release pointer is known
            arrival = cycle - WRITE_DELAY
            if arrival >= reset_end:
                for link, word in links_by_cycle.get(arrival, ()):
                    self.links[link].arrive(self, arrival, word)
            if self.flush_at is not None and self.flush_at[0] == cycle:
                _, commit_frame, release_cycle = self.flush_at
                for link in self.links:
                    link.flush(self, cycle, commit_frame, release_cycle)
                self.flush_at = None

            # Trigger word port
            self.send_words(cycle)

            # L1 accepts and readout
            for frame in l1a_by_cycle.get(cycle, ()):
                self.accept(cycle, frame)
            self.serve(cycle)

            # APB writes at the end of the access phase
            if access is not None and access.write:
                self.write(access, cycle)

        if self.final_snapshot is None or self.final_snapshot == "requested":
            raise AmbiguousStimulus("the final snapshot was never taken")
        self.check_events_done(stim.cycles)
        self.final_counters = {}
        for address in self.regmap.counters:
            value, certain = self.counters.value(address, self.final_snapshot)
            if not certain:
                raise AmbiguousStimulus(
                    f"counter {address:04x} may still change near the final snapshot in cycle "
                    f"{self.final_snapshot}")
            self.final_counters[address] = value
        self.apb_results = transfers[:-1]
        self.log(f"{len(self.trig_words)} trigger words, {len(self.events)} events")

    # Sync pulse
    def take_sync(self, cycle, frame, phase):
        if not self.synced:
            self.synced = True
            self.sync_cycle = cycle
            self.sync_frame = frame
            self.counter = frame
            self.released_up_to = frame
            self.log(f"sync to frame {frame} in cycle {cycle}")
            return
        if phase != 0 or (frame & 0xFFFF) != (self.counter & 0xFFFF):
            self.mismatch = True
            self.counters.add(regs.SYNC_MISMATCH, cycle, cycle + 2)
            self.irq(regs.IRQ_SYNC_MISMATCH, cycle, cycle + 2)

    # Release frames due in this phase 0
    def release(self, cycle):
        self.write_deferred(cycle)
        frame = self.released_up_to
        delay = self.settings_for(frame, strict=True).align_delay
        target = self.counter - delay
        if target < frame:
            return
        for skipped in range(frame, target):
            for link in self.links:
                link.skip(skipped)
            for commit in self.commits:
                if commit.frame == skipped and self.realigns(commit):
                    raise AmbiguousStimulus(f"the realignment frame {skipped} is never released")
        self.release_cycle = True
        self.released_up_to = target + 1
        self.release_cycles.append((target, cycle))

        # A frame whose F + 4 is passed over still has a word, without clusters
        for candidate in range(frame - EVAL_OFFSET, target - EVAL_OFFSET):
            if candidate in self.released:
                self.evaluate(cycle, candidate, passed_over=True)
        self.release_frame(cycle, target)

        # Realign the links around the release of C when ALIGN_DELAY changes
        for commit in self.commits:
            if commit.frame == target and self.realigns(commit):
                self.flush_at = (cycle + 1, target, cycle)

    def realigns(self, commit):
        return commit.settings.align_delay != self.settings_for(commit.frame, strict=True).align_delay

    def release_frame(self, cycle, frame):
        b = self.build
        settings = self.settings_for(frame)
        energy = np.zeros(b.num_xtals, dtype=np.int64)
        flag = 0
        tiles = {}
        lines = {}
        for link in self.links:
            mark, hits, aux = link.release(self, cycle, frame)
            flag |= mark
            if not link.crystal:
                self.take_hodoscope(link, hits, aux, tiles, lines)
                continue
            for channel, value in hits.items():
                energy[CH_PER_LINK * link.index + channel] = value
        self.energies[frame] = energy
        self.released[frame] = (cycle, flag)
        self.release_units(frame, settings, tiles, lines)
        self.counters.add(regs.RELEASED_COUNT, cycle)
        if flag:
            self.counters.add(regs.ALIGN_ERROR_COUNT, cycle, cycle + 4)
            self.irq(regs.IRQ_ALIGN_ERROR, cycle, cycle + 4)
        self.energies.pop(frame - 2 * EVAL_OFFSET - 4, None)

        # Close a commit
        if self.pending is not None and self.pending.done is None and frame >= self.pending.frame + COMMIT_HOLD:
            self.pending.done = cycle
            self.irq(regs.IRQ_COMMIT_DONE, cycle)

        # Evaluate the candidate four frames back
        candidate = frame - EVAL_OFFSET
        if candidate in self.released:
            self.evaluate(cycle, candidate)

        # Write the records of the frame 30 back
        self.write_when_formed(cycle, frame - WORD_READY_FRAMES)

    # Clusters, singles and the trigger word of one frame
    def evaluate(self, cycle, frame, passed_over=False):
        b = self.build
        settings = self.settings_for(frame)
        window = min(settings.hit_window, 4)
        align_error = 0
        for f in range(frame - window, frame + window + 1):
            if f in self.released and self.released[f][1]:
                align_error = 1
        seeds = find_seeds(b, self.energies, frame, window, settings.seed_threshold)
        if passed_over:
            seeds = []
        halves, excess = compact(b, seeds, frame, align_error)
        slack = (cycle, cycle + PIPELINE_SLACK)
        for top, address in ((0, regs.OVERFLOW_BOTTOM), (1, regs.OVERFLOW_TOP)):
            if excess[top]:
                self.counters.add(address, *slack, count=excess[top])
                self.counters.add(regs.OVERFLOW_FRAMES, *slack)
                self.irq(regs.IRQ_OVERFLOW, *slack)

        # Positions, hodoscope flags and cluster records
        flags = self.cluster_units(frame, settings, window, halves)
        self.histograms.add(settings.hist, halves[1], cycle + HIST_TOP)
        self.histograms.add(settings.hist, halves[0], cycle + HIST_TOP + 1)
        records = self.cluster_records(frame, halves)

        # Singles
        sources = [0] * 17
        for i, config in enumerate(settings.singles):
            for top in (1, 0):
                if not config["ctrl"] & 1:
                    continue
                for slot, cluster in enumerate(halves[top]):
                    bits, passed = self.single_with_hodo(config, cluster, flags[top][slot])
                    if passed:
                        sources[i if top else 4 + i] = 1
                        records.append(single_record(i, top, bits, slot, frame, cluster.align_error))
                        break

        # Pairs, multiplicity and calibration, without sources 12 to 16 when the clusters are never evaluated
        records += self.evaluate_units(frame, settings, halves, sources)
        if passed_over:
            sources[12:] = [0] * (len(sources) - 12)
        self.pending_records[frame] = [] if passed_over else records

        # Clear prescalers at every commit frame
        for commit in self.commits:
            if (self.last_candidate is None or commit.frame > self.last_candidate) and commit.frame <= frame:
                self.prescale_count = [0] * TRIG_BITS
        self.last_candidate = frame

        # Trigger word with prescale
        word = 0
        delay = self.word_delay(frame)
        ready = self.frame_cycle(frame + delay + WORD_READY_FRAMES, 1)
        for source, value in enumerate(sources):
            if value:
                self.counters.add(regs.SOURCE_COUNT + 4 * source, cycle, ready)
        for bit in range(TRIG_BITS):
            source = settings.trig_map[bit]
            if source > 16 or not sources[source]:
                continue
            self.counters.add(regs.TRIG_RAW_COUNT + 4 * bit, cycle, ready)
            factor = settings.prescale[bit]
            if factor == 0:
                continue
            self.prescale_count[bit] += 1
            if self.prescale_count[bit] >= factor:
                self.prescale_count[bit] = 0
                word |= 1 << bit
                self.counters.add(regs.TRIG_OUT_COUNT + 4 * bit, cycle, ready)
        latency = settings.latency
        if latency >= delay + WORD_READY_FRAMES + 1:
            leave, late = self.frame_cycle(frame + latency, 0), 0
        else:
            leave, late = self.frame_cycle(frame + delay + WORD_READY_FRAMES + 1, 1), 1
        if leave <= cycle:
            raise AssertionError(f"the word of frame {frame} falls due in cycle {leave}, before it is formed")
        self.trig_schedule.setdefault(leave, []).append((frame, word, late))

    def word_delay(self, frame):
        """ALIGN_DELAY that times the word of a frame

        This is the value under which frame F + 30 is released, except that a lowered value leaves the words
        of the frames released before the change on the old schedule.
        """
        released = self.settings_for(frame, strict=True).align_delay
        forming = self.settings_for(frame + WORD_READY_FRAMES, strict=True).align_delay
        return max(released, forming)

    # Position, hodoscope, pair, multiplicity and calibration units
    def reset_units(self):
        self.tile_hits = {}
        self.aux_lines = {}
        self.layers = {}
        self.pair_clusters = {}
        self.positions = {}
        self.multcalib = MultCalib()
        self.histograms = Histograms(self.build)

    def take_hodoscope(self, link, hits, aux, tiles, lines):
        b = self.build
        first = (link.index - b.num_xlinks) * CH_PER_LINK
        for channel, value in hits.items():
            if first + channel < b.num_tiles:
                tiles[first + channel] = value
        for line, value in aux.items():
            lines[line] = max(lines.get(line, 0), value)

    def release_units(self, frame, settings, tiles, lines):
        self.tile_hits[frame] = hodo.frame_hits(self.build, tiles, settings.hodo)
        self.aux_lines[frame] = lines
        commit_frames = [c.frame for c in self.commits]
        self.multcalib.release(frame, lines, settings.calib, commit_frames)

        # Forget frames that no persistency, pair window or evaluation reaches
        oldest = frame - 2 * EVAL_OFFSET - 16
        for table in (self.tile_hits, self.aux_lines, self.layers, self.positions):
            for old in [f for f in table if f < oldest]:
                del table[old]
        for key in [k for k in self.pair_clusters if k[0] < oldest]:
            del self.pair_clusters[key]
        self.multcalib.forget_before(frame - 300)

    def cluster_units(self, frame, settings, window, halves):
        """Positions and hodoscope flags of every cluster, by half and slot"""
        b = self.build
        tiles = hodo.persistent(self.tile_hits, frame, settings.hodo["persist"])
        flags = {}
        positions = {}
        for top in (1, 0):
            flags[top] = []
            positions[top] = []
            pair_side = []
            for slot, cluster in enumerate(halves[top]):
                pos = cluster_position(b, settings, self.energies, frame, window, cluster)
                positions[top].append(pos)
                x = b.x_of(b.position(cluster.crystal)[0])
                flags[top].append(hodo.cluster_flags(b, tiles, top, x, settings.hodo_match,
                                                     settings.hodo_range))
                pair_side.append(PairCluster(frame, slot, cluster.energy, cluster.hits, pos.sx, pos.sy,
                                             pos.angle, cluster.align_error))
            self.pair_clusters[(frame, top)] = pair_side
        self.positions[frame] = positions
        self.layers[frame] = {h: hodo.layers_both_hit(b, tiles, h) for h in (0, 1)}
        return flags

    def cluster_records(self, frame, halves):
        """Cluster records in compact order, each followed by its position and polar records"""
        words = []
        exact = self.float_positions.setdefault(frame, {})
        for top in (1, 0):
            for cluster, pos in zip(halves[top], self.positions[frame][top]):
                word = cluster_record(self.build, cluster)
                words.append(word)
                words.extend(position_records(pos))
                exact[word] = float_position(pos.sx, pos.sy, cluster.energy)
        return words

    def single_with_hodo(self, config, cluster, flags):
        plain = dict(config)
        plain["ctrl"] = config["ctrl"] & 0x07
        bits, passed = single_decisions(self.build, plain, cluster)
        return hodo.single_with_hodo(bits, passed, config["ctrl"], flags)

    def evaluate_units(self, frame, settings, halves, sources):
        words = []
        for i, config in enumerate(settings.pairs):
            fired, word = evaluate_pairs(config, i, self.pair_clusters, frame)
            if fired:
                sources[8 + i] = 1
                words.append(word)
        error = self.released[frame][1]
        lines = self.aux_lines.get(frame, {})
        layers = self.layers[frame]
        unit_sources, mult_word, calib_word = self.multcalib.evaluate(
            frame, halves, lines, layers, settings.calib, error)
        for k, value in enumerate(unit_sources):
            sources[12 + k] = int(value)
        words += [w for w in (mult_word, calib_word) if w is not None]
        return words

    # Trigger word port
    def send_words(self, cycle):
        words = [w for w in self.trig_schedule.pop(cycle, []) if w[2] or not self.superseded(w[0], cycle)]
        if not words or not self.trig_out_en:
            return
        if len(words) > 1:
            raise AmbiguousStimulus(f"two trigger words are due in cycle {cycle}")
        frame, word, late = words[0]
        self.trig_words.append((cycle, frame & 0xFFFF, word, late))
        self.counters.add(regs.TRIG_SENT_COUNT, cycle)
        if late:
            self.counters.add(regs.TRIG_LATE_COUNT, cycle)
            self.irq(regs.IRQ_LATE_WORD, cycle)

    # Lowered latency drops old words due at or after C + LATENCY
    def superseded(self, frame, cycle):
        due = self.sync_frame + (cycle - self.sync_cycle) // 2
        for commit in self.commits:
            if commit.frame > frame and due >= commit.frame + commit.settings.latency:
                return True
        return False

    # Record ring and frame index
    def write_ring(self, cycle, frame):
        if frame < self.sync_frame:
            self.ring_frames[frame] = (self.ring_position, [], cycle, False)
            self.written_order.append(frame)
            return
        if frame not in self.released:
            return
        words = self.pending_records.pop(frame, [])
        if len(words) > self.build.row_words:
            raise AssertionError(f"frame {frame} has {len(words)} records, more than one row holds")
        self.ring_frames[frame] = (self.ring_position, words, cycle, True)
        self.written_order.append(frame)
        self.ring_position += len(words)

    def write_when_formed(self, cycle, frame):
        """Write a frame with its trigger word, which a lowered ALIGN_DELAY leaves at T_F + 60 when it
        releases F + 30 earlier"""
        released = self.released.get(frame)
        formed = cycle if released is None else released[0] + 2 * WORD_READY_FRAMES
        if formed > cycle:
            self.deferred_writes.setdefault(formed, []).append(frame)
            return
        self.write_ring(cycle, frame)

    def write_deferred(self, cycle):
        for frame in self.deferred_writes.pop(cycle, ()):
            self.write_ring(cycle, frame)

    def row_writes(self, frame):
        """Write cycles of the later frames of the row of a frame, as (frame, cycle, valid)"""
        index = self.build.index_frames
        latest = self.written_order[-1] if self.written_order else frame
        writes = []
        for later in range(frame + index, latest + 1, index):
            entry = self.ring_frames.get(later)
            if entry is not None:
                writes.append((later, entry[2], entry[3]))
        return writes

    def row_lost(self, frame, cycle):
        """True when a later frame of the row was written early enough that no read of the event
        starting in the cycle can find the frame in the index"""
        margin = RING_WRITE_DELAY + ROW_LOSS_MARGIN + self.build.mask_words
        return any(valid and written + margin < cycle for _, written, valid in self.row_writes(frame))

    def row_at_risk(self, frame, end):
        """True when a later frame of the row may be written before the last read of an event that ends in end"""
        limit = end + ROW_RISK_MARGIN - RING_WRITE_DELAY
        if any(written <= limit for _, written, _ in self.row_writes(frame)):
            return True
        if any(due <= limit and any((f - frame) % self.build.index_frames == 0 and f > frame for f in frames)
               for due, frames in self.deferred_writes.items()):
            return True

        # Bound the frames whose F + 30 is still to be released by the lowest ALIGN_DELAY in force or
        # committed, leaving out those that were passed over themselves
        index = self.build.index_frames
        delay = min(self.settings_for(self.released_up_to, strict=True).align_delay,
                    self.active_settings().align_delay)
        highest = self.counter_at(limit) - delay - WORD_READY_FRAMES
        first = max(frame + index, self.released_up_to - WORD_READY_FRAMES)
        first += (frame - first) % index
        return any(later >= self.released_up_to or later in self.released
                   for later in range(first, highest + 1, index))

    # L1 accept queue
    def accept(self, cycle, frame16):
        if not self.synced:
            raise AmbiguousStimulus(f"L1 accept in cycle {cycle} before sync")
        frame = self.counter + ((frame16 - self.counter + 0x8000) & 0xFFFF) - 0x8000
        depth = self.build.l1a_depth
        fast = sum(1 for a in self.queue if a.fast_start is None or a.fast_start >= cycle)
        slow = sum(1 for a in self.queue if a.slow_end is None or a.slow_end >= cycle)
        if (fast >= depth) != (slow >= depth):
            raise AmbiguousStimulus(f"L1 accept in cycle {cycle} may or may not find the queue full")
        if fast >= depth:
            self.drops.append(cycle)
            self.counters.add(regs.L1A_DROP_COUNT, cycle, cycle + 2)
            self.irq(regs.IRQ_L1A_DROPPED, cycle, cycle + 2)
            return
        self.queue.append(Accept(frame, cycle))

    def serve(self, cycle):
        fast = next((a for a in self.queue if a.fast_start is None), None)
        seen = self.observed_timing(self.event_number if fast is None or fast.number is None else fast.number)
        if (fast is not None and self.event_ready(fast, cycle) and cycle > max(self.fast_free, fast.arrival)
                and (seen is None or cycle >= seen[0])):
            if fast.words is None:
                self.build_event(fast, cycle)
            fast.fast_start = cycle
            fast.fast_end = cycle + len(fast.words) - 1 if seen is None else seen[1]
            self.fast_free = fast.fast_end
        slow = next((a for a in self.queue if a.slow_start is None), None)
        seen = None if slow is None else self.observed_timing(slow.number)
        if seen is not None and slow.fast_start is not None:
            slow.slow_start = slow.fast_start
            slow.slow_end = seen[1]
            self.slow_free = slow.slow_end
            self.finish_event(slow)
        elif (slow is not None and slow.fast_start is not None
                and cycle >= max(self.slow_free, slow.arrival, slow.fast_start) + SLOW_START):
            factor = -(-SLOW_WORD_PERCENT // max(100 - self.stim.backpressure, 1))
            slow.slow_start = cycle
            slow.slow_end = cycle + factor * len(slow.words) + SLOW_START
            self.slow_free = slow.slow_end
            self.finish_event(slow)
        self.queue = [a for a in self.queue if a.slow_end is None or a.slow_end >= cycle]

    def observed_timing(self, number):
        """(header, trailer) cycles of an event seen in a run, which replace the model's own bounds"""
        if self.observed is None or number is None or number >= len(self.observed):
            return None
        return self.observed[number]

    # Served once the writer has written F + AFTER or a later frame, which a lowered ALIGN_DELAY can skip
    def event_ready(self, accept, cycle):
        last = accept.frame + self.readout_settings(cycle, accept.frame).after
        for frame in reversed(self.written_order):
            if frame < last:
                break
            if self.ring_frames[frame][2] < cycle:
                return True
        return False

    def build_event(self, accept, cycle):
        b = self.build
        frame = accept.frame
        settings = self.readout_settings(cycle, frame, start=True)
        records = []
        exact = {}
        for f in range(frame - settings.before, frame + settings.after + 1):
            entry = self.ring_frames.get(f)

            # Leave out every frame never written, the frames before the sync among them, and every
            # row lost before the read
            if entry is None or not entry[3] or self.row_lost(f, cycle):
                accept.lost = True
                accept.unavailable = True
                continue
            records.extend(entry[1])
            exact.update(self.float_positions.get(f, {}))
        truncated = len(records) > settings.word_limit
        records = records[:settings.word_limit]
        seeds = [cluster_seed_from_record(b, w) for w in records if w >> 55 == TYPE_CLUSTER]
        accept.float_positions = [(w, exact[w]) for w in records if w >> 55 == TYPE_CLUSTER]
        masks = mask_words(b, seeds)
        accept.number = self.event_number
        self.event_number += 1
        accept.settings = settings
        accept.truncated = truncated
        count = len(records) + len(masks) + 2
        accept.body = records + masks
        accept.words = [None] * count

    def finish_event(self, accept):
        previous_fast = self.last_fast_start
        previous_slow = self.last_slow_start
        fast_flag = any(previous_fast < d < accept.fast_start for d in self.drops)
        slow_flag = any(previous_slow < d < accept.slow_start for d in self.drops)
        if any(accept.fast_start <= d <= accept.slow_start for d in self.drops):
            raise AmbiguousStimulus(
                f"an accept dropped in cycle {accept.fast_start} to {accept.slow_start} may or may not "
                f"flag event {accept.number}")
        self.last_fast_start = accept.fast_start
        self.last_slow_start = accept.slow_start
        dropped = 1 if (fast_flag or slow_flag) else 0
        if self.stim.window_rule and self.stim.backpressure == 0:
            self.window_rule(accept)
        s = accept.settings
        count = len(accept.words)
        accept.words = ([header_word(dropped, accept.number, accept.frame, s.before, s.after)]
                        + accept.body
                        + [trailer_word(int(accept.truncated), int(accept.lost), dropped, accept.frame, count)])
        window = (accept.fast_start, accept.slow_end)
        self.counters.add(regs.EVENT_COUNT, *window)
        if accept.truncated or accept.lost:
            self.counters.add(regs.TRUNC_COUNT, *window)
            self.irq(regs.IRQ_TRUNCATED, *window)
        self.check_overwrite(accept)
        self.events.append(accept)

    def check_overwrite(self, accept):
        """Mark an event lossy when the writer may reach its words before it is read"""
        b = self.build
        # Bound the words written while the event is read from its slow start
        frames_per_event = accept.slow_end - accept.slow_start
        first = accept.frame - accept.settings.before
        if first in self.ring_frames:
            position = self.ring_frames[first][0]
            reach = self.ring_position + (8 + 2 * b.num_singles) * (frames_per_event // 2 + 2)
            if reach - position >= b.ring_words:
                accept.lossy = True

        # Judge each window frame that the event could still find by the later frames of its row
        window = range(first, accept.frame + accept.settings.after + 1)
        if any(f in self.ring_frames and not self.row_lost(f, accept.fast_start)
               and self.row_at_risk(f, accept.slow_end) for f in window):
            accept.lossy = True

    def window_rule(self, accept, header=None, full_load_header=None):
        """Records that must arrive and the first that must be lost, by the bound of "Full load"

        Frame f is rewritten when a later frame of its row is written, which is taken as 2 * INDEX_FRAMES
        cycles after f until the model has run that write. Its last record leaves in the header cycle plus
        the records up to it, so frames are kept while that stays ahead of the rewrite and the first frame
        behind it by more than the margin is lost. Prediction stops at a frame near the bound, because the
        reader then skips words. A header cycle seen in a run replaces the model's own estimate. When every
        window frame holds a full frame, the header seen in a run is judged by the bound of "Full load"
        itself, which counts from the header and allows HEADER_DELAY cycles before the rewrite.
        """
        s = accept.settings
        read = 0
        keep = 0
        accept.absent = None
        late_header = accept.fast_start + HEADER_SLACK if header is None else header
        early_header = accept.fast_start if header is None else header
        window = range(accept.frame - s.before, accept.frame + s.after + 1)
        if full_load_header is not None and all(
                f in self.ring_frames and self.ring_frames[f][3]
                and len(self.ring_frames[f][1]) == self.build.full_frame_words for f in window):
            late_header = full_load_header - HEADER_DELAY - WINDOW_MARGIN
            early_header = full_load_header - HEADER_DELAY
        for f in window:
            entry = self.ring_frames.get(f)
            if entry is None or not entry[3] or self.row_lost(f, accept.fast_start):
                break
            count = len(entry[1])
            if count == 0:
                continue
            read += count
            later = self.row_writes(f)
            rewrite = later[0][1] if later else entry[2] + 2 * self.build.index_frames
            if late_header + read + WINDOW_MARGIN <= rewrite:
                keep += count
                continue
            if early_header + read > rewrite + WINDOW_MARGIN:
                accept.absent = keep + count - 1
                accept.lossy = True
                accept.lost = True
                self.log(f"event {accept.number} of frame {accept.frame}: frame {f} is lost, "
                         f"its last record leaves {accept.fast_start + read - rewrite} cycles after the rewrite")
            break
        else:
            # Require the whole event when the header seen keeps every frame clear of its rewrite
            if header is not None and not accept.unavailable:
                accept.lossy = False
        accept.keep = min(keep, s.word_limit)

    def ready_cycle(self, accept):
        """First cycle in which the event may start, once F + AFTER or a later frame is written"""
        last = accept.frame + accept.settings.after
        written = [self.ring_frames[f][2] for f in self.written_order if f >= last]
        return min(written) + 1 if written else None

    def switch_cycle(self, commit):
        """Cycle in which the readout switches to a commit, at the write of its frame"""
        entry = self.ring_frames.get(commit.frame)
        return None if entry is None else entry[2]

    def check_events_done(self, cycles):
        for accept in self.queue + self.events:
            if accept.slow_end is None or accept.slow_end >= cycles:
                raise AmbiguousStimulus(
                    f"the event for the accept in cycle {accept.arrival} may not be finished by "
                    f"cycle {cycles}")

    def check_reset(self, cycle):
        for accept in self.queue:
            started = accept.fast_start is not None
            if started and (accept.slow_end is None or accept.slow_end >= cycle):
                raise AmbiguousStimulus(f"an event may still be in progress at the reset in cycle {cycle}")
            if not started:
                raise AmbiguousStimulus(f"an accept is still queued at the reset in cycle {cycle}")

    # Register reads
    def read_value(self, address, cycle):
        """Value seen in the cycle, or None when it is not exactly known"""
        kind = self.regmap.kind(address)
        b = self.build
        if kind is None:
            return None
        if address == regs.ID:
            return ID_VALUE
        if address == regs.BUILD_REG:
            return b.build_register
        if address == regs.CTRL:
            return self.trig_out_en
        if address in (regs.COMMIT, regs.MON_CTRL):
            return 0
        if address == regs.COMMIT_STATUS:
            pending = int(self.is_pending(cycle))
            return pending | int(self.refused) << 1 | (self.commit_frame & 0xFFFF) << 16
        if address == regs.FRAME:
            # Leave the counter unchecked before sync, where the specification gives no value
            if not self.synced:
                return None
            return (self.counter & 0xFFFF) | (self.released_up_to & 0xFFFF) << 16
        if address == regs.SYNC_STATUS:
            return int(self.synced) | int(self.mismatch) << 1 | (self.sync_frame & 0xFFFF) << 16
        if address == regs.IRQ_STATUS:
            return self.irq_status(cycle)
        if address == regs.IRQ_MASK:
            return self.irq_mask
        if regs.LINK_LOCKED <= address < regs.LINK_LOCKED + 4 * self.regmap.locked_words:
            word = (address - regs.LINK_LOCKED) // 4
            value = 0
            for link in self.links[32 * word:32 * word + 32]:
                if any(cycle - 12 <= c <= cycle + 2 for c in link.lock_changes):
                    return None
                if self.lock_may_change(link.index, cycle):
                    return None
                value |= int(link.locked) << (link.index - 32 * word)
            return value
        if kind == "shadow":
            return self.shadow["regs"][address]
        if kind == "table":
            entry = (address - regs.CAL_TABLE) // 4
            return self.shadow["cal"].get(entry)
        if kind == "hist":
            return self.histograms.value(address, cycle)
        if kind == "counter":
            if self.snapshot_cycle is None:
                return 0
            value, certain = self.counters.value(address, self.snapshot_cycle)
            return value if certain else None
        return None

    def lock_may_change(self, link, cycle):
        """True when a sync record not yet checked may lock the link around the cycle"""
        for arrival in range(cycle - 12, cycle + 1):
            for index, word in self.links_by_cycle.get(arrival, ()):
                if index == link and word >> 21 & 7 == KIND_SYNC and not self.links[link].locked:
                    return True
        return False

    def irq_status(self, cycle):
        value = 0
        for bit in range(8):
            clear = max((c for b, c in self.irq_clears if b == bit and c < cycle), default=0)
            certain_set = False
            maybe_set = False
            for b, first, last in self.irq_events:
                if b != bit:
                    continue
                if first >= clear and last < cycle:
                    certain_set = True
                elif last >= clear and first < cycle:
                    maybe_set = True
            if certain_set:
                value |= 1 << bit
            elif maybe_set:
                return None
        return value

    def finish_read(self, transfer, access):
        address = transfer.address
        kind = self.regmap.kind(address)
        if kind is None:
            transfer.error = 1
            transfer.expect = "-"
            return
        transfer.error = 0
        value = self.read_value(address, access)

        # Take the time base as it was in the setup cycle, so reads at the sync pulse are checked
        if address in (regs.FRAME, regs.SYNC_STATUS) and transfer.setup_value is not None:
            value = transfer.setup_value
        if value is None or value != transfer.setup_value:
            transfer.expect = "-"
        else:
            transfer.expect = f"{value:08x}"

    # Register writes at the end of the access phase
    def write(self, transfer, cycle):
        address = transfer.address
        kind = self.regmap.kind(address)
        data = transfer.data
        pending = self.is_pending(cycle)
        transfer.expect = "-"
        error = (kind in (None, "ro", "counter", "hist") or transfer.strobe != 0xF
                 or (kind in ("shadow", "table") and pending)
                 or (address == regs.COMMIT and data & 1 and pending))
        transfer.error = int(error)
        if error:
            return
        if kind == "shadow":
            self.shadow["regs"][address] = data & self.regmap.mask(address)
        elif kind == "table":
            entry = (address - regs.CAL_TABLE) // 4
            self.shadow["cal"][entry] = data
            self.cal_data[entry] = data
        elif address == regs.CTRL:
            value = data & 1
            if value != self.trig_out_en and self.trig_schedule.get(cycle):
                raise AmbiguousStimulus(f"CTRL changes in cycle {cycle}, in which a trigger word is due")
            self.trig_out_en = value
        elif address == regs.IRQ_MASK:
            self.irq_mask = data & 0xFF
        elif address == regs.IRQ_STATUS:
            for bit in range(8):
                if data >> bit & 1:
                    self.irq_clears.append((bit, cycle))
        elif address == regs.MON_CTRL:
            if data & 3:
                if not self.synced:
                    raise AmbiguousStimulus(f"MON_CTRL written in cycle {cycle} before sync")
                self.snapshot_request = (bool(data & 1), bool(data & 2))
                if transfer.cycle == self.stim.cycles:
                    self.final_snapshot = "requested"
        elif address == regs.COMMIT and data & 1:
            self.request_commit(cycle)

    def is_pending(self, cycle):
        """PENDING as seen in the cycle, still set in the cycle in which it clears"""
        return self.pending is not None and (self.pending.done is None or cycle <= self.pending.done)

    def request_commit(self, cycle):
        active = self.active_settings()
        shadow = self.shadow["regs"]
        if self.trig_out_en and (shadow[regs.ALIGN_DELAY] != active.align_delay
                                 or shadow[regs.LATENCY] != active.latency):
            self.refused = True
            self.irq(regs.IRQ_COMMIT_REFUSED, cycle)
            return
        # Refuse a request whose access phase is the sync pulse cycle or earlier
        if not self.synced or cycle <= self.sync_cycle:
            self.refused = True
            self.irq(regs.IRQ_COMMIT_REFUSED, cycle)
            self.log(f"commit in cycle {cycle} refused before sync")
            return
        if self.release_cycle:
            raise AmbiguousStimulus(f"COMMIT written in cycle {cycle}, in which a frame is released")
        frame = self.released_up_to + COMMIT_LEAD
        config = regs.copy_config(self.shadow)
        commit = Commit(frame, config, Settings(self.build, config), cycle)
        self.commits.append(commit)
        self.pending = commit
        self.refused = False
        self.commit_frame = frame
        self.log(f"commit in cycle {cycle} for frame {frame}")


# File input and output
def read_lines(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                yield line.split()


def read_stimulus(folder):
    params = {k: v for k, v in read_lines(os.path.join(folder, "params.txt"))}
    if "CYCLES" not in params:
        raise SystemExit(f"model: {folder}/params.txt has no CYCLES")
    stim = Stimulus(int(params["CYCLES"]), int(params.get("SEED", 1)), int(params.get("BACKPRESSURE", 0)))
    stim.window_rule = params.get("WINDOW_RULE", "0") == "1"
    stim.accepts = params.get("ACCEPTS", "FILE")
    if stim.accepts not in ("FILE", "RECORD", "BUSY"):
        raise SystemExit(f"model: {folder}/params.txt gives ACCEPTS {stim.accepts}")
    if stim.accepts == "BUSY":
        if "ACCEPT_FIRST" not in params or "ACCEPT_LAST" not in params:
            raise SystemExit(f"model: {folder}/params.txt gives ACCEPTS BUSY without ACCEPT_FIRST and ACCEPT_LAST")
        stim.accept_first = int(params["ACCEPT_FIRST"])
        stim.accept_last = int(params["ACCEPT_LAST"])
    stim.links = [(int(c), int(l), int(r, 16)) for c, l, r in read_lines(os.path.join(folder, "links.txt"))]
    stim.sync = [(int(c), int(f)) for c, f in read_lines(os.path.join(folder, "sync.txt"))]
    stim.resets = [(int(c), int(n)) for c, n in read_lines(os.path.join(folder, "reset.txt"))]
    stim.l1a = [(int(c), int(f)) for c, f in read_lines(os.path.join(folder, "l1a.txt"))]
    for fields in read_lines(os.path.join(folder, "apb.txt")):
        strobe = int(fields[5], 16) if len(fields) > 5 else 0xF
        stim.apb.append(Transfer(int(fields[0]), fields[1] == "W", int(fields[2], 16), 0 if fields[3] == "-" else int(fields[3], 16),
                                 fields[3], int(fields[4]), strobe))
    return stim


def write_expected(model, folder):
    with open(os.path.join(folder, "expect_trig.txt"), "w") as handle:
        for cycle, frame, word, late in model.trig_words:
            handle.write(f"{cycle} {frame} {word:08x} {late}\n")
    with open(os.path.join(folder, "expect_events.txt"), "w") as handle:
        for event in model.events:
            rule = "" if event.keep is None else f" {event.keep} {-1 if event.absent is None else event.absent}"
            handle.write(f"{event.number} {int(event.lossy)}{rule}\n")
            for word in event.words:
                handle.write(f"{word:016x}\n")
            handle.write("END\n")
    with open(os.path.join(folder, "expect_positions.txt"), "w") as handle:
        handle.write("# event in file order, cluster record, then x, y and radius in mm and the angle in "
                     "degrees in float64\n")
        for number, event in enumerate(model.events):
            for word, values in event.float_positions:
                handle.write(f"{number} {word:016x} " + " ".join(f"{v:.9f}" for v in values) + "\n")
    with open(os.path.join(folder, "expect_counters.txt"), "w") as handle:
        for address in model.regmap.counters:
            handle.write(f"{address:04x} {model.final_counters[address]:08x}\n")


def format_apb(transfers):
    lines = []
    for t in transfers:
        line = f"{t.cycle} {'W' if t.write else 'R'} {t.address:04x} "
        line += f"{t.data:08x}" if t.write else t.expect
        line += f" {t.error}"
        if t.strobe != 0xF:
            line += f" {t.strobe:x}"
        lines.append(line)
    return lines


def run_model(build_name, stim, verbose=True, observed=None):
    model = Model(BUILDS[build_name], stim, verbose)
    model.observed = observed
    model.run()
    return model


def main():
    parser = argparse.ArgumentParser(description="Thame-CTP reference model")
    parser.add_argument("--build", required=True, choices=sorted(BUILDS))
    parser.add_argument("--dir", required=True)
    args = parser.parse_args()
    stim = read_stimulus(args.dir)
    expected = [(t.expect, t.error) for t in stim.apb]
    try:
        model = run_model(args.build, stim)
    except AmbiguousStimulus as error:
        print(f"model: stimulus outcome is not defined: {error}")
        return 1
    failures = 0
    for transfer, (expect, error) in zip(model.apb_results, expected):
        if transfer.write:
            continue
        if expect != "-" and transfer.expect != expect:
            print(f"model: apb.txt read in cycle {transfer.cycle} of {transfer.address:04x} expects "
                  f"{expect}, the model gives {transfer.expect}")
            failures += 1
    for transfer, (expect, error) in zip(model.apb_results, expected):
        if transfer.error != error:
            print(f"model: apb.txt transfer in cycle {transfer.cycle} expects PSLVERR {error}, "
                  f"the model gives {transfer.error}")
            failures += 1
    write_expected(model, args.dir)
    print(f"model: wrote {len(model.trig_words)} trigger words, {len(model.events)} events and "
          f"{len(model.final_counters)} counters to {args.dir}")
    if failures:
        print(f"model: {failures} apb.txt expectations disagree with the model")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

"""Full-load readout bounds"""

from build import WORD_READY_FRAMES


def window_frames(before, after):
    return before + after + 1


def event_words(build, before, after):
    """Words of one event whose window is at full load"""
    return build.full_frame_words * window_frames(before, after) + build.mask_words + 2


def frames_per_accept(build, before, after):
    """Frames the stream needs for one full-load event at one word per cycle"""
    return -(-event_words(build, before, after) // 2)


def lone_header_cycles(latency, align_delay):
    """Cycles from the release of F to the header of an accept that arrives at F + LATENCY and finds the
    queue empty"""
    return 2 * (latency - align_delay)


def window_complete(build, header_cycles, before, after):
    """True when a full-load event whose header leaves header_cycles after the release of F is whole"""
    words = build.full_frame_words * window_frames(before, after)
    return header_cycles + words <= 2 * (build.index_frames + WORD_READY_FRAMES + after)


def lone_accept_complete(build, latency, align_delay, before, after):
    """True at settings where an accept that finds the queue empty keeps its whole window"""
    return window_complete(build, lone_header_cycles(latency, align_delay), before, after)


def events_ahead_allowed(build, latency, align_delay, before, after):
    """Events that may be sent before a full-load event, the one in progress included, with the event
    still whole"""
    room = 2 * (build.index_frames + WORD_READY_FRAMES + after) - lone_header_cycles(latency, align_delay)
    room -= build.full_frame_words * window_frames(before, after)
    return room // event_words(build, before, after) if room >= 0 else -1


# Cycles the rule adds to the deadline and the wait bound, and the cycles after a readout switch in
# which o_busy may still follow the old settings
BUSY_MARGIN = 16
SWITCH_CYCLES = 8

# Waiting accepts at which the queue term asserts o_busy
QUEUE_SPARE = 4


def event_bound(build, settings):
    """E, the cycles from the moment an event can start to its trailer"""
    n = window_frames(settings.before, settings.after)
    return min(build.full_frame_words * n, settings.word_limit) + n + build.mask_words + 18


def deadline(build, settings):
    """D, from the arrival of an accept for the oldest frame allowed to the rewrite of its window"""
    return 2 * (build.index_frames + WORD_READY_FRAMES + settings.align_delay - settings.latency - 512
                - settings.before) - BUSY_MARGIN


def wait_bound(settings):
    """R, the longest wait of an accept for the newest frame allowed for its records"""
    return max(0, 2 * (settings.after + WORD_READY_FRAMES + settings.align_delay - settings.latency) + BUSY_MARGIN)


def queue_level(build):
    return 1 if build.name == "formal" else build.l1a_depth - QUEUE_SPARE


class DrainBound:
    """Q of the window term, updated at the end of each cycle"""

    def __init__(self):
        self.value = 0

    def update(self, all_sent, stalled, taken, build, settings):
        if all_sent:
            self.value = 0
        elif not stalled:
            self.value = max(self.value - 1, 0)
        if taken:
            self.value = max(self.value, wait_bound(settings)) + event_bound(build, settings)
        return self.value

    def window_term(self, build, settings):
        if build.name == "formal":
            return False
        return self.value + event_bound(build, settings) > deadline(build, settings)

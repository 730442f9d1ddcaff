"""Full-load readout bounds"""

from build import WORD_READY_FRAMES


def window_frames(before, after):
    return before + after + 1


def event_words(build, before, after):
    """Words of one event whose window is at full load"""
    return build.full_frame_words * window_frames(before, after) + build.mask_words + 2


# Idle cycles after each header at full load, fewest and most
HEADER_IDLE = (4, 5)

# Cycles from the row write of frame F + AFTER, or from a later accept, to the header of a lone event
HEADER_DELAY = 9

# Cycles from the forming of the trigger word of frame F to the row write of F
RING_WRITE_DELAY = 9


def event_cycles(build, before, after, idle):
    return event_words(build, before, after) + idle


def frames_per_accept(build, before, after):
    """Frames the stream needs for one full-load event at one word per cycle and its fewest idle cycles"""
    return -(-event_cycles(build, before, after, HEADER_IDLE[0]) // 2)


def lone_header_cycles(latency, align_delay):
    """Cycles from the release of F to the header of an accept that arrives in phase 0 of F + LATENCY and
    finds the queue empty and the stream idle"""
    return 2 * (latency - align_delay) + HEADER_DELAY


def frame_complete(build, header_cycles, before, k):
    """True when frame F - BEFORE + k of a full-load event is whole, every earlier window frame being whole"""
    return header_cycles + build.full_frame_words * (k + 1) <= 2 * (
        build.index_frames + WORD_READY_FRAMES - before + k) + HEADER_DELAY


def window_complete(build, header_cycles, before, after):
    """True when a full-load event whose header leaves header_cycles after the release of F is whole"""
    words = build.full_frame_words * window_frames(before, after)
    return header_cycles + words <= 2 * (build.index_frames + WORD_READY_FRAMES + after) + HEADER_DELAY


def lone_accept_complete(build, latency, align_delay, before, after):
    """True at settings where an accept that finds the queue empty keeps its whole window"""
    return window_complete(build, lone_header_cycles(latency, align_delay), before, after)


def events_ahead_allowed(build, latency, align_delay, before, after):
    """Events that may be sent before a full-load event, the one in progress included, with the event
    still whole when each is followed by its most idle cycles"""
    room = 2 * (build.index_frames + WORD_READY_FRAMES + after) + HEADER_DELAY
    room -= lone_header_cycles(latency, align_delay)
    room -= build.full_frame_words * window_frames(before, after)
    return room // event_cycles(build, before, after, HEADER_IDLE[1]) if room >= 0 else -1


# Cycles the rule adds to the deadline and the wait bound, and the cycles after a readout switch in
# which o_busy may still follow the old settings
BUSY_MARGIN = 16
SWITCH_CYCLES = 8

# Cycles from an accept or a stream handshake at the pins to the o_busy that counts it
BUSY_DELAY = 2

# Waiting accepts at which the queue term asserts o_busy
QUEUE_SPARE = 4


def event_bound(build, settings):
    """E, the cycles from the moment an event can start to its trailer"""
    n = window_frames(settings.before, settings.after)
    return min(build.full_frame_words * n, settings.word_limit) + n + build.mask_words + 18


def frame_bound(build, settings):
    """P, the cycles from the start of an event to the last record of a window frame at full load, less
    the two cycles per frame by which that frame is rewritten after the first, largest over the window"""
    n = window_frames(settings.before, settings.after)
    words = build.full_frame_words
    return max(min(words * (k + 1), settings.word_limit) + (k + 1) + 17 - 2 * k for k in range(n))


def deadline(build, settings):
    """D, from the arrival of an accept for the oldest frame allowed to the rewrite of its window"""
    return 2 * (build.index_frames + WORD_READY_FRAMES + settings.align_delay - settings.latency - 512
                - settings.before) - BUSY_MARGIN


def frame_ahead(frame, counter):
    """F - X as a signed 16-bit difference"""
    return ((frame - counter + 0x8000) & 0xFFFF) - 0x8000


def wait_bound(settings, frame, counter):
    """R_F, the longest wait of an accept for frame F that arrives in counter frame X for its records"""
    ahead = frame_ahead(frame, counter)
    return max(0, 2 * (ahead + settings.after + WORD_READY_FRAMES + settings.align_delay) + BUSY_MARGIN)


def queue_level(build):
    return 1 if build.name == "formal" else build.l1a_depth - QUEUE_SPARE


# Cycles from a readout switch in which the switch hold is set whatever the stream does
HOLD_CYCLES = 4

# Q is an 18-bit count, and an accept leaves it unchanged from this value on
DRAIN_SATURATION = 1 << 17


def window_bound_met(build, settings):
    """True where an accept for the oldest frame taken on an idle readout keeps its window, P <= D"""
    return frame_bound(build, settings) <= deadline(build, settings)


class DrainBound:
    """Q, the idle readout and the switch hold H of the window term, updated at the end of each cycle"""

    def __init__(self):
        self.value = 0
        self.idle = True
        self.hold = False
        self.since_switch = None

    def update(self, all_sent, stalled, accept, build, settings, switched=False):
        """accept is None, or the frame and counter frame of the accept taken in the cycle"""
        start = self.value
        if all_sent:
            self.value = 0
        elif not stalled:
            self.value = max(self.value - 1, 0)
        if accept is not None and start < DRAIN_SATURATION:
            self.value = max(self.value, wait_bound(settings, *accept)) + event_bound(build, settings)
        self.idle = all_sent and accept is None

        # Hold from the switch until the events accepted before it have left
        if switched:
            self.since_switch = 0
        elif self.since_switch is not None:
            self.since_switch += 1
        if self.since_switch is not None and self.since_switch < HOLD_CYCLES:
            self.hold = True
        elif self.idle:
            self.hold = False
        return self.value

    def window_term(self, build, settings):
        if build.name == "formal":
            return False
        if self.hold:
            return True
        return not self.idle and self.value + frame_bound(build, settings) > deadline(build, settings)

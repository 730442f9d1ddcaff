"""Register map, configuration and counters"""

import copy

from build import CH_PER_LINK, TRIG_BITS

# Register addresses
ID = 0x0000
BUILD_REG = 0x0004
CTRL = 0x0008
COMMIT = 0x000C
COMMIT_STATUS = 0x0010
FRAME = 0x0014
SYNC_STATUS = 0x0018
IRQ_STATUS = 0x001C
IRQ_MASK = 0x0020
MON_CTRL = 0x0024
LINK_LOCKED = 0x0040
ALIGN_DELAY = 0x1000
LATENCY = 0x1004
NSAMPLES = 0x1008
SEED_THRESHOLD = 0x100C
HIT_WINDOW = 0x1010
RO_BEFORE = 0x1020
RO_AFTER = 0x1024
RO_WORD_LIMIT = 0x1028
SINGLE_BASE = 0x1100
SINGLE_STRIDE = 0x40
TRIG_MAP = 0x1400
PRESCALE = 0x1480
CAL_TABLE = 0x4000
LINK_COUNT = 0x8000
TRIG_RAW_COUNT = 0x9000
TRIG_OUT_COUNT = 0x9080
TRIG_LATE_COUNT = 0x9100
TRIG_SENT_COUNT = 0x9104
OVERFLOW_BOTTOM = 0x9200
OVERFLOW_TOP = 0x9204
OVERFLOW_FRAMES = 0x9208
EVENT_COUNT = 0x9300
L1A_DROP_COUNT = 0x9304
TRUNC_COUNT = 0x9308
SYNC_MISMATCH = 0x9400
RELEASED_COUNT = 0x9404
ALIGN_ERROR_COUNT = 0x9408

# Singles register offsets
SINGLE_CTRL = 0x00
SINGLE_EMIN = 0x04
SINGLE_EMAX = 0x08
SINGLE_NMIN = 0x0C
SINGLE_XMIN = 0x10
SINGLE_PDE = 0x14

# Interrupt bits
IRQ_COMMIT_DONE = 0
IRQ_COMMIT_REFUSED = 1
IRQ_SYNC_MISMATCH = 2
IRQ_ALIGN_ERROR = 3
IRQ_OVERFLOW = 4
IRQ_LATE_WORD = 5
IRQ_L1A_DROPPED = 6
IRQ_TRUNCATED = 7

# Run and cluster shadow registers: (mask, reset)
PLAIN_SHADOW = {
    ALIGN_DELAY: (0x7F, 48),
    LATENCY: (0x7FF, 256),
    NSAMPLES: (0x7F, 1),
    SEED_THRESHOLD: (0x1FFF, 100),
    HIT_WINDOW: (0x7, 4),
    RO_BEFORE: (0x1F, 2),
    RO_AFTER: (0x1F, 2),
    RO_WORD_LIMIT: (0xFFF, 4095),
}

SINGLE_FIELDS = {
    SINGLE_CTRL: (0x7F, 0),
    SINGLE_EMIN: (0x1FFFF, 0),
    SINGLE_EMAX: (0x1FFFF, 0x1FFFF),
    SINGLE_NMIN: (0xF, 0),
    SINGLE_XMIN: (0x3F, 0x20),
    SINGLE_PDE: (0xFFFFFFFF, 0),
    SINGLE_PDE + 4: (0xFFFFFFFF, 0),
    SINGLE_PDE + 8: (0xFFFFFFFF, 0),
    SINGLE_PDE + 12: (0xFFFFFFFF, 0),
}


class RegisterMap:
    """Address decode of one build"""

    def __init__(self, build):
        self.build = build
        self.shadow_reset = {}
        for address, (mask, reset) in PLAIN_SHADOW.items():
            self.shadow_reset[address] = reset
        for i in range(build.num_singles):
            for offset, (mask, reset) in SINGLE_FIELDS.items():
                self.shadow_reset[SINGLE_BASE + SINGLE_STRIDE * i + offset] = reset
        for b in range(TRIG_BITS):
            self.shadow_reset[TRIG_MAP + 4 * b] = 31
            self.shadow_reset[PRESCALE + 4 * b] = 0
        self.counters = []
        for link in range(build.num_links):
            for k in range(7):
                self.counters.append(LINK_COUNT + 0x20 * link + 4 * k)
        for b in range(TRIG_BITS):
            self.counters.append(TRIG_RAW_COUNT + 4 * b)
        for b in range(TRIG_BITS):
            self.counters.append(TRIG_OUT_COUNT + 4 * b)
        self.counters += [TRIG_LATE_COUNT, TRIG_SENT_COUNT, OVERFLOW_BOTTOM, OVERFLOW_TOP,
                          OVERFLOW_FRAMES, EVENT_COUNT, L1A_DROP_COUNT, TRUNC_COUNT,
                          SYNC_MISMATCH, RELEASED_COUNT, ALIGN_ERROR_COUNT]
        self.counter_set = set(self.counters)
        self.locked_words = (build.num_links + 31) // 32

    def mask(self, address):
        if address in PLAIN_SHADOW:
            return PLAIN_SHADOW[address][0]
        if SINGLE_BASE <= address < TRIG_MAP:
            return SINGLE_FIELDS[(address - SINGLE_BASE) % SINGLE_STRIDE][0]
        if TRIG_MAP <= address < PRESCALE:
            return 0x1F
        if PRESCALE <= address < PRESCALE + 4 * TRIG_BITS:
            return 0xFFFF
        return 0xFFFFFFFF

    def kind(self, address):
        """One of ro, rw, wo, w1c, shadow, table, counter, or None when unmapped"""
        if address & 3:
            return None
        if address in (ID, BUILD_REG, COMMIT_STATUS, FRAME, SYNC_STATUS):
            return "ro"
        if address in (CTRL, IRQ_MASK):
            return "rw"
        if address in (COMMIT, MON_CTRL):
            return "wo"
        if address == IRQ_STATUS:
            return "w1c"
        if LINK_LOCKED <= address < LINK_LOCKED + 4 * self.locked_words:
            return "ro"
        if address in self.shadow_reset:
            return "shadow"
        if CAL_TABLE <= address < CAL_TABLE + 4 * self.build.num_cal_entries:
            return "table"
        if address in self.counter_set:
            return "counter"
        return None


def reset_config(regmap):
    """Configuration after reset, with the table data kept by the caller"""
    return {"regs": dict(regmap.shadow_reset), "cal": {}}


def copy_config(config):
    return copy.deepcopy(config)


class Settings:
    """Field view of one configuration"""

    def __init__(self, build, config):
        regs = config["regs"]
        self.align_delay = regs[ALIGN_DELAY]
        self.latency = regs[LATENCY]
        self.nsamples = regs[NSAMPLES]
        self.seed_threshold = regs[SEED_THRESHOLD]
        self.hit_window = regs[HIT_WINDOW]
        self.before = regs[RO_BEFORE]
        self.after = regs[RO_AFTER]
        self.word_limit = regs[RO_WORD_LIMIT]
        self.singles = []
        for i in range(build.num_singles):
            base = SINGLE_BASE + SINGLE_STRIDE * i
            self.singles.append({
                "ctrl": regs[base + SINGLE_CTRL],
                "emin": regs[base + SINGLE_EMIN],
                "emax": regs[base + SINGLE_EMAX],
                "nmin": regs[base + SINGLE_NMIN],
                "xmin": regs[base + SINGLE_XMIN],
                "pde": [regs[base + SINGLE_PDE + 4 * n] for n in range(4)],
            })
        self.trig_map = [regs[TRIG_MAP + 4 * b] for b in range(TRIG_BITS)]
        self.prescale = [regs[PRESCALE + 4 * b] for b in range(TRIG_BITS)]
        self.cal = config["cal"]

    def channel(self, link, channel):
        """(enable, gain, pedestal) of one calibration entry"""
        value = self.cal.get(link * CH_PER_LINK + channel)
        if value is None or not value >> 31:
            return False, 0, 0
        return True, value >> 16 & 0x7FFF, value & 0xFFFF


class Counters:
    """Event counters with the cycle window in which each event may count"""

    def __init__(self):
        self.events = {}
        self.clears = [0]

    def add(self, address, first, last=None, count=1):
        self.events.setdefault(address, []).append((first, first if last is None else last, count))

    def clear(self, cycle):
        self.clears.append(cycle)

    def value(self, address, cycle):
        """(value, certain) of the counter as copied in cycle"""
        start = max(c for c in self.clears if c < cycle) if any(c < cycle for c in self.clears) else 0
        total = 0
        certain = True
        for first, last, count in self.events.get(address, ()):
            inside_first = start <= first < cycle
            inside_last = start <= last < cycle
            if inside_first and inside_last:
                total += count
            elif inside_first or inside_last or (first < start and last >= cycle):
                certain = False
        return total & 0xFFFFFFFF, certain

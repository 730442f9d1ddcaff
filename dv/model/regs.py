"""Register map, configuration and counters"""

import copy

from build import CH_PER_LINK, TRIG_BITS
from position import default_columns, default_rows, to_signed16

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
NUM_LINK_COUNTERS = 8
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

# Position, hodoscope, pair, multiplicity, calibration and histogram registers
HODO_HIT_THRESHOLD = 0x1030
HODO_TILE_THRESHOLD = 0x1034
HODO_PERSIST = 0x1038
MULT_CTRL = 0x1040
MULT_EMIN = 0x1044
MULT_EMAX = 0x1048
MULT_NMIN = 0x104C
MULT_WINDOW = 0x1050
MULT_MIN = 0x1054
CALIB_CTRL = 0x1060
LED_THRESHOLD = 0x1064
COSMIC_THRESHOLD = 0x1068
COSMIC_WINDOW = 0x106C
PULSER_STEP = 0x1070
HIST_CTRL = 0x1080
PAIR_BASE = 0x1200
PAIR_STRIDE = 0x40
GEO_COL = 0x6000
GEO_ROW = 0x6200
HODO_MATCH = 0x6400
HODO_RANGE = 0x6600
SOURCE_COUNT = 0x9500
HIST_RATE = 0xA000
HIST_ENERGY = 0xB000
NUM_SOURCES = 17

# Pair register offsets
PAIR_CTRL = 0x00
PAIR_EMIN = 0x04
PAIR_EMAX = 0x08
PAIR_NMIN = 0x0C
PAIR_SUM_MIN = 0x10
PAIR_SUM_MAX = 0x14
PAIR_DIFF_MAX = 0x18
PAIR_EDIST_F = 0x1C
PAIR_EDIST_THRESHOLD = 0x20
PAIR_COPLANAR_MAX = 0x24
PAIR_WINDOW = 0x28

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
    HODO_HIT_THRESHOLD: (0x1FFF, 0),
    HODO_TILE_THRESHOLD: (0x3FFF, 0),
    HODO_PERSIST: (0x7, 0),
    MULT_CTRL: (0x1, 0),
    MULT_EMIN: (0x1FFFF, 0),
    MULT_EMAX: (0x1FFFF, 0x1FFFF),
    MULT_NMIN: (0xF, 0),
    MULT_WINDOW: (0x1F, 1),
    MULT_MIN: (0xFF7F7F, 0),
    CALIB_CTRL: (0x7F, 0),
    LED_THRESHOLD: (0xFFFF, 0),
    COSMIC_THRESHOLD: (0xFFFF, 0),
    COSMIC_WINDOW: (0x1FF, 0),
    PULSER_STEP: (0xFFFFFFFF, 0),
}

PAIR_FIELDS = {
    PAIR_CTRL: (0x1F, 0),
    PAIR_EMIN: (0x1FFFF, 0),
    PAIR_EMAX: (0x1FFFF, 0x1FFFF),
    PAIR_NMIN: (0xF, 0),
    PAIR_SUM_MIN: (0x3FFFF, 0),
    PAIR_SUM_MAX: (0x3FFFF, 0x3FFFF),
    PAIR_DIFF_MAX: (0x1FFFF, 0x1FFFF),
    PAIR_EDIST_F: (0xFFFF, 0),
    PAIR_EDIST_THRESHOLD: (0x1FFFF, 0),
    PAIR_COPLANAR_MAX: (0xFFFF, 0xFFFF),
    PAIR_WINDOW: (0x7, 4),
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
        self.add_unit_registers(build)
        self.counters = []
        for link in range(build.num_links):
            for k in range(NUM_LINK_COUNTERS):
                self.counters.append(LINK_COUNT + 0x20 * link + 4 * k)
        for b in range(TRIG_BITS):
            self.counters.append(TRIG_RAW_COUNT + 4 * b)
        for b in range(TRIG_BITS):
            self.counters.append(TRIG_OUT_COUNT + 4 * b)
        self.counters += [TRIG_LATE_COUNT, TRIG_SENT_COUNT, OVERFLOW_BOTTOM, OVERFLOW_TOP,
                          OVERFLOW_FRAMES, EVENT_COUNT, L1A_DROP_COUNT, TRUNC_COUNT,
                          SYNC_MISMATCH, RELEASED_COUNT, ALIGN_ERROR_COUNT]
        self.counters += [SOURCE_COUNT + 4 * s for s in range(NUM_SOURCES)]
        self.counter_set = set(self.counters)
        self.locked_words = (build.num_links + 31) // 32

    def add_unit_registers(self, build):
        """Shadow registers and tables of the position, hodoscope, pair and trigger units"""
        self.unit_masks = {}
        for i in range(build.num_pairs):
            for offset, (mask, reset) in PAIR_FIELDS.items():
                self.shadow_reset[PAIR_BASE + PAIR_STRIDE * i + offset] = reset
                self.unit_masks[PAIR_BASE + PAIR_STRIDE * i + offset] = mask
        self.shadow_reset[HIST_CTRL] = 0x5
        self.unit_masks[HIST_CTRL] = 0x1F | ((1 << (build.num_xtals - 1).bit_length()) - 1) << 16
        for c, value in enumerate(default_columns(build)):
            self.shadow_reset[GEO_COL + 4 * c] = value & 0xFFFF
            self.unit_masks[GEO_COL + 4 * c] = 0xFFFF
        for r, value in enumerate(default_rows(build)):
            self.shadow_reset[GEO_ROW + 4 * r] = value & 0xFFFF
            self.unit_masks[GEO_ROW + 4 * r] = 0xFFFF
        for e in range(2 * build.tiles):
            self.shadow_reset[HODO_MATCH + 4 * e] = 0
            self.unit_masks[HODO_MATCH + 4 * e] = (1 << build.tiles) - 1
        for e in range(4 * build.tiles):
            self.shadow_reset[HODO_RANGE + 4 * e] = 0
            self.unit_masks[HODO_RANGE + 4 * e] = 0x3F3F

    def mask(self, address):
        if address in PLAIN_SHADOW:
            return PLAIN_SHADOW[address][0]
        if address in self.unit_masks:
            return self.unit_masks[address]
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
        # Imported here because hist imports this module
        from hist import is_histogram
        if is_histogram(self.build, address):
            return "hist"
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
        self.unit_fields(build, regs)

    def unit_fields(self, build, regs):
        self.geo_cols = [to_signed16(regs[GEO_COL + 4 * c]) for c in range(build.cols)]
        self.geo_rows = [to_signed16(regs[GEO_ROW + 4 * r]) for r in range(build.rows)]
        self.hodo = {
            "hit_threshold": regs[HODO_HIT_THRESHOLD],
            "tile_threshold": regs[HODO_TILE_THRESHOLD],
            "persist": regs[HODO_PERSIST],
        }
        self.hodo_match = [regs[HODO_MATCH + 4 * e] for e in range(2 * build.tiles)]
        self.hodo_range = [regs[HODO_RANGE + 4 * e] for e in range(4 * build.tiles)]
        self.pairs = []
        for i in range(build.num_pairs):
            base = PAIR_BASE + PAIR_STRIDE * i
            ctrl = regs[base + PAIR_CTRL]
            self.pairs.append({
                "enable": ctrl & 1, "sum_en": ctrl >> 1 & 1, "diff_en": ctrl >> 2 & 1,
                "edist_en": ctrl >> 3 & 1, "coplanar_en": ctrl >> 4 & 1,
                "emin": regs[base + PAIR_EMIN], "emax": regs[base + PAIR_EMAX],
                "nmin": regs[base + PAIR_NMIN], "sum_min": regs[base + PAIR_SUM_MIN],
                "sum_max": regs[base + PAIR_SUM_MAX], "diff_max": regs[base + PAIR_DIFF_MAX],
                "edist_f": regs[base + PAIR_EDIST_F],
                "edist_threshold": regs[base + PAIR_EDIST_THRESHOLD],
                "coplanar_max": regs[base + PAIR_COPLANAR_MAX], "window": regs[base + PAIR_WINDOW],
            })
        ctrl = regs[CALIB_CTRL]
        minima = regs[MULT_MIN]
        self.calib = {
            "led_en": ctrl & 1, "cosmic_top_en": ctrl >> 1 & 1, "cosmic_bottom_en": ctrl >> 2 & 1,
            "hodo_top_en": ctrl >> 3 & 1, "hodo_bottom_en": ctrl >> 4 & 1, "pulser_en": ctrl >> 5 & 1,
            "led_threshold": regs[LED_THRESHOLD], "cosmic_threshold": regs[COSMIC_THRESHOLD],
            "cosmic_window": regs[COSMIC_WINDOW],
            "pulser": {"step": regs[PULSER_STEP], "random": ctrl >> 6 & 1},
            "mult": {
                "enable": regs[MULT_CTRL] & 1, "emin": regs[MULT_EMIN], "emax": regs[MULT_EMAX],
                "nmin": regs[MULT_NMIN], "window": regs[MULT_WINDOW], "top_min": minima & 0x7F,
                "bottom_min": minima >> 8 & 0x7F, "total_min": minima >> 16 & 0xFF,
            },
        }
        hist = regs[HIST_CTRL]
        self.hist = {"shift": hist & 0xF, "filter_en": hist >> 4 & 1, "filter_crystal": hist >> 16 & 0x3FF}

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

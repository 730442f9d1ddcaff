"""Build constants, geometry and record layouts"""

from dataclasses import dataclass

CH_PER_LINK = 16
MAX_CLUSTERS = 4
STAGE_FRAMES = 14
EVAL_OFFSET = 4
WORD_READY_FRAMES = 30
COMMIT_LEAD = 72
COMMIT_HOLD = 32
LINK_EARLY_LIMIT = 64
LINK_FAR_LIMIT = 128
LINK_LOST_LIMIT = 128
# Frames below the release pointer past which a locked link's cur is stale
LINK_STALE_LIMIT = 24576
K_MAX = 4
NUM_SOURCES = 17
TRIG_BITS = 32
E_MAX = 8191
SUM_MASK = (1 << 17) - 1
ID_VALUE = 0x54435450

# Cycles from i_rst_n to the block, so cycles 0 to 3 after the initial reset are still in reset
RESET_PIN_DELAY = 4

# Record types
TYPE_HEADER = 0x0D0
TYPE_TRAILER = 0x0D1
TYPE_CLUSTER = 0x0D2
TYPE_SINGLE = 0x0D3
TYPE_MASK = 0x0D7

# Link record kinds
KIND_HIT = 0
KIND_EMPTY = 1
KIND_AUX = 2
KIND_SYNC = 3

# Link counters in register order
LATE, MISSING, DUPLICATE, INCOMPLETE, PROTOCOL, OVERFLOW, UNLOCKED, FLUSHED = range(8)


@dataclass(frozen=True)
class Build:
    name: str
    cols: int
    rows: int
    tiles: int
    num_singles: int
    num_pairs: int
    link_buffer: int
    trig_ring: int
    index_frames: int
    row_words: int
    l1a_depth: int
    latency_min: int
    latency_max: int

    @property
    def ring_words(self):
        return self.index_frames * self.row_words

    @property
    def num_xtals(self):
        return self.cols * self.rows

    @property
    def half_rows(self):
        return self.rows // 2

    @property
    def half_cols(self):
        return self.cols // 2

    @property
    def num_xlinks(self):
        return self.num_xtals // CH_PER_LINK

    @property
    def num_tiles(self):
        return 4 * self.tiles

    @property
    def num_hlinks(self):
        return (self.num_tiles + CH_PER_LINK - 1) // CH_PER_LINK

    @property
    def num_links(self):
        return self.num_xlinks + self.num_hlinks

    @property
    def num_cal_entries(self):
        return self.num_links * CH_PER_LINK

    @property
    def mask_words(self):
        return (self.num_xlinks + 2) // 3

    @property
    def full_frame_words(self):
        """Records of one frame at full load: every cluster with its position and polar records, every
        singles record, every pair record, and the multiplicity and calibration records"""
        return 3 * 2 * MAX_CLUSTERS + 2 * self.num_singles + self.num_pairs + 2

    @property
    def busy_level(self):
        return 1 if self.name == "formal" else self.l1a_depth - 4

    @property
    def build_register(self):
        return (self.cols | self.rows << 8 | self.num_singles << 16 | self.num_pairs << 20
                | self.num_links << 24)

    def crystal(self, col, row):
        return col * self.rows + row

    def position(self, crystal):
        return divmod(crystal, self.rows)

    def is_top(self, row):
        return row >= self.half_rows

    def x_of(self, col):
        if col < self.half_cols:
            return col - self.half_cols
        return col - self.half_cols + 1

    def col_of_x(self, x):
        return x + self.half_cols if x < 0 else x + self.half_cols - 1

    def channel_enabled_by_geometry(self, link, channel):
        """True when the channel exists in the array or the hodoscope"""
        if link < self.num_xlinks:
            return True
        return (link - self.num_xlinks) * CH_PER_LINK + channel < self.num_tiles


BUILDS = {
    "large": Build("large", 62, 16, 12, 4, 4, 128, 1024, 2048, 40, 16, 16, 1024),
    "small": Build("small", 24, 8, 5, 2, 2, 128, 1024, 2048, 32, 16, 16, 1024),
    "formal": Build("formal", 4, 4, 2, 1, 1, 8, 8, 8, 32, 2, 4, 8),
}


def link_record(frame, kind, last, channel, value):
    return ((frame & 0xFF) << 24 | (kind & 7) << 21 | (1 if last else 0) << 20
            | (channel & 0xF) << 16 | (value & 0xFFFF))


def split_link_record(word):
    return (word >> 24 & 0xFF, word >> 21 & 7, word >> 20 & 1, word >> 16 & 0xF, word & 0xFFFF)


def cluster_record(build, cluster):
    col, row = build.position(cluster.crystal)
    word = TYPE_CLUSTER << 55
    word |= min(cluster.energy, E_MAX) << 42
    word |= ((row - build.half_rows) & 0xF) << 38
    word |= (build.x_of(col) & 0x3F) << 32
    word |= cluster.align_error << 31
    word |= cluster.overflow << 30
    word |= (cluster.frame & 0xFFFF) << 14
    word |= cluster.hits << 10
    word |= cluster.frame & 0x3FF
    return word


def cluster_seed_from_record(build, word):
    """Seed column and row of a cluster record"""
    yfield = word >> 38 & 0xF
    if yfield >= 8:
        yfield -= 16
    x = word >> 32 & 0x3F
    if x >= 32:
        x -= 64
    return build.col_of_x(x), yfield + build.half_rows


def single_record(instance, top, decisions, slot, frame, align_error):
    word = TYPE_SINGLE << 55
    word |= instance << 52
    word |= top << 51
    word |= decisions << 42
    word |= (frame & 0x3FF) << 32
    word |= align_error << 31
    word |= slot << 16
    word |= frame & 0xFFFF
    return word


def header_word(dropped, number, frame, before, after):
    return (TYPE_HEADER << 55 | dropped << 54 | (number & 0xFFFF) << 32 | (frame & 0xFFFF) << 16
            | (before & 0xFF) << 8 | (after & 0xFF))


def trailer_word(truncated, lost, dropped, frame, count):
    return (TYPE_TRAILER << 55 | truncated << 54 | lost << 53 | dropped << 52
            | (frame & 0xFFFF) << 16 | (count & 0xFFFF))


def mask_words(build, seeds):
    """Mask words for the 5x5 crystals around every seed (col, row)"""
    masks = [0] * build.num_xlinks
    for col, row in seeds:
        top = build.is_top(row)
        for dc in range(-2, 3):
            for dr in range(-2, 3):
                c, r = col + dc, row + dr
                if not (0 <= c < build.cols and 0 <= r < build.rows) or build.is_top(r) != top:
                    continue
                link, channel = divmod(build.crystal(c, r), CH_PER_LINK)
                masks[link] |= 1 << channel
    words = []
    for w in range(build.mask_words):
        word = TYPE_MASK << 55 | (3 * w) << 48
        for k in range(3):
            link = 3 * w + k
            if link < build.num_xlinks:
                word |= masks[link] << (16 * k)
        words.append(word)
    return words


class AmbiguousStimulus(Exception):
    """Stimulus whose outcome depends on timing that the specification leaves open"""

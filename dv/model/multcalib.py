"""Multiplicity and calibration triggers"""

TYPE_CALIB = 0x0D5
TYPE_MULT = 0x0D6
MULT_WINDOW_MAX = 16
COSMIC_WINDOW_MAX = 256
LFSR_TAPS = 0x80200003
MASK32 = 0xFFFFFFFF


def lfsr_step(state):
    return (state >> 1) ^ (LFSR_TAPS if state & 1 else 0)


def mult_count(config, clusters):
    return sum(1 for c in clusters
               if config["emin"] <= c.energy <= config["emax"] and c.hits >= config["nmin"])


def mult_window(config):
    return min(max(config["window"], 1), MULT_WINDOW_MAX)


def line_passes(amplitude, threshold):
    return amplitude >= 1 and amplitude >= threshold


class Pulser:
    """Phase accumulator and LFSR, stepped at every released frame"""

    def __init__(self):
        self.restart()

    def restart(self):
        self.phase = 0
        self.state = 1

    def step(self, config):
        total = self.phase + config["step"]
        self.phase = total & MASK32
        self.state = lfsr_step(self.state)
        if config["random"]:
            return self.state < config["step"]
        return total > MASK32


class MultCalib:
    """Per-frame state of the unit between resets"""

    def __init__(self):
        self.counts = {}
        self.cosmic = {}
        self.pulses = {}
        self.pulser = Pulser()
        self.last_commit_restart = None

    # Steps at every released frame
    def release(self, frame, aux, config, commit_frames):
        due = [c for c in commit_frames if c <= frame and (self.last_commit_restart is None
                                                          or c > self.last_commit_restart)]
        if due:
            self.pulser.restart()
            self.last_commit_restart = max(due)
        self.pulses[frame] = self.pulser.step(config["pulser"])
        threshold = config["cosmic_threshold"]
        self.cosmic[frame] = (line_passes(aux.get(1, 0), threshold), line_passes(aux.get(2, 0), threshold))

    def cosmic_source(self, frame, config):
        top_en, bottom_en = config["cosmic_top_en"], config["cosmic_bottom_en"]
        top, bottom = self.cosmic.get(frame, (False, False))
        if top_en and bottom_en:
            window = min(config["cosmic_window"], COSMIC_WINDOW_MAX)
            earlier = [self.cosmic[f] for f in range(frame - window, frame + 1) if f in self.cosmic]
            return ((top and any(b for _, b in earlier)) or (bottom and any(t for t, _ in earlier)))
        if top_en:
            return top
        if bottom_en:
            return bottom
        return False

    # Decisions of an evaluated frame
    def evaluate(self, frame, halves, aux, layers, config, align_error):
        """(sources 12 to 16, multiplicity record or None, calibration record or None)"""
        mult = config["mult"]
        self.counts[frame] = (mult_count(mult, halves[1]), mult_count(mult, halves[0]))
        window = mult_window(mult)
        s_top = sum(self.counts.get(f, (0, 0))[0] for f in range(frame - window + 1, frame + 1))
        s_bottom = sum(self.counts.get(f, (0, 0))[1] for f in range(frame - window + 1, frame + 1))
        s_total = s_top + s_bottom
        mult_fire = bool(mult["enable"] and s_top >= mult["top_min"] and s_bottom >= mult["bottom_min"]
                         and s_total >= mult["total_min"])

        led = bool(config["led_en"] and line_passes(aux.get(0, 0), config["led_threshold"]))
        cosmic = bool(self.cosmic_source(frame, config))
        hodo_halves = [(config["hodo_top_en"], layers[1]), (config["hodo_bottom_en"], layers[0])]
        hodo = (any(en for en, _ in hodo_halves)
                and all(both for en, both in hodo_halves if en))
        pulser = bool(config["pulser_en"] and self.pulses.get(frame, False))
        sources = [led, cosmic, hodo, pulser, mult_fire]

        mult_word = None
        if mult_fire:
            mult_word = mult_record(s_total, s_bottom, s_top, frame, align_error)
        calib_word = None
        if led or cosmic or hodo or pulser:
            top_line, bottom_line = self.cosmic.get(frame, (False, False))
            fire = int(led) | int(cosmic) << 1 | int(hodo) << 2 | int(pulser) << 3
            flags = int(top_line) | int(bottom_line) << 1 | int(layers[1]) << 2 | int(layers[0]) << 3
            calib_word = calib_record(fire, flags, frame, align_error)
        return sources, mult_word, calib_word

    def forget_before(self, frame):
        for table in (self.counts, self.cosmic, self.pulses):
            for old in [f for f in table if f < frame]:
                del table[old]


def mult_record(total, bottom, top, frame, align_error):
    word = TYPE_MULT << 55
    word |= (total & 0xFF) << 47
    word |= (bottom & 0x7F) << 40
    word |= (top & 0x7F) << 33
    word |= align_error << 31
    word |= (frame & 0x3FF) << 16
    word |= frame & 0xFFFF
    return word


def calib_record(fire, flags, frame, align_error):
    word = TYPE_CALIB << 55
    word |= fire << 51
    word |= flags << 47
    word |= (frame & 0x3FF) << 32
    word |= align_error << 31
    word |= frame & 0xFFFF
    return word

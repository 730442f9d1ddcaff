"""Pair trigger: formation, cuts and records"""

from dataclasses import dataclass

TYPE_PAIR = 0x0D4
PAIR_WINDOW_MAX = 4


@dataclass
class PairCluster:
    frame: int
    slot: int
    energy: int
    hits: int
    sx: int
    sy: int
    angle: int
    align_error: int


def edist_pass(factor, threshold, energy, sx, sy):
    """E + R * F >= H in integers, F in 1/256 MeV per mm"""
    d = threshold - energy
    if d <= 0:
        return True
    return factor * factor * (sx * sx + sy * sy) >= (1 << 24) * d * d * energy * energy


def energy_pass(config, cluster):
    return config["emin"] <= cluster.energy <= config["emax"] and cluster.hits >= config["nmin"]


def decisions(config, top, bottom, dt):
    """(bits 4:0 of the record, passes every enabled cut)"""
    energy = energy_pass(config, top) and energy_pass(config, bottom)
    window = dt <= min(config["window"], PAIR_WINDOW_MAX)
    total = top.energy + bottom.energy
    sum_ok = config["sum_min"] <= total <= config["sum_max"]
    diff_ok = abs(top.energy - bottom.energy) <= config["diff_max"]
    low = top if top.energy <= bottom.energy else bottom
    edist = edist_pass(config["edist_f"], config["edist_threshold"], low.energy, low.sx, low.sy)
    coplanar = abs(top.angle - bottom.angle) <= config["coplanar_max"]
    bits = int(energy) | int(sum_ok) << 1 | int(diff_ok) << 2 | int(edist) << 3 | int(coplanar) << 4
    passed = energy and window
    for enable, ok in ((config["sum_en"], sum_ok), (config["diff_en"], diff_ok),
                       (config["edist_en"], edist), (config["coplanar_en"], coplanar)):
        if enable and not ok:
            passed = False
    return bits, passed


def candidate_pairs(clusters, frame):
    """Pairs of frame t in record order as (top, bottom, dt)

    clusters maps (frame, top) to the clusters of that half in cluster order.
    """
    pairs = []
    for top in clusters.get((frame, 1), []):
        for dt in range(1, PAIR_WINDOW_MAX + 1):
            for bottom in clusters.get((frame - dt, 0), []):
                pairs.append((top, bottom, dt))
    for bottom in clusters.get((frame, 0), []):
        for dt in range(0, PAIR_WINDOW_MAX + 1):
            for top in clusters.get((frame - dt, 1), []):
                pairs.append((top, bottom, dt))
    return pairs


def pair_record(instance, bits, dt, top_slot, bottom_slot, frame, align_error):
    word = TYPE_PAIR << 55
    word |= instance << 52
    word |= bits << 46
    word |= (frame & 0x3FF) << 32
    word |= align_error << 31
    word |= dt << 28
    word |= top_slot << 26
    word |= bottom_slot << 24
    word |= frame & 0xFFFF
    return word


def evaluate_pairs(config, instance, clusters, frame):
    """(fired, record or None) of one instance for frame t"""
    if not config["enable"]:
        return False, None
    for top, bottom, dt in candidate_pairs(clusters, frame):
        bits, passed = decisions(config, top, bottom, dt)
        if passed:
            error = top.align_error | bottom.align_error
            return True, pair_record(instance, bits, dt, top.slot, bottom.slot, frame, error)
    return False, None

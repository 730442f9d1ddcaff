"""Model arithmetic against independent formulations"""

import itertools
import math
import os
import random
import sys
from decimal import Decimal, getcontext
from fractions import Fraction

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from build import BUILDS, RESET_PIN_DELAY, Build, cluster_record, cluster_seed_from_record, link_record, split_link_record  # noqa: E402
from clusters import Cluster, calibrate, compact, find_seeds, pde_pass  # noqa: E402
from hodo import layer_hits, persistent  # noqa: E402
from multcalib import MultCalib, Pulser, lfsr_step  # noqa: E402
from pair import PairCluster, candidate_pairs, decisions, edist_pass  # noqa: E402
from position import (  # noqa: E402
    ANGLE_LIMIT, RADIUS_MAX, XY_MAX, XY_MIN, Position, default_columns, default_rows, float_position,
    line_sums, position, position_records, reciprocal, split_position_records, weighted_sums)


def calibrate_exact(raw, pedestal, gain, nsamples):
    value = Fraction((16 * raw - pedestal * nsamples) * gain, 65536)
    return min(max(round(value), 1), 8191)


# Calibration
def test_calibration_random():
    rng = random.Random(1)
    for _ in range(20000):
        raw = rng.randrange(1 << 16)
        pedestal = rng.randrange(1 << 16)
        gain = rng.randrange(1 << 15)
        nsamples = rng.randrange(1 << 7)
        assert calibrate(raw, pedestal, gain, nsamples) == calibrate_exact(raw, pedestal, gain, nsamples)


def test_calibration_ties_and_corners():
    rng = random.Random(2)
    checked = 0
    for gain in (1, 2, 4096, 8192, 0x7FFF, 0x4000, 3):
        for nsamples in (0, 1, 4, 127):
            for pedestal in (0, 1, 0xFFFF, 800):
                for raw in (0, 1, 0xFFFF, 0x8000, 512 + pedestal * nsamples // 16):
                    if raw > 0xFFFF:
                        continue
                    assert calibrate(raw, pedestal, gain, nsamples) == calibrate_exact(raw, pedestal, gain, nsamples)
                    checked += 1
    ties = 0
    while ties < 2000:
        raw = rng.randrange(1 << 16)
        gain = rng.choice([2, 4, 8, 16, 4096, 2048, 6144])
        nsamples = rng.randrange(1 << 7)
        pedestal = rng.randrange(1 << 16)
        product = (16 * raw - pedestal * nsamples) * gain
        if product % 65536 != 32768:
            continue
        ties += 1
        expected = calibrate_exact(raw, pedestal, gain, nsamples)
        assert calibrate(raw, pedestal, gain, nsamples) == expected
    assert checked > 100


def test_calibration_clamp():
    assert calibrate(0, 0xFFFF, 0x7FFF, 127) == 1
    assert calibrate(0xFFFF, 0, 0x7FFF, 0) == 8191
    assert calibrate(0, 0, 4096, 1) == 1


# Position-dependent threshold
def test_pde_against_fractions():
    rng = random.Random(3)
    for _ in range(20000):
        coefficients = [rng.randrange(-(1 << 31), 1 << 31) for _ in range(4)]
        x = rng.choice([v for v in range(-31, 32) if v != 0])
        energy = rng.randrange(1 << 17)
        threshold = sum(Fraction(c, 65536) * x ** n for n, c in enumerate(coefficients))
        assert pde_pass(energy, x, coefficients) == (energy >= threshold)


def test_pde_exact_boundary():
    rng = random.Random(4)
    for _ in range(2000):
        x = rng.choice([v for v in range(-31, 32) if v != 0])
        energy = rng.randrange(1, 1 << 17)
        c1, c2, c3 = (rng.randrange(-(1 << 12), 1 << 12) for _ in range(3))
        c0 = energy * 65536 - (c1 * x + c2 * x * x + c3 * x ** 3)
        if not -(1 << 31) <= c0 < 1 << 31:
            continue
        assert pde_pass(energy, x, [c0, c1, c2, c3])
        assert not pde_pass(energy, x, [c0 + 1, c1, c2, c3])


# Seed rule
TINY = Build("tiny", 5, 4, 2, 1, 1, 8, 8, 8, 32, 2, 4, 8)


def brute_seeds(build, energies, candidate, window, threshold):
    k = min(window, 4)
    frames = range(candidate - k, candidate + k + 1)

    def energy(frame, col, row):
        grid = energies.get(frame)
        return 0 if grid is None else int(grid[build.crystal(col, row)])

    def key(frame, col, row):
        return (energy(frame, col, row), -frame, -build.crystal(col, row))

    def neighbours(col, row):
        for dc, dr in itertools.product((-1, 0, 1), repeat=2):
            c, r = col + dc, row + dr
            if 0 <= c < build.cols and 0 <= r < build.rows and build.is_top(r) == build.is_top(row):
                yield c, r

    seeds = []
    for col in range(build.cols):
        for row in range(build.rows):
            e = energy(candidate, col, row)
            if e == 0 or e < threshold:
                continue
            mine = key(candidate, col, row)
            beaten = False
            for c, r in neighbours(col, row):
                for f in frames:
                    if energy(f, c, r) and key(f, c, r) > mine:
                        beaten = True
            if beaten:
                continue
            total = 0
            hits = 0
            for c, r in neighbours(col, row):
                hit_keys = [key(f, c, r) for f in frames if energy(f, c, r)]
                if hit_keys:
                    total += max(hit_keys)[0]
                    hits += 1
            seeds.append((build.crystal(col, row), total, hits))
    return sorted(seeds)


@pytest.mark.parametrize("window", [0, 1, 2, 4, 7])
def test_seed_rule_brute_force(window):
    rng = random.Random(10 + window)
    for trial in range(300):
        energies = {}
        for frame in range(0, 9):
            if rng.random() < 0.1:
                continue
            grid = np.array([rng.choice([0, 0, 0, 5, 5, 9, 9, 12]) for _ in range(TINY.num_xtals)])
            energies[frame] = grid
        threshold = rng.choice([0, 5, 9, 10])
        got = find_seeds(TINY, energies, 4, window, threshold)
        assert got == brute_seeds(TINY, energies, 4, window, threshold), f"trial {trial}"


def test_equal_neighbours_give_one_seed():
    energies = {4: np.zeros(TINY.num_xtals, dtype=np.int64)}
    for row in (0, 1):
        for col in (1, 2):
            energies[4][TINY.crystal(col, row)] = 50
    seeds = find_seeds(TINY, energies, 4, 0, 10)
    assert [s[0] for s in seeds] == [TINY.crystal(1, 0)]
    energies[5] = energies[4].copy()
    assert len(find_seeds(TINY, energies, 5, 1, 10)) == 0
    assert len(find_seeds(TINY, energies, 4, 1, 10)) == 1


def test_no_two_seeds_share_a_neighbourhood():
    rng = random.Random(20)
    for _ in range(100):
        energies = {f: np.array([rng.choice([0, 3, 3, 8]) for _ in range(TINY.num_xtals)]) for f in range(12)}
        window = rng.randrange(5)
        seeds = {t: find_seeds(TINY, energies, t, window, 1) for t in range(window, 12 - window)}
        for (t1, s1), (t2, s2) in itertools.combinations(seeds.items(), 2):
            if abs(t1 - t2) > window:
                continue
            for a, _, _ in s1:
                for b, _, _ in s2:
                    ca, ra = TINY.position(a)
                    cb, rb = TINY.position(b)
                    near = abs(ca - cb) <= 1 and abs(ra - rb) <= 1 and TINY.is_top(ra) == TINY.is_top(rb)
                    assert not near


# Compact and records
def test_compact_keeps_first_four_and_counts_the_rest():
    build = BUILDS["small"]
    seeds = [(build.crystal(col, 5), 100, 1) for col in range(0, 24, 2)]
    seeds += [(build.crystal(col, 1), 100, 1) for col in (3, 9)]
    halves, excess = compact(build, sorted(seeds), 7, 0)
    assert excess == {1: 8, 0: 0}
    assert [c.crystal for c in halves[1]] == [build.crystal(col, 5) for col in (0, 2, 4, 6)]
    assert all(c.overflow for c in halves[1]) and not any(c.overflow for c in halves[0])


def test_record_fields():
    build = BUILDS["large"]
    for col, row in ((0, 0), (30, 7), (31, 8), (61, 15)):
        cluster = Cluster(0x1234, build.crystal(col, row), 70000, 9, 1, 1)
        word = cluster_record(build, cluster)
        assert word >> 55 == 0x0D2
        assert word >> 42 & 0x1FFF == 8191
        assert cluster_seed_from_record(build, word) == (col, row)
        assert word & 0x3FF == 0x234 and word >> 14 & 0xFFFF == 0x1234
    assert build.x_of(30) == -1 and build.x_of(31) == 1
    assert split_link_record(link_record(0x1FF, 2, 1, 3, 0xBEEF)) == (0xFF, 2, 1, 3, 0xBEEF)


# Position
POSITION_MM = 0.05
ANGLE_DEGREES = 0.005


def check_position(sx, sy, energy, worst):
    pos = position(sx, sy, energy)
    x, y, radius, angle = float_position(sx, sy, energy)
    errors = (abs(pos.x / 64 - x), abs(pos.y / 64 - y), abs(pos.radius / 64 - radius),
              abs(pos.angle / 256 - angle))
    for k, error in enumerate(errors):
        worst[k] = max(worst[k], error)
    return errors


def test_reciprocal_every_energy():
    worst = 0.0
    for energy in range(1, 1 << 17):
        r, p = reciprocal(energy)
        worst = max(worst, abs(r * energy / 2.0 ** (22 + p) - 1.0))
    assert worst < 2e-6


@pytest.mark.parametrize("name", ["small", "large"])
def test_position_every_seed_against_float64(name):
    build = BUILDS[name]
    rng = random.Random(30)
    worst = [0.0] * 4
    geometries = [(default_columns(build), default_rows(build))]
    for _ in range(3):
        columns = sorted(rng.randrange(-32768, 32768) for _ in range(build.cols))
        rows = (sorted(rng.randrange(-32768, 0) for _ in range(build.half_rows))
                + sorted(rng.randrange(1, 32768) for _ in range(build.half_rows)))
        geometries.append((columns, rows))
    for columns, rows in geometries:
        for crystal in range(build.num_xtals):
            col, row = build.position(crystal)
            top = build.is_top(row)
            for spread in range(4):
                grid = np.zeros(build.num_xtals, dtype=np.int64)
                for dc in (-1, 0, 1):
                    for dr in (-1, 0, 1):
                        c, r = col + dc, row + dr
                        if 0 <= c < build.cols and 0 <= r < build.rows and build.is_top(r) == top:
                            grid[build.crystal(c, r)] = rng.randrange(1, 8192) if spread else 0
                grid[crystal] = rng.randrange(1, 8192)
                colsum, rowsum = line_sums(build, {0: grid}, 0, 0, crystal)
                energy = sum(colsum)
                assert energy == sum(rowsum)
                sx, sy = weighted_sums(build, columns, rows, col, row, colsum, rowsum)
                check_position(sx, sy, energy, worst)
    print(f"worst errors, {name}: x {worst[0]:.4f} mm, y {worst[1]:.4f} mm, radius {worst[2]:.4f} mm, "
          f"angle {worst[3]:.5f} degrees")
    assert max(worst[:3]) <= POSITION_MM and worst[3] <= ANGLE_DEGREES


def test_position_extremes():
    worst = [0.0] * 4
    for energy in (1, 2, 3, 255, 256, 8191, 65535, 65536, (1 << 17) - 1):
        for x_mm, y_mm in ((2047, 2047), (-2048, 2047), (0.0625, 2047), (2047, -0.0625), (0.0625, -0.0625),
                           (0, 17.5), (-457.5, -17.5), (1, 0.0625)):
            sx = int(x_mm * 16) * energy
            sy = int(y_mm * 16) * energy
            check_position(sx, sy, energy, worst)
    assert max(worst[:3]) <= POSITION_MM and worst[3] <= ANGLE_DEGREES
    pos = position(0, 0, 100)
    assert (pos.x, pos.y, pos.radius, pos.angle) == (0, 0, 0, 0)


# Position and polar records, built here from bit strings
def bits(value, width):
    return format(value & ((1 << width) - 1), f"0{width}b")


def records_from_bits(pos):
    xy = "011011000" + bits(pos.x, 18) + bits(pos.y, 18) + "0" * 19
    polar = "011011001" + bits(pos.radius, 18) + bits(pos.angle, 16) + "0" * 21
    assert len(xy) == len(polar) == 64
    return [int(xy, 2), int(polar, 2)]


def test_position_records_layout():
    rng = random.Random(40)
    cases = [(x, y, r, a) for x in (XY_MIN, -1, 0, 1, XY_MAX) for y in (XY_MIN, -1, 0, XY_MAX)
             for r in (0, 1, RADIUS_MAX) for a in (-ANGLE_LIMIT, -1, 0, 1, ANGLE_LIMIT)]
    cases += [(rng.randint(XY_MIN, XY_MAX), rng.randint(XY_MIN, XY_MAX), rng.randint(0, RADIUS_MAX),
               rng.randint(-ANGLE_LIMIT, ANGLE_LIMIT)) for _ in range(5000)]
    for x, y, radius, angle in cases:
        pos = Position(0, 0, x, y, radius, angle)
        words = position_records(pos)
        assert words == records_from_bits(pos)
        assert split_position_records(*words) == (x, y, radius, angle)


def test_position_records_keep_full_precision():
    rng = random.Random(41)
    worst = [0.0] * 4
    for _ in range(20000):
        energy = rng.randrange(1, 1 << 17)
        sx = rng.randrange(-2047 * 16, 2047 * 16) * energy + rng.randrange(energy)
        sy = rng.randrange(-2047 * 16, 2047 * 16) * energy + rng.randrange(energy)
        pos = position(sx, sy, energy)
        x, y, radius, angle = split_position_records(*position_records(pos))
        assert (x, y, radius, angle) == (pos.x, pos.y, pos.radius, pos.angle)
        exact = float_position(sx, sy, energy)
        for k, (field, scale) in enumerate(zip((x, y, radius, angle), (64, 64, 64, 256))):
            worst[k] = max(worst[k], abs(field / scale - exact[k]))
    assert max(worst[:3]) <= POSITION_MM and worst[3] <= ANGLE_DEGREES


@pytest.mark.parametrize("name,row_words,ring_words", [("large", 40, 81920), ("small", 32, 65536),
                                                       ("formal", 32, 256)])
def test_frame_fits_row(name, row_words, ring_words):
    build = BUILDS[name]
    assert (build.row_words, build.ring_words) == (row_words, ring_words)
    clusters = 2 * 4 * 3
    most = clusters + 2 * build.num_singles + build.num_pairs + 2
    assert most <= build.row_words


# Energy-distance against rational and decimal arithmetic
def edist_rational(factor, threshold, energy, sx, sy):
    distance = threshold - energy
    if distance <= 0:
        return True
    radius_squared = Fraction(sx * sx + sy * sy, 256 * energy * energy)
    return Fraction(factor, 256) ** 2 * radius_squared >= distance * distance


def edist_decimal(factor, threshold, energy, sx, sy):
    getcontext().prec = 80
    radius = (Decimal(sx * sx + sy * sy)).sqrt() / (16 * energy)
    return Decimal(energy) + radius * Decimal(factor) / 256 - Decimal(threshold)


def test_edist_boundary_case():
    assert edist_pass(1024, 300, 100, 48000, 64000)
    assert not edist_pass(1024, 301, 100, 48000, 64000)
    assert edist_pass(1024, 299, 100, 48000, 64000)
    assert not edist_pass(1023, 300, 100, 48000, 64000)
    assert not edist_pass(1024, 300, 99, 99 * 480, 99 * 640)
    assert edist_pass(1024, 300, 101, 101 * 480, 101 * 640)
    assert not edist_pass(1024, 300, 100, 100 * 479, 100 * 640)
    assert edist_pass(1024, 300, 100, 100 * 481, 100 * 640)


def test_edist_random_against_fractions():
    rng = random.Random(40)
    near = 0
    for trial in range(20000):
        energy = rng.randrange(1, 1 << 17)
        sx = rng.randrange(-(1 << 15), 1 << 15) * energy // rng.choice([1, 1, 3, 7])
        sy = rng.randrange(-(1 << 15), 1 << 15) * energy // rng.choice([1, 1, 3, 7])
        factor = rng.randrange(1 << 16)
        threshold = rng.randrange(1 << 17)
        if trial % 4 == 0:
            # Pick the threshold next to the real boundary
            margin = edist_decimal(factor, 0, energy, sx, sy)
            threshold = min(max(int(margin) + rng.randint(-1, 1), 0), (1 << 17) - 1)
            near += 1
        got = edist_pass(factor, threshold, energy, sx, sy)
        assert got == edist_rational(factor, threshold, energy, sx, sy)
        value = edist_decimal(factor, threshold, energy, sx, sy)
        if abs(value) > Decimal(10) ** -40:
            assert got == (value >= 0)
    assert near > 1000


# Pair formation
def test_pair_formation_full_load():
    clusters = {}
    for frame in range(10):
        for top in (0, 1):
            clusters[(frame, top)] = [PairCluster(frame, s, 100, 3, 0, 0, 0, 0) for s in range(4)]
    pairs = candidate_pairs(clusters, 8)
    assert len(pairs) == 144
    assert sum(1 for _, _, dt in pairs if dt == 0) == 16
    keys = {(t.frame, t.slot, b.frame, b.slot) for t, b, _ in pairs}
    assert len(keys) == 144
    assert all(max(t.frame, b.frame) == 8 and abs(t.frame - b.frame) <= 4 for t, b, _ in pairs)
    formed = set()
    for frame in range(4, 10):
        formed |= {(t.frame, t.slot, b.frame, b.slot) for t, b, _ in candidate_pairs(clusters, frame)}
    expected = {(ft, st, fb, sb) for ft in range(10) for fb in range(10) for st in range(4) for sb in range(4)
                if abs(ft - fb) <= 4 and max(ft, fb) >= 4}
    assert formed == expected


def test_pair_window_and_lower_energy_cluster():
    config = {"enable": 1, "sum_en": 0, "diff_en": 0, "edist_en": 1, "coplanar_en": 0, "emin": 0,
              "emax": (1 << 17) - 1, "nmin": 0, "sum_min": 0, "sum_max": (1 << 18) - 1,
              "diff_max": (1 << 17) - 1, "edist_f": 1024, "edist_threshold": 300, "coplanar_max": 0,
              "window": 2}
    low = PairCluster(0, 0, 100, 1, 48000, 64000, 0, 0)
    high = PairCluster(0, 0, 1000, 1, 0, 0, 0, 0)
    assert decisions(config, low, high, 2) == (0b11111, True)
    assert decisions(config, low, high, 3) == (0b11111, False)
    far = PairCluster(0, 0, 100, 1, 0, 0, 0, 0)
    assert decisions(config, low, far, 0)[0] >> 3 & 1 == 1
    assert decisions(config, far, low, 0)[0] >> 3 & 1 == 0
    config["window"] = 7
    assert decisions(config, low, high, 4)[1] and not decisions(config, low, high, 5)[1]


# Hodoscope
def test_hodo_hit_rule_brute_force():
    rng = random.Random(50)
    for _ in range(3000):
        tiles = rng.randrange(1, 13)
        values = [rng.choice([0, 0, 1, 5, 10, 20, 8191]) for _ in range(tiles)]
        hit_threshold = rng.choice([0, 1, 5, 10])
        tile_threshold = rng.choice([0, 10, 15, 20, 30, 16382])
        got = layer_hits(values, hit_threshold, tile_threshold)
        for t in range(tiles):
            def v(k):
                return values[k] if 0 <= k < tiles and values[k] >= max(hit_threshold, 1) else 0
            sums = [v(t), v(t - 1) + v(t), v(t) + v(t + 1)]
            assert got[t] == (v(t) > 0 and any(s >= tile_threshold for s in sums))


def test_hodo_persistency():
    hits = {10: {3}, 12: {4}}
    assert persistent(hits, 10, 0) == {3}
    assert persistent(hits, 11, 0) == set()
    assert persistent(hits, 17, 7) == {3, 4}
    assert persistent(hits, 18, 7) == {4}
    assert persistent(hits, 19, 7) == {4} and persistent(hits, 20, 7) == set()


# Pulser and cosmic coincidence
def gf2_matrix_multiply(a, b):
    """Product of two 32x32 matrices over GF(2), each a list of column bit masks"""
    result = []
    for column in b:
        value = 0
        for k in range(32):
            if column >> k & 1:
                value ^= a[k]
        result.append(value)
    return result


def gf2_matrix_power(matrix, exponent):
    result = [1 << k for k in range(32)]
    while exponent:
        if exponent & 1:
            result = gf2_matrix_multiply(result, matrix)
        matrix = gf2_matrix_multiply(matrix, matrix)
        exponent >>= 1
    return result


def test_lfsr_period():
    # The step is linear, so its period is the order of its matrix
    step = [lfsr_step(1 << k) for k in range(32)]
    identity = [1 << k for k in range(32)]
    period = (1 << 32) - 1
    assert gf2_matrix_power(step, period) == identity
    for prime in (3, 5, 17, 257, 65537):
        assert gf2_matrix_power(step, period // prime) != identity
    state = 1
    for _ in range(1000):
        state = lfsr_step(state)
        assert state != 0


def test_pulser_periodic_against_arithmetic():
    rng = random.Random(60)
    for step in (1 << 28, 0, 1, (1 << 32) - 1, 0x12345678, rng.randrange(1 << 32)):
        pulser = Pulser()
        config = {"step": step, "random": 0}
        for n in range(1, 3000):
            expected = (n * step) >> 32 != ((n - 1) * step) >> 32
            assert pulser.step(config) == expected
    pulser = Pulser()
    fired = [n for n in range(64) if pulser.step({"step": 1 << 28, "random": 0})]
    assert fired == [15, 31, 47, 63]


def test_cosmic_window():
    config = {"cosmic_threshold": 10, "cosmic_top_en": 1, "cosmic_bottom_en": 1, "cosmic_window": 256,
              "pulser": {"step": 0, "random": 0}}
    unit = MultCalib()
    for frame in range(1000, 1260):
        aux = {}
        if frame == 1000:
            aux = {1: 10}
        if frame in (1256, 1257):
            aux = {2: 500}
        unit.release(frame, aux, config, [])
    assert unit.cosmic_source(1256, config)
    assert not unit.cosmic_source(1257, config)
    assert not unit.cosmic_source(1000, config)
    config["cosmic_window"] = 300
    assert not unit.cosmic_source(1257, config)
    config["cosmic_top_en"] = 0
    assert unit.cosmic_source(1257, config) and not unit.cosmic_source(1000, config)


# Link checker and buffer, with link 0 enabled at unit gain so that a hit's energy is its raw value
import links  # noqa: E402
import regs  # noqa: E402
from build import FLUSHED, INCOMPLETE, LATE, OVERFLOW, PROTOCOL, UNLOCKED  # noqa: E402
from tct_model import Stimulus, Transfer, run_model  # noqa: E402

LINK_SYNC_CYCLE = 40
LINK_SYNC_FRAME = 1000
LINK_ALIGN = 48
LINK_FIRST = 1100


def release_cycle(frame):
    return LINK_SYNC_CYCLE + 2 * (frame - LINK_SYNC_FRAME + LINK_ALIGN)


def early_cycle(frame):
    return release_cycle(frame - 65) - 10


def latest_cycle(frame):
    return release_cycle(frame) - 11


def run_link_zero(placed, lead, last_frame=LINK_FIRST + 60, transfers=()):
    """Link 0 sends every frame as one empty record, except the frames placed as (first cycle, hits)"""
    stim = Stimulus(cycles=release_cycle(last_frame) + 60)
    stim.sync = [(LINK_SYNC_CYCLE, LINK_SYNC_FRAME)]
    for channel in range(16):
        stim.apb.append(Transfer(RESET_PIN_DELAY + 3 * channel, True, regs.CAL_TABLE + 4 * channel, 1 << 31 | 4096 << 16))
    stim.apb.append(Transfer(60, True, regs.COMMIT, 1))
    stim.apb += [Transfer(cycle, True, address, data) for cycle, address, data in transfers]
    for link in range(BUILDS["small"].num_links):
        stim.links.append((45, link, link_record(LINK_SYNC_FRAME, 3, 0, 0, LINK_SYNC_FRAME)))
        free = 46
        for frame in range(LINK_SYNC_FRAME, last_frame + 40):
            if link == 0 and frame in placed:
                start, hits = placed[frame]
                assert start >= free, f"frame {frame} cannot start in cycle {start}"
                records = [link_record(frame, 0, i == len(hits) - 1, c, raw) for i, (c, raw) in enumerate(hits)]
                records = records or [link_record(frame, 1, 1, 0, 0)]
            else:
                start = max(free, release_cycle(frame) - 2 * (lead if link == 0 else 30))
                records = [link_record(frame, 1, 1, 0, 0)]
            for k, word in enumerate(records):
                stim.links.append((start + k, link, word))
            free = start + len(records)
    stim.links.sort(key=lambda item: (item[0], item[1]))

    outcome = {}
    original = links.Link.release

    def release(link, model, cycle, frame):
        mark, hits, aux = original(link, model, cycle, frame)
        if link.index == 0:
            outcome[frame] = (mark, dict(hits))
        return mark, hits, aux

    links.Link.release = release
    try:
        model = run_model("small", stim, verbose=False)
    finally:
        links.Link.release = original
    counts = [model.final_counters[regs.LINK_COUNT + 4 * k] for k in range(regs.NUM_LINK_COUNTERS)]
    return outcome, counts


def full_frames(first, count, start):
    placed = {}
    for k in range(count):
        placed[first + k] = (start + 16 * k, [(c, 100 + 16 * k + c) for c in range(16)])
    return placed


def test_link_burst_ends_at_latest_arrival():
    start = latest_cycle(LINK_FIRST + 7) - 127
    outcome, counts = run_link_zero(full_frames(LINK_FIRST, 8, start), lead=63)
    assert counts[:UNLOCKED] == [0] * UNLOCKED and counts[UNLOCKED + 1:] == [0]
    for k in range(8):
        mark, hits = outcome[LINK_FIRST + k]
        assert not mark
        assert hits == {c: 100 + 16 * k + c for c in range(16)}


def test_link_overflow_of_nine_frames():
    start = latest_cycle(LINK_FIRST + 8) - 143
    outcome, counts = run_link_zero(full_frames(LINK_FIRST, 9, start), lead=70)
    assert counts[OVERFLOW] == 10 and counts[INCOMPLETE] == 1 and counts[LATE] == 0
    assert all(not outcome[LINK_FIRST + k][0] for k in range(8))
    mark, hits = outcome[LINK_FIRST + 8]
    assert mark and sorted(hits) == list(range(10, 16))


def test_link_early_limit():
    placed = {LINK_FIRST: (early_cycle(LINK_FIRST), [(3, 500), (9, 200)]),
              LINK_FIRST + 20: (early_cycle(LINK_FIRST + 20) - 1, [(3, 500), (9, 200)])}
    outcome, counts = run_link_zero(placed, lead=70)
    assert outcome[LINK_FIRST] == (False, {3: 500, 9: 200})
    assert outcome[LINK_FIRST + 20] == (True, {9: 200})
    assert counts[PROTOCOL] == 1 and counts[INCOMPLETE] == 1 and counts[LATE] == 0


def test_link_latest_arrival():
    placed = {LINK_FIRST: (latest_cycle(LINK_FIRST) - 1, [(3, 500), (9, 200)]),
              LINK_FIRST + 20: (latest_cycle(LINK_FIRST + 20), [(3, 500), (9, 200)])}
    outcome, counts = run_link_zero(placed, lead=30)
    assert outcome[LINK_FIRST] == (False, {3: 500, 9: 200})
    assert outcome[LINK_FIRST + 20] == (True, {3: 500})
    assert counts[LATE] == 1 and counts[INCOMPLETE] == 1 and counts[PROTOCOL] == 0


def test_link_realignment_flush():
    # ALIGN_DELAY 48 to 40 committed in cycle 355 gives C = 1182, released in cycle 500 (T_C)
    commit_frame = 1182
    release_c = release_cycle(commit_frame)
    frame_g = commit_frame + 60
    transfers = [(350, regs.ALIGN_DELAY, 40), (354, regs.COMMIT, 1)]
    placed = {f: (early_cycle(f), []) for f in range(commit_frame + 1, frame_g)}
    placed[frame_g] = (release_c - 9, [(2, 3000), (5, 4000)])
    outcome, counts = run_link_zero(placed, lead=70, last_frame=frame_g + 20, transfers=transfers)
    assert outcome[frame_g] == (True, {5: 4000})
    assert counts[FLUSHED] == 1
    assert all(f not in outcome for f in range(commit_frame + 1, commit_frame + 9))
    assert commit_frame in outcome and commit_frame + 9 in outcome


def run_link_plan(index, records, after=None, last_frame=LINK_FIRST + 60, build_name="small", lead=30):
    """Link index sends the frames of records as given and every other frame as one empty record, each
    frame followed by the words of after, and every other link sends empty frames"""
    build = BUILDS[build_name]
    after = after or {}
    stim = Stimulus(cycles=release_cycle(last_frame) + 60)
    stim.sync = [(LINK_SYNC_CYCLE, LINK_SYNC_FRAME)]
    enabled = [c for c in range(16) if build.channel_enabled_by_geometry(index, c)]
    for k, channel in enumerate(enabled):
        entry = 16 * index + channel
        stim.apb.append(Transfer(RESET_PIN_DELAY + 3 * k, True, regs.CAL_TABLE + 4 * entry, 1 << 31 | 4096 << 16))
    stim.apb.append(Transfer(60, True, regs.COMMIT, 1))
    for link in range(build.num_links):
        stim.links.append((45, link, link_record(LINK_SYNC_FRAME, 3, 0, 0, LINK_SYNC_FRAME)))
        free = 46
        for frame in range(LINK_SYNC_FRAME, last_frame + 40):
            words = [link_record(frame, 1, 1, 0, 0)]
            if link == index:
                words = records.get(frame, words) + after.get(frame, [])
            start = max(free, release_cycle(frame) - 2 * (lead if link == index else 30))
            for k, word in enumerate(words):
                stim.links.append((start + k, link, word))
            free = start + len(words)
    stim.links.sort(key=lambda item: (item[0], item[1]))

    outcome = {}
    original = links.Link.release

    def release(link, model, cycle, frame):
        mark, hits, aux = original(link, model, cycle, frame)
        if link.index == index:
            outcome[frame] = (mark, dict(hits), dict(aux))
        return mark, hits, aux

    links.Link.release = release
    try:
        model = run_model(build_name, stim, verbose=False)
    finally:
        links.Link.release = original
    base = regs.LINK_COUNT + 0x20 * index
    counts = [model.final_counters[base + 4 * k] for k in range(regs.NUM_LINK_COUNTERS)]
    return outcome, counts


def link_counts(**named):
    names = ["LATE", "MISSING", "DUPLICATE", "INCOMPLETE", "PROTOCOL", "OVERFLOW", "UNLOCKED", "FLUSHED"]
    return [named.get(name, 0) for name in names]


@pytest.mark.parametrize("index, kind, channel", [(0, 0, 3), (12, 2, 0), (13, 2, 2)])
def test_link_relock_revisits_stored_frames(index, kind, channel):
    # A record of F + 5 is stored, a sync record relocks the link to F, and F to F + 5 follow
    first = LINK_FIRST + 10
    after = {first - 1: [link_record(first + 5, kind, 1, channel, 700),
                         link_record(first, 3, 0, 0, first)]}
    records = {first + k: [link_record(first + k, kind, 1, channel, 100 + k)] for k in range(6)}
    outcome, counts = run_link_plan(index, records, after)
    stored = 1 if kind == 0 else 2
    for k in range(5):
        assert outcome[first + k][0]
        assert not outcome[first + k][stored]
    assert outcome[first + 5][0] and outcome[first + 5][stored] == {channel: 700}
    assert not outcome[first + 6][0] and not outcome[first - 1][0]
    assert counts == link_counts(DUPLICATE=6, INCOMPLETE=6, PROTOCOL=1)


def test_link_relock_to_the_same_frame():
    # Frame F is sent again after a sync record that announces F, with a hit on another channel
    first = LINK_FIRST + 10
    records = {first: [link_record(first, 0, 1, 3, 400)]}
    after = {first: [link_record(first, 3, 0, 0, first), link_record(first, 0, 1, 5, 300)]}
    outcome, counts = run_link_plan(0, records, after)
    assert outcome[first] == (True, {3: 400}, {})
    assert not outcome[first + 1][0]
    assert counts == link_counts(DUPLICATE=1, INCOMPLETE=1, PROTOCOL=1)


def test_link_relock_forward_revisits_nothing():
    # A sync record skips F to F + 2, and the frames after them are stored as usual
    first = LINK_FIRST + 10
    after = {first - 1: [link_record(first + 3, 3, 0, 0, first + 3)]}
    records = {first + k: [] for k in range(3)}
    records.update({first + k: [link_record(first + k, 0, 1, 3, 100 + k)] for k in range(3, 6)})
    outcome, counts = run_link_plan(0, records, after)
    for k in range(3):
        assert outcome[first + k] == (True, {}, {})
    for k in range(3, 6):
        assert outcome[first + k] == (False, {3: 100 + k}, {})
    assert counts == link_counts(MISSING=3, PROTOCOL=1)


def test_link_overflow_drop_leaves_its_channel_free():
    # Nine full frames and a second hit on channel 0 of the ninth, sent once entries of the first are free
    placed = full_frames(LINK_FIRST, 9, latest_cycle(LINK_FIRST + 8) - 144)
    start, hits = placed[LINK_FIRST + 8]
    placed[LINK_FIRST + 8] = (start, hits + [(0, 999)])
    outcome, counts = run_link_zero(placed, lead=70)
    mark, hits = outcome[LINK_FIRST + 8]
    assert mark and hits == {0: 999, **{c: 100 + 128 + c for c in range(11, 16)}}
    assert counts == link_counts(OVERFLOW=11, INCOMPLETE=1)


def test_link_stores_after_a_quiet_spell():
    # A hit and an aux record stored up to F, then empty frames for more than 2^15 frames, then again
    first = LINK_FIRST
    spell = 32768 + 5
    frames = list(range(first, first + 4)) + list(range(first + 4 + spell, first + 8 + spell))
    records = {f: [link_record(f, 0, 0, 3, 200 + f % 100), link_record(f, 2, 1, 0, 300 + f % 100)]
               for f in frames}
    outcome, counts = run_link_plan(1, records, last_frame=frames[-1] + 10, build_name="formal")
    for f in frames:
        assert outcome[f] == (False, {3: 200 + f % 100}, {0: 300 + f % 100})
    assert counts == link_counts()


def test_position_generated_showers_against_float64():
    rng = random.Random(31)
    worst = [0.0] * 4
    for name in ("large", "small"):
        build = BUILDS[name]
        geometries = [(default_columns(build), default_rows(build))]
        columns = sorted(rng.randrange(-32768, 32768) for _ in range(build.cols))
        rows = (sorted(rng.randrange(-32768, 0) for _ in range(build.half_rows))
                + sorted(rng.randrange(1, 32768) for _ in range(build.half_rows)))
        geometries.append((columns, rows))
        for _ in range(25000):
            columns, rows = rng.choice(geometries)
            col, row = rng.randrange(build.cols), rng.randrange(build.rows)
            top = build.is_top(row)
            energy = math.exp(rng.uniform(math.log(150), math.log(60000)))
            spread = rng.uniform(0.3, 1.2)
            colsum = [0, 0, 0]
            rowsum = [0, 0, 0]
            for dc in (-1, 0, 1):
                for dr in (-1, 0, 1):
                    c, r = col + dc, row + dr
                    if not (0 <= c < build.cols and 0 <= r < build.rows) or build.is_top(r) != top:
                        continue
                    share = int(energy * math.exp(-(dc * dc + dr * dr) / (2 * spread * spread)) / 3)
                    share = min(share + rng.randint(0, 20), 8191)
                    if dc == 0 and dr == 0:
                        share = max(share, 1)
                    colsum[dc + 1] += share
                    rowsum[dr + 1] += share
            total = sum(colsum)
            sx, sy = weighted_sums(build, columns, rows, col, row, colsum, rowsum)
            check_position(sx, sy, total, worst)
    print(f"worst errors over 100,000 showers: x {worst[0]:.4f} mm, y {worst[1]:.4f} mm, "
          f"radius {worst[2]:.4f} mm, angle {worst[3]:.5f} degrees")
    assert max(worst[:3]) <= POSITION_MM and worst[3] <= ANGLE_DEGREES


# Reset follows the pin four cycles late
def reset_run(sync):
    """Records on links 0 to 5 around the initial reset and a reset of five cycles from cycle 100"""
    stim = Stimulus(cycles=180)
    stim.resets = [(100, 5)]
    stim.sync = sync
    for link, cycle in enumerate((RESET_PIN_DELAY - 1, RESET_PIN_DELAY, 103, 104, 108, 109)):
        stim.links.append((cycle, link, link_record(0, 1, 1, 0, 0)))
    stim.links.sort()
    model = run_model("small", stim, verbose=False)
    unlocked = [model.final_counters[regs.LINK_COUNT + 0x20 * link + 4 * UNLOCKED] for link in range(6)]
    return model, unlocked


def test_reset_follows_pin():
    model, unlocked = reset_run([(101, 1234), (170, 2000)])
    assert (model.sync_cycle, model.sync_frame) == (170, 2000)
    assert unlocked == [0, 0, 0, 0, 0, 1]
    model, _ = reset_run([(108, 1234), (170, 2000)])
    assert (model.sync_cycle, model.sync_frame) == (170, 2000)
    model, unlocked = reset_run([(109, 1234)])
    assert (model.sync_cycle, model.sync_frame) == (109, 1234)
    assert unlocked == [0, 0, 0, 0, 0, 1]


def test_table_reads_right_after_writes():
    # Each read is set up in the cycle after the access phase of the write before it
    small = BUILDS["small"]
    writes = [regs.GEO_COL, regs.GEO_ROW, regs.HODO_MATCH, regs.HODO_RANGE]
    stim = Stimulus(cycles=200)
    stim.sync = [(150, 1000)]
    for k, address in enumerate(writes):
        stim.apb += [Transfer(100 + 4 * k, True, address, 0xFFFFFFFF), Transfer(102 + 4 * k, False, address, 0)]
    model = run_model("small", stim, verbose=False)
    reads = [t for t in model.apb_results if not t.write]
    assert [t.expect for t in reads] == ["0000ffff", "0000ffff", f"{(1 << small.tiles) - 1:08x}", "00003f3f"]
    assert not any(t.error for t in model.apb_results)


def test_reset_restores_committed_geometry():
    # GEO_COL 3 is committed, then a reset pulse of one cycle loads the defaults into both copies
    stim = Stimulus(cycles=800)
    stim.sync = [(40, 1000), (720, 2000)]
    stim.apb = [Transfer(60, True, regs.GEO_COL + 12, 0xFC18), Transfer(64, True, regs.COMMIT, 1),
                Transfer(300, False, regs.GEO_COL + 12, 0), Transfer(600, False, regs.GEO_COL + 12, 0)]
    stim.resets = [(400, 1)]
    model = run_model("small", stim, verbose=False)
    default = default_columns(BUILDS["small"])[3]
    assert model.reset_settings.geo_cols[3] == default and not model.commits
    assert [t.expect for t in model.apb_results[2:]] == ["0000fc18", f"{default & 0xFFFF:08x}"]


# Readout bounds and the busy rule
import readout  # noqa: E402
from check_accepts import compare_event  # noqa: E402
from types import SimpleNamespace  # noqa: E402


def readout_settings(latency, align_delay, before, after, word_limit=4095):
    return SimpleNamespace(latency=latency, align_delay=align_delay, before=before, after=after,
                           word_limit=word_limit)


def test_full_load_event_size_and_stream_rate():
    large, small = BUILDS["large"], BUILDS["small"]
    assert (large.full_frame_words, small.full_frame_words, BUILDS["formal"].full_frame_words) == (38, 32, 29)
    assert (readout.event_words(large, 2, 2), readout.event_words(small, 2, 2)) == (213, 166)
    assert (readout.frames_per_accept(large, 2, 2), readout.frames_per_accept(small, 2, 2)) == (109, 85)
    assert readout.events_ahead_allowed(large, 1024, 8, 2, 2) == 8
    assert readout.lone_header_cycles(1024, 8) == 2 * (1024 - 8) + 9


def test_full_load_window_loss():
    large = BUILDS["large"]
    assert not readout.lone_accept_complete(large, 1024, 8, 31, 31)

    # Frames F + 26 to F + 31 of a 63-frame window are lost with an empty queue, F + 25 is kept
    header = readout.lone_header_cycles(1024, 8)
    kept = [k for k in range(63) if readout.frame_complete(large, header, 31, k)]
    assert kept == list(range(57))

    # Every accept that enters the queue is complete at LATENCY 128 with five frames
    slowest = readout.lone_header_cycles(128, 8) + large.l1a_depth * readout.event_cycles(large, 2, 2, 5)
    assert readout.window_complete(large, slowest, 2, 2)


def test_busy_figures():
    large, small = BUILDS["large"], BUILDS["small"]
    s = readout_settings(1024, 8, 2, 2)
    assert readout.deadline(large, s) - readout.frame_bound(large, s) == 876
    assert (readout.event_bound(large, s) + 1) // 2 == 117 and (readout.event_bound(small, s) + 1) // 2 == 94

    # Every window up to 63 frames at LATENCY 360 or less, and BEFORE = AFTER = 13 at 1,024
    for latency in (16, 100, 287, 360):
        assert readout.window_bound_met(large, readout_settings(latency, 8, 31, 31))
    assert not readout.window_bound_met(large, readout_settings(361, 8, 31, 31))
    for side, met in ((12, True), (13, True), (14, False)):
        assert readout.window_bound_met(large, readout_settings(1024, 8, side, side)) == met
    assert (readout.queue_level(large), readout.queue_level(BUILDS["formal"])) == (12, 1)


def test_frame_bound_closed_form():
    for build in (BUILDS["large"], BUILDS["small"]):
        words = build.full_frame_words
        for side in (0, 1, 2, 12, 13, 20, 31):
            n = 2 * side + 1
            s = readout_settings(1024, 8, side, side)
            assert readout.frame_bound(build, s) == (words - 1) * n + 19

            # The frame that holds record WORD_LIMIT binds, or the last one below the limit
            for limit in (0, 1, words - 1, words, words + 1, 5 * words, 4095):
                s = readout_settings(1024, 8, side, side, limit)
                j = 0 if limit == 0 else min(n - 1, (limit - 1) // words)
                assert readout.frame_bound(build, s) == min(words * n, limit) - j + 18


def lost_frames(build, header_cycles, before, after):
    """Window frames, as offsets from F, that a lone full-load event loses by the bound of Full load"""
    n = before + after + 1
    first_lost = next((k for k in range(n) if not readout.frame_complete(build, header_cycles, before, k)), n)
    return [k - before for k in range(first_lost, n)]


def test_window_bound_per_frame_at_latency_max():
    large, small = BUILDS["large"], BUILDS["small"]
    oldest = readout.lone_header_cycles(1024 + 512, 8)
    newest = readout.lone_header_cycles(1024, 8)
    for side, met, lost_oldest, lost_newest in ((12, True, [], []), (13, True, [], []),
                                                (20, False, list(range(9, 21)), []),
                                                (31, False, list(range(-3, 32)), list(range(26, 32)))):
        s = readout_settings(1024, 8, side, side)
        assert readout.window_bound_met(large, s) == met
        assert lost_frames(large, oldest, side, side) == lost_oldest
        assert lost_frames(large, newest, side, side) == lost_newest

    # The small build misses the bound at 20 and 31, but a lone event for the newest frame is whole
    for side, met in ((12, True), (13, True), (20, False), (31, False)):
        s = readout_settings(1024, 8, side, side)
        assert readout.window_bound_met(small, s) == met
        assert lost_frames(small, newest, side, side) == []


def test_window_bound_keeps_a_lone_event_whole():
    for build in (BUILDS["large"], BUILDS["small"]):
        for latency in (16, 128, 287, 360, 512, 800, 1024):
            for align_delay in (8, 40, 88):
                oldest = readout.lone_header_cycles(latency + 512, align_delay)
                for side in range(32):
                    for before, after in ((side, side), (side, 0), (0, side)):
                        s = readout_settings(latency, align_delay, before, after)
                        if readout.window_bound_met(build, s):
                            assert lost_frames(build, oldest, before, after) == [], (build.name, latency, s)


def test_wait_bound_of_each_frame():
    s = readout_settings(16, 88, 2, 2)
    assert readout.wait_bound(s, 5000 - 16, 5000) == 2 * (2 + 30 + 88 - 16) + 16
    assert readout.wait_bound(readout_settings(1024, 8, 2, 2), 5000 - 1024, 5000) == 0

    # An accept ahead of the counter waits for frames not yet released
    s = readout_settings(1024, 8, 2, 2)
    assert readout.wait_bound(s, 5000 + 100, 5000) == 2 * (100 + 2 + 30 + 8) + 16
    assert readout.wait_bound(s, 5000 - 47, 5000) == 2
    assert readout.wait_bound(s, 5000 - 48, 5000) == 0

    # F - X wraps at 16 bits, so the frame number may be the 16-bit one from the port
    assert readout.frame_ahead(0xFFFF, 0x10005) == -6
    assert readout.frame_ahead(5000 + 32767, 5000) == 32767
    assert readout.frame_ahead(5000 + 32768, 5000) == -32768
    assert readout.wait_bound(s, 5000 + 32768, 5000) == 0


def test_drain_bound_steps():
    small = BUILDS["small"]
    s = readout_settings(16, 88, 2, 2)
    newest = (5000 - 16, 5000)
    rule_e, rule_r = readout.event_bound(small, s), readout.wait_bound(s, *newest)
    drain = readout.DrainBound()
    assert drain.update(False, False, newest, small, s) == rule_r + rule_e
    assert drain.update(False, False, None, small, s) == rule_r + rule_e - 1
    assert drain.update(False, True, None, small, s) == rule_r + rule_e - 1
    assert drain.update(False, False, newest, small, s) == rule_r + 2 * rule_e - 2
    assert drain.update(True, False, None, small, s) == 0
    assert drain.update(True, False, newest, small, s) == rule_r + rule_e
    drain.value = 1
    drain.update(False, False, None, small, s)
    drain.update(False, False, None, small, s)
    assert drain.value == 0

    # Each accept brings the wait bound of its own frame
    drain = readout.DrainBound()
    oldest = (5000 - 16 - 512, 5000)
    assert drain.update(False, False, oldest, small, s) == rule_e
    ahead = (5000 + 40, 5000)
    wait = 2 * (40 + 2 + 30 + 88) + 16
    assert drain.update(False, False, ahead, small, s) == max(rule_e - 1, wait) + rule_e


def test_switch_hold():
    small = BUILDS["small"]
    s = readout_settings(1024, 48, 2, 2)
    drain = readout.DrainBound()
    assert not drain.window_term(small, s)

    # Set in the switch cycle and the three after it, even with nothing to send
    drain.update(True, False, None, small, s, switched=True)
    for _ in range(3):
        assert drain.window_term(small, s)
        drain.update(True, False, None, small, s)
    assert drain.window_term(small, s)
    drain.update(True, False, None, small, s)
    assert not drain.window_term(small, s)

    # Kept while an event accepted earlier is in progress or an accept is taken
    drain = readout.DrainBound()
    for _ in range(4):
        drain.update(False, False, None, small, s, switched=not drain.hold)
    drain.update(False, False, None, small, s)
    assert drain.hold
    drain.update(True, False, (5000 - 1024, 5000), small, s)
    assert drain.hold
    drain.update(True, False, None, small, s)
    assert not drain.hold and not drain.window_term(small, s)

    # The formal build has the queue term alone
    drain.hold = True
    assert not drain.window_term(BUILDS["formal"], s)


def test_window_term_at_deadline():
    small = BUILDS["small"]
    s = readout_settings(1024, 48, 2, 2)
    room = readout.deadline(small, s) - readout.frame_bound(small, s)
    drain = readout.DrainBound()
    drain.update(False, False, None, small, s)
    drain.value = room
    assert not drain.window_term(small, s)
    drain.value = room + 1
    assert drain.window_term(small, s)
    assert not drain.window_term(BUILDS["formal"], s)


def test_idle_readout_lowers_window_term():
    large = BUILDS["large"]
    oldest = (5000 - 1024 - 512, 5000)
    for side in (12, 13, 20, 31):
        s = readout_settings(1024, 8, side, side)
        drain = readout.DrainBound()
        assert not drain.window_term(large, s)

        # Raised by an accept while its event is sent, past the bound even for one event
        drain.update(True, False, oldest, large, s)
        assert drain.window_term(large, s) == (not readout.window_bound_met(large, s)
                                               or drain.value > readout.deadline(large, s)
                                               - readout.frame_bound(large, s))
        for _ in range(readout.event_bound(large, s) - 2):
            drain.update(False, False, None, large, s)
        assert drain.window_term(large, s) == (not readout.window_bound_met(large, s))

        # Low in the cycle after the trailer, whatever Q still holds
        drain.update(False, False, None, large, s)
        drain.update(True, False, None, large, s)
        assert drain.idle and not drain.window_term(large, s)

    # A stalled stream keeps Q, and the term still falls once the trailer has left
    s = readout_settings(1024, 8, 31, 31)
    drain = readout.DrainBound()
    drain.update(True, False, oldest, large, s)
    kept = drain.value
    for _ in range(50):
        drain.update(False, True, None, large, s)
    assert drain.value == kept and drain.window_term(large, s)
    drain.update(True, True, None, large, s)
    assert not drain.window_term(large, s)

    # After a switch the hold is the only delay, four cycles at most on an idle readout
    drain = readout.DrainBound()
    drain.update(True, False, None, large, s, switched=True)
    held = 0
    while drain.window_term(large, s):
        held += 1
        drain.update(True, False, None, large, s)
    assert held == readout.HOLD_CYCLES


def test_drain_bound_saturates():
    large = BUILDS["large"]
    s = readout_settings(1024, 8, 2, 2)
    rule_e = readout.event_bound(large, s)
    far = (5000 + 32767, 5000)
    drain = readout.DrainBound()
    steps = 0
    while drain.value < readout.DRAIN_SATURATION:
        before = drain.value
        drain.update(False, False, far, large, s)
        assert drain.value == max(before - 1, readout.wait_bound(s, *far)) + rule_e
        steps += 1
    assert drain.value < 1 << 18 and steps > 1

    # From 2^17 on an accept leaves Q as the first step made it
    before = drain.value
    drain.update(False, False, far, large, s)
    assert drain.value == before - 1
    drain.value = readout.DRAIN_SATURATION - 1
    drain.update(False, False, far, large, s)
    assert drain.value == readout.DRAIN_SATURATION - 2 + rule_e


def test_lossy_event_comparison():
    small = BUILDS["small"]
    records = [(0x0D3 << 55) | k for k in range(10)]
    masks = [0x0D7 << 55 | (3 * w) << 48 for w in range(small.mask_words)]
    header = 0x0D0 << 55
    full = [header] + records + masks + [0x0D1 << 55 | len(records) + len(masks) + 2]
    event = SimpleNamespace(words=full, lossy=True, keep=4, absent=8)
    cut = [header] + records[:6] + masks + [0x0D1 << 55 | 1 << 53 | 6 + len(masks) + 2]
    assert compare_event(small, event, cut) is None
    assert compare_event(small, event, full) is not None
    assert compare_event(small, event, [header] + records[:3] + masks + [cut[-1]]) is not None
    unflagged = cut[:-1] + [cut[-1] & ~(1 << 53)]
    assert compare_event(small, event, unflagged) is not None
    wrong = cut[:3] + [records[9]] + cut[4:]
    assert compare_event(small, event, wrong) is not None


# Trigger words around a raise of ALIGN_DELAY
WORD_SYNC_CYCLE = 40
WORD_SYNC_FRAME = 1000
RESET_ALIGN_DELAY = 48
RESET_LATENCY = 256


def counter_cycle(frame, phase=0):
    return WORD_SYNC_CYCLE + 2 * (frame - WORD_SYNC_FRAME) + phase


def counter_of(cycle):
    return WORD_SYNC_FRAME + (cycle - WORD_SYNC_CYCLE) // 2


def run_raise(delay, new_delay, latency, raise_access, enable, stop, new_latency=None):
    """Commit ALIGN_DELAY and LATENCY after sync, raise ALIGN_DELAY by a COMMIT accessed in raise_access, and
    hold TRIG_OUT_EN at 1 from cycle enable to cycle stop - 1

    Every link sends one empty record per frame, so the run ends with no counter in doubt.
    """
    first_commit = WORD_SYNC_FRAME + 72
    raise_commit = counter_of(raise_access) - delay + 1 + 72
    stim = Stimulus(cycles=stop + 60)
    stim.sync = [(WORD_SYNC_CYCLE, WORD_SYNC_FRAME)]
    stim.apb = [Transfer(10, True, regs.ALIGN_DELAY, delay), Transfer(13, True, regs.LATENCY, latency),
                Transfer(45, True, regs.COMMIT, 1),
                Transfer(raise_access - 7, True, regs.ALIGN_DELAY, new_delay),
                Transfer(raise_access - 4, True, regs.LATENCY, new_latency or latency),
                Transfer(raise_access - 1, True, regs.COMMIT, 1),
                Transfer(enable - 2, True, regs.CTRL, 1), Transfer(stop - 2, True, regs.CTRL, 0)]
    stim.apb.sort(key=lambda transfer: transfer.cycle)

    def release_delay(frame):
        if frame <= first_commit:
            return RESET_ALIGN_DELAY
        return delay if frame <= raise_commit else new_delay

    for link in range(BUILDS["small"].num_links):
        stim.links.append((45, link, link_record(WORD_SYNC_FRAME, 3, 0, 0, WORD_SYNC_FRAME)))
        free = 46
        for frame in range(WORD_SYNC_FRAME, counter_of(stim.cycles) + 20):
            cycle = max(free, counter_cycle(frame + release_delay(frame)) - 40)
            stim.links.append((cycle, link, link_record(frame, 1, 1, 0, 0)))
            free = cycle + 1
    stim.links.sort(key=lambda item: (item[0], item[1]))
    model = run_model("small", stim, verbose=False)
    assert [commit.frame for commit in model.commits] == [first_commit, raise_commit]
    words = [(cycle, frame, late) for cycle, frame, _, late in model.trig_words]
    return model, words, raise_commit


def spec_word(frame, delay, new_delay, latency, raise_commit, new_latency):
    """Cycle and lateness of a word after the LATENCY commit, from the table of the raise"""
    used = delay if frame <= raise_commit - 30 else new_delay
    if frame >= raise_commit:
        latency = new_latency
    if latency >= used + 31:
        return counter_cycle(frame + latency), 0
    return counter_cycle(frame + used + 31, 1), 1


def expected_raise_words(delay, new_delay, latency, raise_commit, enable, stop, new_latency=None):
    first_commit = WORD_SYNC_FRAME + 72
    new_latency = new_latency or latency
    words = []
    for frame in range(WORD_SYNC_FRAME, counter_of(stop) + 1):
        if frame < first_commit:
            # Words of the reset LATENCY due from C + LATENCY on are dropped by the lowered value
            if frame + RESET_LATENCY >= first_commit + latency:
                continue
            cycle, late = counter_cycle(frame + RESET_LATENCY), 0
        else:
            cycle, late = spec_word(frame, delay, new_delay, latency, raise_commit, new_latency)

            # On-time words before C due from C + LATENCY on are dropped by a lowered value, late ones never
            if frame < raise_commit and not late and cycle >= counter_cycle(raise_commit + new_latency):
                continue
        if enable <= cycle < stop:
            words.append((cycle, frame, late))
    return sorted(words)


# Access phase of the raising COMMIT, a phase 1 after PENDING of the first commit has cleared
RAISE_ACCESS = 401


@pytest.mark.parametrize("steps, latency_rule, enable_at", [
    (1, "old", "request"), (8, "old", "request"), (40, "old", "request"), (1, "new", "request"),
    (8, "new", "request"), (40, "new", "request"), (8, "old", "effect"), (8, "new", "effect")])
def test_words_around_raise(steps, latency_rule, enable_at):
    delay = RESET_ALIGN_DELAY
    new_delay = delay + steps
    latency = (delay if latency_rule == "old" else new_delay) + 31
    raise_commit = counter_of(RAISE_ACCESS) - delay + 1 + 72
    if enable_at == "request":
        enable = RAISE_ACCESS + 3
    else:
        enable = counter_cycle(raise_commit + 1 + new_delay) + 1
    stop = counter_cycle(raise_commit + 40 + new_delay + 31) + 1
    model, words, _ = run_raise(delay, new_delay, latency, RAISE_ACCESS, enable, stop)
    expected = expected_raise_words(delay, new_delay, latency, raise_commit, enable, stop)
    assert len({cycle for cycle, _, _ in expected}) == len(expected)
    assert words == expected
    late = sum(late for _, _, late in expected)
    assert model.final_counters[regs.TRIG_LATE_COUNT] == late
    assert model.final_counters[regs.TRIG_SENT_COUNT] == len(expected)

    # Words of C - 30 and earlier keep the old schedule, and the frames after it take the new one
    frames = {frame: (cycle, late) for cycle, frame, late in words}
    if enable_at == "request":
        assert frames[raise_commit - 30] == (counter_cycle(raise_commit - 30 + latency), 0)
    if latency_rule == "old":
        quiet = range(counter_cycle(raise_commit + latency - 29), counter_cycle(raise_commit + new_delay + 2))
        assert not [cycle for cycle, _, _ in words if cycle in quiet]
        assert all(late for _, frame, late in words if frame > raise_commit - 30)
    else:
        assert not any(late for _, _, late in words)


def test_words_of_raise_example():
    # C = 1394, ALIGN_DELAY raised from 8 to 48, at LATENCY 39 and 79
    access = counter_cycle(1394 - 72 - 1 + 8, 1)
    enable = access + 3
    stop = counter_cycle(1480)
    for latency in (39, 79):
        _, words, raise_commit = run_raise(8, 48, latency, access, enable, stop)
        assert raise_commit == 1394
        frames = {frame: (cycle, late) for cycle, frame, late in words}
        if latency == 39:
            assert frames[1364] == (counter_cycle(1403), 0)
            assert frames[1365] == (counter_cycle(1444, 1), 1)
            assert frames[1394] == (counter_cycle(1473, 1), 1)
            assert not [c for c, _, _ in words if counter_cycle(1404) <= c < counter_cycle(1444)]
            assert all(late for frame, (_, late) in frames.items() if frame > 1364)
        else:
            assert frames[1364] == (counter_cycle(1443), 0)
            assert frames[1365] == (counter_cycle(1444), 0)
            assert frames[1394] == (counter_cycle(1473), 0)
            assert not any(late for _, _, late in words)


@pytest.mark.parametrize("latency", [79, 119])
def test_words_around_raise_with_lowered_latency(latency):
    delay, new_delay, new_latency = RESET_ALIGN_DELAY, RESET_ALIGN_DELAY + 40, 16
    raise_commit = counter_of(RAISE_ACCESS) - delay + 1 + 72
    enable = RAISE_ACCESS + 3
    stop = counter_cycle(raise_commit + 40 + new_delay + 31) + 1
    model, words, _ = run_raise(delay, new_delay, latency, RAISE_ACCESS, enable, stop, new_latency)
    expected = expected_raise_words(delay, new_delay, latency, raise_commit, enable, stop, new_latency)
    assert words == expected
    assert model.final_counters[regs.TRIG_LATE_COUNT] == sum(late for _, _, late in expected)
    assert model.final_counters[regs.TRIG_SENT_COUNT] == len(expected)

    # At LATENCY 79 the words of C - 29 to C - 1 are late and leave, at 119 they are on time and dropped
    frames = {frame for _, frame, _ in words}
    before = set(range(raise_commit - 29, raise_commit))
    assert before <= frames if latency == 79 else not before & frames


def test_switch_after_a_skipped_commit_frame():
    from check_accepts import block_switch
    written = {1377: (None, [], 950, True), 1378: (None, [], 952, True), 1449: (None, [], 1014, True),
               1450: (None, [], 1016, True)}
    model = SimpleNamespace(ring_frames=written, written_order=sorted(written),
                            switch_cycle=lambda commit: written[commit.frame][2] if commit.frame in written else None)
    assert block_switch(model, SimpleNamespace(frame=1378)) == 952 + readout.RING_WRITE_DELAY
    assert block_switch(model, SimpleNamespace(frame=1408)) == 1014 + readout.RING_WRITE_DELAY
    assert block_switch(model, SimpleNamespace(frame=1500)) is None


def test_full_load_window_rule_of_a_lone_event():
    from tct_model import Accept, Model, Stimulus
    large = BUILDS["large"]
    words = large.full_frame_words
    model = Model(large, Stimulus(100), verbose=False)
    frame, release = 5000, 20000

    # Write every window frame at full load in the release cycle of F + 30, two cycles a frame
    for side in (13, 20, 31):
        s = readout_settings(1024, 8, side, side)
        model.ring_frames = {f: (0, [f] * words, release + 2 * (f - frame + 30), True)
                             for f in range(frame - side, frame + side + 1)}
        header = release + readout.lone_header_cycles(1024, 8)
        accept = Accept(frame, header - 9, fast_start=header)
        accept.settings = s
        model.window_rule(accept, header + 5, full_load_header=header)
        lost = lost_frames(large, readout.lone_header_cycles(1024, 8), side, side)
        if lost:
            assert accept.lost and accept.keep == words * (lost[0] + side)
            assert accept.absent == words * (lost[0] + side + 1) - 1
        else:
            assert not accept.lossy and accept.absent is None and accept.keep == words * (2 * side + 1)


# Row writes with the trigger words around a change of ALIGN_DELAY
def run_realigned(build, delay, new_delay, accepts=(), before=0, after=0, led=False):
    """Commit ALIGN_DELAY and the window after sync, then change ALIGN_DELAY at a second commit, and send
    the accepts given as (counter frame, frame) in phase 1

    Every link sends one record per frame seven frames ahead of its release, which the formal build's
    buffer holds. The record is empty, or with led an LED pulse on the first hodoscope link up to frame
    C + 100, whose source then drives bit 0 of every word from the second commit on.
    """
    first_commit = WORD_SYNC_FRAME + 72
    access = counter_cycle(first_commit + COMMIT_HOLD + max(RESET_ALIGN_DELAY, delay) + 4, 1)
    commit = counter_of(access) - delay + 1 + 72
    latency = 8 if build == "formal" else RESET_LATENCY
    stim = Stimulus(cycles=counter_cycle(commit + max(delay, new_delay) + 320))
    stim.sync = [(WORD_SYNC_CYCLE, WORD_SYNC_FRAME)]
    stim.apb = [Transfer(10, True, regs.ALIGN_DELAY, delay), Transfer(13, True, regs.LATENCY, latency),
                Transfer(16, True, regs.RO_BEFORE, before), Transfer(19, True, regs.RO_AFTER, after),
                Transfer(45, True, regs.COMMIT, 1), Transfer(access - 4, True, regs.ALIGN_DELAY, new_delay),
                Transfer(access - 1, True, regs.COMMIT, 1)]
    stim.l1a = [(counter_cycle(counter, 1), frame) for counter, frame in accepts]
    if led:
        stim.apb[4:4] = [Transfer(22, True, regs.CALIB_CTRL, 1), Transfer(25, True, regs.LED_THRESHOLD, 100),
                         Transfer(28, True, regs.TRIG_MAP, 12), Transfer(31, True, regs.PRESCALE, 1)]
        stim.apb.append(Transfer(access + 2, True, regs.CTRL, 1))

    def release_delay(frame):
        if frame <= first_commit:
            return RESET_ALIGN_DELAY
        return delay if frame <= commit else new_delay

    for link in range(BUILDS[build].num_links):
        stim.links.append((45, link, link_record(WORD_SYNC_FRAME, 3, 0, 0, WORD_SYNC_FRAME)))
        free = 46
        for frame in range(WORD_SYNC_FRAME, counter_of(stim.cycles) + 20):
            cycle = max(free, counter_cycle(frame + release_delay(frame)) - 14)
            if led and link == BUILDS[build].num_xlinks and frame <= commit + 100:
                stim.links.append((cycle, link, link_record(frame, 2, 1, 0, 1000)))
            else:
                stim.links.append((cycle, link, link_record(frame, 1, 1, 0, 0)))
            free = cycle + 1
    stim.links.sort(key=lambda item: (item[0], item[1]))
    model = run_model(build, stim, verbose=False)
    assert [c.frame for c in model.commits] == [first_commit, commit]
    return model, commit


def spec_write_cycle(frame, delay, new_delay, commit):
    """Row write of a frame released after the first commit, by "Readout", or None when it is never written"""
    lowered = max(delay - new_delay, 0)
    if commit < frame <= commit + lowered:
        return None
    release = counter_cycle(frame + (delay if frame <= commit else new_delay))
    if commit < frame + 30 <= commit + lowered:
        return None
    if commit + lowered - 29 <= frame <= commit and lowered:
        return release + 69
    return counter_cycle(frame + 30 + (delay if frame + 30 <= commit else new_delay)) + 9


def model_write_cycle(model, frame):
    entry = model.ring_frames.get(frame)
    return None if entry is None else entry[2] + readout.RING_WRITE_DELAY


from build import COMMIT_HOLD  # noqa: E402


@pytest.mark.parametrize("build, delay, new_delay", [
    ("small", 48, 36), ("small", 48, 35), ("small", 48, 19), ("small", 48, 18), ("small", 36, 48),
    ("small", 48, 48), ("formal", 81, 47)])
def test_rows_written_with_their_words(build, delay, new_delay):
    model, commit = run_realigned(build, delay, new_delay)
    frames = range(commit - 60, commit + 90)
    for frame in frames:
        assert model_write_cycle(model, frame) == spec_write_cycle(frame, delay, new_delay, commit), frame

    # Check that writes stay in frame order, at most one per frame
    written = [(f, model_write_cycle(model, f)) for f in frames if f in model.ring_frames]
    assert all(b[0] > a[0] and b[1] >= a[1] + 2 for a, b in zip(written, written[1:]))

    # Check that C + d + 1 follows C one frame later after a lowering by fewer than 30 frames
    lowered = delay - new_delay
    if 0 < lowered < 30:
        after = [f for f, _ in written if f > commit]
        assert after[0] == commit + lowered + 1
        assert model_write_cycle(model, after[0]) == model_write_cycle(model, commit) + 2
        assert model_write_cycle(model, commit) == counter_cycle(commit + delay) + 69


@pytest.mark.parametrize("new_delay", [36, 35])
def test_accepts_wait_for_rows_written_after_a_lowering(new_delay):
    # Send accepts for C - 16 to C - 8 in counter frame F + 7, before their own rows are written
    first_commit = WORD_SYNC_FRAME + 72
    access = counter_cycle(first_commit + COMMIT_HOLD + RESET_ALIGN_DELAY + 4, 1)
    commit = counter_of(access) - RESET_ALIGN_DELAY + 1 + 72
    accepts = [(frame + 7, frame) for frame in range(commit - 16, commit - 7)]
    model, commit_seen = run_realigned("small", RESET_ALIGN_DELAY, new_delay, accepts)
    assert commit_seen == commit
    assert [event.frame for event in model.events] == [frame for _, frame in accepts]
    for event in model.events:
        write = spec_write_cycle(event.frame, RESET_ALIGN_DELAY, new_delay, commit)
        assert write == counter_cycle(event.frame + RESET_ALIGN_DELAY) + 69
        assert model.ready_cycle(event) - 1 + readout.RING_WRITE_DELAY == write
        assert event.fast_start >= write - readout.RING_WRITE_DELAY + 1
        assert not event.lost and not event.lossy


@pytest.mark.parametrize("offset, counter, lost", [(-37, 91, True), (-36, 91, False)])
def test_index_keeps_rows_whose_next_frames_are_never_written(offset, counter, lost):
    # Read a window of three frames after ALIGN_DELAY is lowered from 81 to 47 in the formal build
    delay, new_delay = 81, 47
    first_commit = WORD_SYNC_FRAME + 72
    access = counter_cycle(first_commit + COMMIT_HOLD + delay + 4, 1)
    commit = counter_of(access) - delay + 1 + 72
    frame = commit + offset
    model, _ = run_realigned("formal", delay, new_delay, [(commit + counter, frame)], before=1, after=1)
    (event,) = model.events
    index = BUILDS["formal"].index_frames
    arrival = counter_cycle(commit + counter, 1)
    for f in range(frame - 1, frame + 2):
        rewrites = [spec_write_cycle(g, delay, new_delay, commit) for g in range(f + index, f + 12 * index, index)]
        first = min(c for c in rewrites if c is not None)
        assert (first < arrival) == (f == commit - 38)
        assert first > event.slow_end + 16 or first < arrival
    assert event.lost == lost and event.unavailable == lost and not event.lossy
    assert spec_write_cycle(commit - 30, delay, new_delay, commit) == counter_cycle(commit + delay) + 9


def test_frames_without_evaluated_clusters_have_no_calibration_source():
    # Lower ALIGN_DELAY from 48 to 36, so frames C - 3 to C lose their F + 4 and are never evaluated. The
    # pulses sent for frames up to about C + 20 arrive before the release of C and are dropped, so the
    # words after the jump are checked from C + 24 on.
    model, commit = run_realigned("small", RESET_ALIGN_DELAY, 36, led=True)
    words = {frame: word for _, frame, word, _ in model.trig_words}
    frames = list(range(commit - 16, commit + 1)) + list(range(commit + 24, commit + 44))
    assert all(frame in words for frame in frames)
    for frame in frames:
        evaluated = frame <= commit - 4 or frame > commit + 12
        assert words[frame] & 1 == int(evaluated), frame
        if frame <= commit:
            assert [word >> 55 for word in model.ring_frames[frame][1]] == ([0x0D5] if evaluated else [])


def test_full_load_window_rule_takes_the_rewrite_that_was_run():
    # Place the rewrite 24 cycles before 2 * INDEX_FRAMES, as a lowering by 12 frames does
    from tct_model import Accept, Model, Stimulus
    small = BUILDS["small"]
    words = small.full_frame_words
    frame, write = 5000, 20000
    rewrite = write + 2 * small.index_frames - 24
    model = Model(small, Stimulus(100), verbose=False)
    model.ring_frames = {frame: (0, [frame] * words, write, True),
                         frame + small.index_frames: (0, [], rewrite, True)}
    model.written_order = sorted(model.ring_frames)
    for header, lost in ((rewrite - words - 4, False), (rewrite - words + 5, True)):
        accept = Accept(frame, header - 9, fast_start=header)
        accept.settings = readout_settings(1024, 8, 0, 0)
        model.window_rule(accept, header)
        assert accept.lost == lost and accept.lossy == lost
        assert accept.absent == (words - 1 if lost else None)
# Trigger words over two LATENCY commits, at ALIGN_DELAY 48 throughout
def run_latency_commits(sync_frame, transfers, stop, accepts=()):
    """Sync in cycle 40, the given APB transfers and accepts, and one empty record per link and frame"""
    def cycle_of(frame):
        return WORD_SYNC_CYCLE + 2 * (frame - sync_frame)

    stim = Stimulus(cycles=stop + 60)
    stim.sync = [(WORD_SYNC_CYCLE, sync_frame)]
    stim.apb = sorted(transfers, key=lambda transfer: transfer.cycle)
    stim.l1a = list(accepts)
    last = sync_frame + (stim.cycles - WORD_SYNC_CYCLE) // 2 + 20
    for link in range(BUILDS["small"].num_links):
        stim.links.append((45, link, link_record(sync_frame, 3, 0, 0, sync_frame)))
        free = 46
        for frame in range(sync_frame, last):
            cycle = max(free, cycle_of(frame + RESET_ALIGN_DELAY) - 40)
            stim.links.append((cycle, link, link_record(frame, 1, 1, 0, 0)))
            free = cycle + 1
    stim.links.sort(key=lambda item: (item[0], item[1]))
    return run_model("small", stim, verbose=False), cycle_of


def spec_latency_words(sync_frame, commits, enable, stop):
    """(cycle, frame, late) of every word that leaves, from "Trigger word"

    commits lists (C, LATENCY) in order. The port is enabled from cycle enable to stop - 1, except in the
    (from, to) ranges of the commits' third element.
    """
    def cycle_of(frame, phase=0):
        return WORD_SYNC_CYCLE + 2 * (frame - sync_frame) + phase

    words = []
    for frame in range(sync_frame, sync_frame + (stop - WORD_SYNC_CYCLE) // 2 + 1):
        latency = RESET_LATENCY
        for commit_frame, value, _ in commits:
            if commit_frame <= frame:
                latency = value
        if latency >= RESET_ALIGN_DELAY + 31:
            cycle, late = cycle_of(frame + latency), 0
        else:
            cycle, late = cycle_of(frame + RESET_ALIGN_DELAY + 31, 1), 1

        # A lowered value drops the on-time words of earlier frames due from C + LATENCY on
        dropped = False
        previous = RESET_LATENCY
        for commit_frame, value, _ in commits:
            if value < previous and frame < commit_frame and not late and cycle >= cycle_of(commit_frame + value):
                dropped = True
            previous = value
        off = any(first <= cycle < last for _, _, (first, last) in commits)
        if not dropped and not off and enable <= cycle < stop:
            words.append((cycle, frame, late))
    return sorted(words)


def test_words_keep_latency_over_a_second_commit():
    # S = 821, LATENCY 256 to 200 at C = 893 with the port enabled right after the request, and a commit of a
    # threshold alone requested while R = 928, so C = 1000
    emin = regs.SINGLE_BASE + regs.SINGLE_EMIN
    second = WORD_SYNC_CYCLE + 2 * (975 - 821) + 1
    stop = WORD_SYNC_CYCLE + 2 * (1300 - 821)
    transfers = [Transfer(10, True, regs.LATENCY, 200), Transfer(40, True, regs.COMMIT, 1),
                 Transfer(42, True, regs.CTRL, 1), Transfer(second - 4, True, emin, 500),
                 Transfer(second - 1, True, regs.COMMIT, 1), Transfer(stop - 2, True, regs.CTRL, 0)]
    model, cycle_of = run_latency_commits(821, transfers, stop)
    assert [commit.frame for commit in model.commits] == [893, 1000]
    words = [(cycle, frame, late) for cycle, frame, _, late in model.trig_words]
    assert words == spec_latency_words(821, [(893, 200, (0, 0)), (1000, 200, (0, 0))], 44, stop)
    assert model.final_counters[regs.TRIG_SENT_COUNT] == len(words)

    # Frame 829 keeps LATENCY 256, and the word of frame 885, due at 1141, is dropped
    frames = {frame: cycle for cycle, frame, _ in words}
    assert frames[829] == cycle_of(1085)
    assert 885 not in frames
    assert frames[893] == cycle_of(1093)


def test_words_of_a_raise_then_a_lower():
    # LATENCY 256 to 300 at C = 1072 right after the sync, then to 64 at C = 1262 with the port off around
    # the request
    request = WORD_SYNC_CYCLE + 2 * (1189 + RESET_ALIGN_DELAY - 1000) + 1
    stop = WORD_SYNC_CYCLE + 2 * (1400 - 1000)
    transfers = [Transfer(10, True, regs.LATENCY, 300), Transfer(40, True, regs.COMMIT, 1),
                 Transfer(42, True, regs.CTRL, 1), Transfer(request - 9, True, regs.CTRL, 0),
                 Transfer(request - 4, True, regs.LATENCY, 64), Transfer(request - 1, True, regs.COMMIT, 1),
                 Transfer(request + 1, True, regs.CTRL, 1), Transfer(stop - 2, True, regs.CTRL, 0)]
    model, cycle_of = run_latency_commits(1000, transfers, stop)
    assert [commit.frame for commit in model.commits] == [1072, 1262]
    words = [(cycle, frame, late) for cycle, frame, _, late in model.trig_words]
    expected = spec_latency_words(1000, [(1072, 300, (0, 0)), (1262, 64, (request - 7, request + 3))], 44, stop)
    assert words == expected
    assert model.final_counters[regs.TRIG_SENT_COUNT] == len(expected)
    assert model.final_counters[regs.TRIG_LATE_COUNT] == sum(late for _, _, late in expected)

    # Frames before the first C leave at F + 256 up to C + 64, and none of the frames between the commits
    frames = {frame: cycle for cycle, frame, _ in words}
    assert [frames.get(f) for f in (1000, 1069)] == [cycle_of(1256), cycle_of(1325)]
    assert 1070 not in frames and not [f for f in frames if 1072 <= f < 1262]


# Events whose window holds frames before the sync
def test_frames_before_sync_are_lost():
    # LATENCY 200 committed at the sync, accepts for frames S - 1 and S + 10 at counter F + LATENCY + 511
    stop = WORD_SYNC_CYCLE + 2 * (1740 - 1000)
    accepts = [(WORD_SYNC_CYCLE + 2 * (999 + 711 - 1000), 999), (WORD_SYNC_CYCLE + 2 * (1010 + 711 - 1000), 1010)]
    transfers = [Transfer(10, True, regs.LATENCY, 200), Transfer(40, True, regs.COMMIT, 1)]
    model, _ = run_latency_commits(1000, transfers, stop, accepts)
    small = BUILDS["small"]
    lost, whole = model.events
    for event in model.events:
        assert not event.lossy and len(event.words) == small.mask_words + 2
    assert lost.words[-1] >> 53 & 1 and lost.unavailable
    assert not whole.words[-1] >> 53 & 1
    assert model.final_counters[regs.TRUNC_COUNT] == 1

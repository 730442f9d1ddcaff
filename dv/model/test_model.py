"""Model arithmetic against independent formulations"""

import itertools
import os
import random
import sys
from fractions import Fraction

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from build import BUILDS, Build, cluster_record, cluster_seed_from_record, link_record, split_link_record  # noqa: E402
from clusters import Cluster, calibrate, compact, find_seeds, pde_pass  # noqa: E402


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
TINY = Build("tiny", 5, 4, 2, 1, 1, 8, 8, 8, 64, 2, 4, 8)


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

"""Calibration, seeds and singles"""

from dataclasses import dataclass

import numpy as np

from build import E_MAX, K_MAX, MAX_CLUSTERS


def round_half_even(numerator, shift):
    """numerator / 2**shift rounded to nearest, ties to even"""
    quotient = numerator >> shift
    remainder = numerator - (quotient << shift)
    half = 1 << (shift - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    return quotient


def calibrate(raw, pedestal, gain, nsamples):
    energy = round_half_even((16 * raw - pedestal * nsamples) * gain, 16)
    return min(max(energy, 1), E_MAX)


def pde_pass(energy, x, coefficients):
    c0, c1, c2, c3 = coefficients
    return energy * 65536 >= c0 + c1 * x + c2 * x * x + c3 * x * x * x


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


@dataclass
class Cluster:
    frame: int
    crystal: int
    energy: int
    hits: int
    align_error: int
    overflow: int = 0


def find_seeds(build, energies, candidate, window, threshold):
    """Seeds of one candidate frame

    energies maps a frame to an array of crystal energies (0 for no hit), with
    frames that were never released absent. Returns a list of
    (crystal, cluster energy, hit count) in ascending crystal index.
    """
    k = min(window, K_MAX)
    frames = range(candidate - k, candidate + k + 1)
    rows, cols, nx = build.rows, build.cols, build.num_xtals

    # Build the keys of every hit in the window
    keys = np.zeros((len(frames), rows, cols), dtype=np.int64)
    for j, frame in enumerate(frames):
        e = energies.get(frame)
        if e is None:
            continue
        grid = e.reshape(cols, rows).T.astype(np.int64)
        crystal = (np.arange(cols)[None, :] * rows + np.arange(rows)[:, None]).astype(np.int64)
        key = grid * (16 * nx) + (15 - j) * nx + (nx - 1 - crystal)
        keys[j] = np.where(grid > 0, key, 0)

    best = keys.max(axis=0)
    best_energy = best // (16 * nx)
    centre = keys[k]

    # Compare each crystal with its 3x3 neighbours within its half
    seeds = []
    half = build.half_rows
    for lo in (0, half):
        part = best[lo:lo + half]
        part_energy = best_energy[lo:lo + half]
        padded = np.zeros((half + 2, cols + 2), dtype=np.int64)
        padded[1:-1, 1:-1] = part
        padded_energy = np.zeros_like(padded)
        padded_energy[1:-1, 1:-1] = part_energy
        neighbour_max = np.zeros_like(part)
        energy_sum = np.zeros_like(part)
        hit_count = np.zeros_like(part)
        for dr in range(3):
            for dc in range(3):
                window_key = padded[dr:dr + half, dc:dc + cols]
                neighbour_max = np.maximum(neighbour_max, window_key)
                energy_sum += padded_energy[dr:dr + half, dc:dc + cols]
                hit_count += window_key > 0
        centre_part = centre[lo:lo + half]
        centre_energy = centre_part // (16 * nx)
        is_seed = (centre_part > 0) & (centre_part == neighbour_max) & (centre_energy >= threshold)
        for r, c in zip(*np.nonzero(is_seed)):
            seeds.append((int(c) * rows + lo + int(r), int(energy_sum[r, c]), int(hit_count[r, c])))
    seeds.sort()
    return seeds


def compact(build, seeds, frame, align_error):
    """Clusters per half (top, bottom) and the seed count beyond four"""
    halves = {1: [], 0: []}
    for crystal, energy, hits in seeds:
        top = 1 if build.is_top(crystal % build.rows) else 0
        halves[top].append(Cluster(frame, crystal, energy, hits, align_error))
    result = {}
    excess = {}
    for top, clusters in halves.items():
        excess[top] = max(len(clusters) - MAX_CLUSTERS, 0)
        kept = clusters[:MAX_CLUSTERS]
        for cluster in kept:
            cluster.overflow = 1 if excess[top] else 0
        result[top] = kept
    return result, excess


def single_decisions(build, config, cluster):
    """Decision bits 8:0 of one cluster and whether it passes every enabled cut"""
    col, _ = build.position(cluster.crystal)
    x = build.x_of(col)
    energy = cluster.energy
    emin = energy >= config["emin"]
    emax = energy <= config["emax"]
    nmin = cluster.hits >= config["nmin"]
    xmin = x >= to_signed(config["xmin"], 6)
    pde = pde_pass(energy, x, [to_signed(c, 32) for c in config["pde"]])
    bits = int(emin) | int(emax) << 1 | int(nmin) << 2 | int(xmin) << 3 | int(pde) << 4
    ctrl = config["ctrl"]
    passed = emin and emax and nmin
    if ctrl >> 1 & 1:
        passed = passed and xmin
    if ctrl >> 2 & 1:
        passed = passed and pde
    if ctrl & 0x78:
        passed = False
    return bits, passed

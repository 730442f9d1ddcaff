#!/usr/bin/env python3
"""Position accuracy against float64: write the cases, then judge the positions the RTL gave."""

import argparse
import math
import random
import sys
import time
from pathlib import Path

import numpy as np

BUILDS = {"large": (62, 16), "small": (24, 8)}
TBL_GEO_COL_BASE = 0x800
TBL_GEO_ROW_BASE = 0x880
LINE_MAX = 8191
PITCH = 120
GAP = 160
LIMITS = {"x": 0.05, "y": 0.05, "radius": 0.05, "angle": 0.005}

# Record layouts: (name, low bit, width, signed, scale) after a 9-bit type in bits 63:55
TYPE_POSITION = 0x0D8
TYPE_POLAR = 0x0D9
POSITION_FIELDS = (("x", 37, 18, True, 64.0), ("y", 19, 18, True, 64.0))
POLAR_FIELDS = (("radius", 37, 18, False, 64.0), ("angle", 21, 16, True, 256.0))


def default_tables(cols, rows):
    col_table = [PITCH * (2 * c - cols + 1) for c in range(cols)]
    row_table = [PITCH * (2 * r - rows + 1) + (GAP if r >= rows // 2 else -GAP)
                 for r in range(rows)]
    return col_table, row_table


def random_tables(kind, cols, rows, rng):
    """Loaded geometry: surveyed-like, full range, extremes or close to the beam axis."""
    col_default, row_default = default_tables(cols, rows)
    if kind == "surveyed":
        return ([v + rng.randint(-100, 100) for v in col_default],
                [v + rng.randint(-100, 100) for v in row_default])
    if kind == "full":
        return ([rng.randint(-32768, 32767) for _ in range(cols)],
                [rng.randint(-32768, 32767) for _ in range(rows)])
    if kind == "extreme":
        return ([rng.choice([-32768, 32767]) for _ in range(cols)],
                [rng.choice([-32768, 32767]) for _ in range(rows)])
    if kind == "axis":
        return ([rng.randint(-8, 8) for _ in range(cols)],
                [rng.randint(-8, 8) for _ in range(rows)])
    raise ValueError(kind)


def window_sums(col, row, energies, cols, rows):
    """Line sums of a 3x3 window, cut at the array edges and at the beam gap."""
    half = rows // 2
    colsum = [0, 0, 0]
    rowsum = [0, 0, 0]
    for dc in range(3):
        for dr in range(3):
            c = col - 1 + dc
            r = row - 1 + dr
            if not (0 <= c < cols and 0 <= r < rows) or (r >= half) != (row >= half):
                continue
            colsum[dc] += energies[dc][dr]
            rowsum[dr] += energies[dc][dr]
    return colsum, rowsum


def position_cases(cols, rows, rng):
    """Every seed position, with energy in no neighbour, in each one alone and in all nine."""
    cases = []
    for col in range(cols):
        for row in range(rows):
            for pattern in range(10):
                energies = [[0] * 3 for _ in range(3)]
                energies[1][1] = rng.randint(1, LINE_MAX)
                if pattern == 9:
                    energies = [[rng.randint(1, LINE_MAX) for _ in range(3)] for _ in range(3)]
                elif pattern > 0:
                    neighbour = pattern - 1 if pattern - 1 < 4 else pattern
                    energies[neighbour // 3][neighbour % 3] = rng.randint(1, LINE_MAX)
                cases.append((col, row) + window_sums(col, row, energies, cols, rows))
    return cases


def shower_fraction(low, high, centre, width):
    """Share of a two-sided exponential profile between low and high."""
    def cdf(v):
        d = (v - centre) / width
        return 0.5 * math.exp(d) if d < 0 else 1.0 - 0.5 * math.exp(-d)
    return cdf(high) - cdf(low)


def shower_cases(count, cols, rows, rng):
    """Showers at random impact points, summed into crystals and clustered around the largest."""
    half = rows // 2
    cases = []
    while len(cases) < count:
        top = rng.random() < 0.5
        x0 = rng.uniform(-0.5, cols - 0.5)
        y0 = rng.uniform(half - 0.5, rows - 0.5) if top else rng.uniform(-0.5, half - 0.5)
        energy = math.exp(rng.uniform(math.log(20.0), math.log(12000.0)))
        core = rng.uniform(0.15, 0.45)
        halo = rng.uniform(0.6, 1.5)
        share = rng.uniform(0.75, 0.95)
        first_row = half if top else 0
        grid = {}
        for c in range(max(0, int(x0) - 3), min(cols, int(x0) + 5)):
            fx = (share * shower_fraction(c - 0.5, c + 0.5, x0, core)
                  + (1 - share) * shower_fraction(c - 0.5, c + 0.5, x0, halo))
            for r in range(max(first_row, int(y0) - 3), min(first_row + half, int(y0) + 5)):
                fy = (share * shower_fraction(r - 0.5, r + 0.5, y0, core)
                      + (1 - share) * shower_fraction(r - 0.5, r + 0.5, y0, halo))
                value = int(round(energy * fx * fy + rng.gauss(0.0, 1.5)))
                if value >= 1:
                    grid[(c, r)] = min(value, LINE_MAX)
        if not grid:
            continue
        col, row = max(grid, key=lambda key: (grid[key], -key[0], -key[1]))
        energies = [[grid.get((col - 1 + dc, row - 1 + dr), 0) for dr in range(3)]
                    for dc in range(3)]
        cases.append((col, row) + window_sums(col, row, energies, cols, rows))
    return cases


def generate(args):
    cols, rows = BUILDS[args.build]
    rng = random.Random(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    sets = [("default", default_tables(cols, rows))]
    for kind in ("surveyed", "full", "extreme", "axis"):
        sets.append((kind, random_tables(kind, cols, rows, rng)))
    total = 0
    with open(out / "cases.txt", "w") as cases_file, open(out / "tables.txt", "w") as tables_file:
        for number, (kind, (col_table, row_table)) in enumerate(sets):
            print(f"accuracy generate: {args.build} build, table set {number} ({kind})")
            if number > 0:
                for c, value in enumerate(col_table):
                    cases_file.write(f"W {TBL_GEO_COL_BASE + c} {value & 0xFFFF}\n")
                for r, value in enumerate(row_table):
                    cases_file.write(f"W {TBL_GEO_ROW_BASE + r} {value & 0xFFFF}\n")
                cases_file.write("COMMIT\n")
            cases = position_cases(cols, rows, rng)
            cases += shower_cases(args.showers if number == 0 else args.showers // 10,
                                  cols, rows, rng)
            for col, row, colsum, rowsum in cases:
                energy = sum(colsum)
                cases_file.write(f"C {col} {row} {energy} {' '.join(map(str, colsum))} "
                                 f"{' '.join(map(str, rowsum))}\n")
                tables_file.write(f"{number}\n")
            total += len(cases)
        with open(out / "sets.txt", "w") as sets_file:
            for kind, (col_table, row_table) in sets:
                sets_file.write(f"{kind} {' '.join(map(str, col_table))} | "
                                f"{' '.join(map(str, row_table))}\n")
    print(f"accuracy generate: {total} cases in {out / 'cases.txt'}")


def read_results(path):
    """Internal values as integers and the two records as unsigned words, one row per cluster"""
    values = []
    records = []
    for number, line in enumerate(open(path), 1):
        fields = line.split()
        if len(fields) != 8:
            raise ValueError(f"{path} line {number}: {len(fields)} fields, expected 8")
        values.append([int(v) for v in fields[:6]])
        records.append([int(v, 16) for v in fields[6:]])
    return np.array(values, dtype=np.int64).reshape(-1, 6), records


def record_fields(words, kind, fields):
    """Fields of records of one type in their units, and the count of records with a bad type or unused bit"""
    used = (1 << 55) - 1
    for _, low, width, _, _ in fields:
        used &= ~(((1 << width) - 1) << low)
    malformed = sum(1 for word in words if word >> 55 != kind or word & used)
    decoded = {}
    for name, low, width, signed, scale in fields:
        raw = np.array([word >> low & ((1 << width) - 1) for word in words], dtype=np.int64)
        if signed:
            raw = np.where(raw >= 1 << (width - 1), raw - (1 << width), raw)
        decoded[name] = raw / scale
    return decoded, malformed


def read_sets(path):
    sets = []
    for line in open(path):
        kind, rest = line.split(maxsplit=1)
        col_part, row_part = rest.split("|")
        sets.append((kind, [int(v) for v in col_part.split()], [int(v) for v in row_part.split()]))
    return sets


def check(args):
    cols, rows = BUILDS[args.build]
    directory = Path(args.dir)
    sets = read_sets(directory / "sets.txt")
    set_of_case = np.loadtxt(directory / "tables.txt", dtype=np.int64, ndmin=1)
    cases = np.array([[int(v) for v in line.split()[1:]] for line in open(directory / "cases.txt")
                      if line.startswith("C ")], dtype=np.int64)
    try:
        results, records = read_results(directory / "results.txt")
    except ValueError as error:
        print(f"accuracy check: FAILED, {error}")
        return 1
    print(f"accuracy check: {args.build} build, {len(cases)} cases, {len(results)} results")
    if len(results) != len(cases) or len(set_of_case) != len(cases):
        print("accuracy check: FAILED, the number of results differs from the cases")
        return 1

    # Exact weighted sums from the tables in force for each case
    col, row, energy = cases[:, 0], cases[:, 1], cases[:, 2]
    colsum, rowsum = cases[:, 3:6], cases[:, 6:9]
    sx = np.zeros(len(cases), dtype=np.int64)
    sy = np.zeros(len(cases), dtype=np.int64)
    for number, (_, col_table, row_table) in enumerate(sets):
        col_padded = np.array([0] + col_table + [0], dtype=np.int64)
        row_padded = np.array([0] + row_table + [0], dtype=np.int64)
        chosen = set_of_case == number
        for k in range(3):
            sx[chosen] += colsum[chosen, k] * col_padded[col[chosen] + k]
            sy[chosen] += rowsum[chosen, k] * row_padded[row[chosen] + k]

    failures = 0
    exact = (results[:, 0] == sx) & (results[:, 1] == sy)
    if not exact.all():
        first = int(np.argmax(~exact))
        print(f"accuracy check: {int((~exact).sum())} weighted sums differ from the exact sums, "
              f"first case {first}: RTL {results[first, :2].tolist()}, exact {sx[first]} {sy[first]}")
        failures += 1

    # Float64 evaluation of the same formulas, tables in millimetres
    x = sx.astype(np.float64) / 16.0 / energy
    y = sy.astype(np.float64) / 16.0 / energy
    radius = np.hypot(x, y)
    with np.errstate(divide="ignore", invalid="ignore"):
        angle = np.degrees(np.arctan(x / y))
    both_zero = (sx == 0) & (sy == 0)
    angle = np.where(y == 0, np.sign(x) * 90.0, angle)
    exact = {"x": x, "y": y, "radius": radius, "angle": angle}
    internal = {"x": results[:, 2] / 64.0, "y": results[:, 3] / 64.0, "radius": results[:, 4] / 64.0,
                "angle": results[:, 5] / 256.0}
    if (results[both_zero, 5] != 0).any():
        print("accuracy check: a cluster with both sums 0 has an angle other than 0")
        failures += 1

    # Record fields as the ring stores them
    stored, bad_position = record_fields([pair[0] for pair in records], TYPE_POSITION, POSITION_FIELDS)
    polar, bad_polar = record_fields([pair[1] for pair in records], TYPE_POLAR, POLAR_FIELDS)
    stored.update(polar)
    for kind, bad in (("position", bad_position), ("polar", bad_polar)):
        if bad:
            print(f"accuracy check: {bad} {kind} records with a wrong type or a set unused bit")
            failures += 1

    def error_of(values, name):
        error = np.abs(values - exact[name])
        return np.where(both_zero, 0.0, error) if name == "angle" else error

    print(f"{'field':<8} {'limit':>8} {'record':>10} {'internal':>10}  worst record case")
    for name in LIMITS:
        error = error_of(stored[name], name)
        internal_error = error_of(internal[name], name)
        worst = int(np.argmax(error))
        print(f"{name:<8} {LIMITS[name]:>8} {error[worst]:>10.6f} {internal_error.max():>10.6f}  case {worst} "
              f"table set {sets[set_of_case[worst]][0]}, col {col[worst]} row {row[worst]} E {energy[worst]}")
        for number, (kind, _, _) in enumerate(sets):
            chosen = set_of_case == number
            print(f"{'':<8} {'':>8} {error[chosen].max():>10.6f} {internal_error[chosen].max():>10.6f}  "
                  f"{kind} tables, {int(chosen.sum())} cases")
        differ = int((stored[name] != internal[name]).sum())
        if differ:
            print(f"accuracy check: the {name} record field differs from the position unit's value in "
                  f"{differ} cases")
            failures += 1
        over = int((error > LIMITS[name]).sum())
        if over:
            print(f"accuracy check: {over} records exceed the {name} limit")
            failures += 1
        over = int((internal_error > LIMITS[name]).sum())
        if over:
            print(f"accuracy check: {over} positions exceed the {name} limit inside the unit")
            failures += 1
    if failures:
        print(f"accuracy check: {args.build} build FAILED")
        return 1
    print(f"accuracy check: {args.build} build passed")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    gen = sub.add_parser("generate")
    gen.add_argument("--build", choices=BUILDS, required=True)
    gen.add_argument("--out", required=True)
    gen.add_argument("--showers", type=int, default=100000)
    gen.add_argument("--seed", type=int, default=1)
    chk = sub.add_parser("check")
    chk.add_argument("--build", choices=BUILDS, required=True)
    chk.add_argument("--dir", required=True)
    args = parser.parse_args()
    start = time.time()
    status = generate(args) if args.command == "generate" else check(args)
    print(f"accuracy {args.command}: {time.time() - start:.1f} s")
    return status or 0


if __name__ == "__main__":
    sys.exit(main())

"""Cluster position: weighted sums, centroid, angle and radius"""

import math
from dataclasses import dataclass

from build import K_MAX

TYPE_POSITION = 0x0D8

XY_MIN = -(1 << 17)
XY_MAX = (1 << 17) - 1
ANGLE_LIMIT = 90 * 256
RADIUS_MAX = (1 << 18) - 1
CORDIC_STEPS = 18
GAIN = 636751
ATAN = [11796480, 6963869, 3679517, 1867780, 937515, 469214, 234664, 117339, 58671, 29335,
        14668, 7334, 3667, 1833, 917, 458, 229, 115]


@dataclass
class Position:
    sx: int
    sy: int
    x: int
    y: int
    radius: int
    angle: int


def default_columns(build):
    return [120 * (2 * c - build.cols + 1) for c in range(build.cols)]


def default_rows(build):
    rows = []
    for r in range(build.rows):
        centre = 120 * (2 * r - build.rows + 1)
        rows.append(centre + 160 if build.is_top(r) else centre - 160)
    return rows


def to_signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def line_sums(build, energies, frame, window, crystal):
    """Column and row sums of the best-hit energies in the 3x3 window of a seed"""
    k = min(window, K_MAX)
    col, row = build.position(crystal)
    top = build.is_top(row)
    best = {}
    for dc in (-1, 0, 1):
        for dr in (-1, 0, 1):
            c, r = col + dc, row + dr
            if not (0 <= c < build.cols and 0 <= r < build.rows) or build.is_top(r) != top:
                continue
            energy = 0
            for f in range(frame - k, frame + k + 1):
                grid = energies.get(f)
                if grid is not None:
                    energy = max(energy, int(grid[build.crystal(c, r)]))
            best[(dc, dr)] = energy
    colsum = [sum(e for (dc, _), e in best.items() if dc == k - 1) for k in range(3)]
    rowsum = [sum(e for (_, dr), e in best.items() if dr == k - 1) for k in range(3)]
    return colsum, rowsum


def weighted_sums(build, columns, rows, col, row, colsum, rowsum):
    sx = 0
    sy = 0
    for k in range(3):
        c = col - 1 + k
        r = row - 1 + k
        if 0 <= c < build.cols:
            sx += colsum[k] * columns[c]
        if 0 <= r < build.rows:
            sy += rowsum[k] * rows[r]
    return sx, sy


def reciprocal(energy):
    """(R, p) with R * 2^-(22+p) close to 1/energy"""
    p = energy.bit_length() - 1
    m = energy << (16 - p)
    i = (m >> 7) - 512
    divisor = 1025 + 2 * i
    r0 = ((1 << 25) + divisor) // (2 * divisor)
    d = (1 << 31) - m * r0
    return (r0 * d) >> 22, p


def shift(value, places):
    """floor(value * 2^places) for a signed integer"""
    return value << places if places >= 0 else value >> -places


def signed_length(value):
    return value.bit_length() if value >= 0 else (-value - 1).bit_length()


def centroid(sum_value, r, p):
    q = shift(sum_value, 8 - p)
    return min(max((q * r + (1 << 27)) >> 28, XY_MIN), XY_MAX)


def cordic(sx, sy):
    """(X18, Z18, L) of the vectoring rotation"""
    length = max(signed_length(sx), signed_length(sy))
    a = shift(sy, 24 - length)
    b = shift(sx, 24 - length)
    if sy < 0:
        a, b = -a - 1, -b - 1
    x, y, z = a, b, 0
    for n in range(CORDIC_STEPS):
        if y >= 0:
            x, y, z = x + (y >> n), y - (x >> n), z + ATAN[n]
        else:
            x, y, z = x - (y >> n), y + (x >> n), z - ATAN[n]
    return x, z, length


def position(sx, sy, energy):
    r, p = reciprocal(energy)
    x = centroid(sx, r, p)
    y = centroid(sy, r, p)
    rot_x, z, length = cordic(sx, sy)
    if sx == 0 and sy == 0:
        angle = 0
    else:
        angle = min(max((z + (1 << 9)) >> 10, -ANGLE_LIMIT), ANGLE_LIMIT)
    gain_r = (r * GAIN) >> 20
    s = 44 + p - length
    radius = min((rot_x * gain_r + (1 << (s - 1))) >> s, RADIUS_MAX)
    return Position(sx, sy, x, y, radius, angle)


def cluster_position(build, settings, energies, frame, window, cluster):
    col, row = build.position(cluster.crystal)
    colsum, rowsum = line_sums(build, energies, frame, window, cluster.crystal)
    assert sum(colsum) == cluster.energy == sum(rowsum)
    sx, sy = weighted_sums(build, settings.geo_cols, settings.geo_rows, col, row, colsum, rowsum)
    return position(sx, sy, cluster.energy)


def float_position(sx, sy, energy):
    """(x, y, radius, angle) in mm and degrees in float64"""
    x = sx / (16.0 * energy)
    y = sy / (16.0 * energy)
    angle = math.degrees(math.atan(x / y)) if y != 0 else (0.0 if x == 0 else math.copysign(90.0, x))
    return x, y, math.hypot(x, y), angle


# Records following each cluster record, at full precision
TYPE_POLAR = 0x0D9
XY_BITS = 18
RADIUS_BITS = 18
ANGLE_BITS = 16


def position_records(pos):
    """Position and polar records of one cluster"""
    mask_xy = (1 << XY_BITS) - 1
    xy = TYPE_POSITION << 55 | (pos.x & mask_xy) << 37 | (pos.y & mask_xy) << 19
    polar = TYPE_POLAR << 55 | (pos.radius & ((1 << RADIUS_BITS) - 1)) << 37
    polar |= (pos.angle & ((1 << ANGLE_BITS) - 1)) << 21
    return [xy, polar]


def signed_field(word, low, bits):
    value = word >> low & ((1 << bits) - 1)
    return value - (1 << bits) if value >> (bits - 1) else value


def split_position_records(xy, polar):
    """(x, y, radius, angle) in their record units, 1/64 mm and 1/256 degree"""
    if xy >> 55 != TYPE_POSITION or polar >> 55 != TYPE_POLAR:
        raise ValueError(f"not a position and polar record pair: {xy:016x} {polar:016x}")
    x = signed_field(xy, 37, XY_BITS)
    y = signed_field(xy, 19, XY_BITS)
    radius = polar >> 37 & ((1 << RADIUS_BITS) - 1)
    angle = signed_field(polar, 21, ANGLE_BITS)
    return x, y, radius, angle

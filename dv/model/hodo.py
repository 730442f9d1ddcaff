"""Hodoscope tile hits, persistency and cluster flags"""

from clusters import to_signed

PERSIST_MAX = 8


def tile_index(build, half, layer, tile):
    return (2 * half + layer) * build.tiles + tile


def layer_hits(values, hit_threshold, tile_threshold):
    """Hit flags of one layer of one half from its tile energies"""
    v = [e if e >= 1 and e >= hit_threshold else 0 for e in values]
    hits = []
    for t, own in enumerate(v):
        left = v[t - 1] if t > 0 else 0
        right = v[t + 1] if t + 1 < len(v) else 0
        hits.append(own > 0 and max(own, left + own, own + right) >= tile_threshold)
    return hits


def frame_hits(build, tiles, config):
    """Set of hit tile indices of one frame, tiles maps a tile index to its energy"""
    found = set()
    for half in (0, 1):
        for layer in (0, 1):
            values = [tiles.get(tile_index(build, half, layer, t), 0) for t in range(build.tiles)]
            for t, hit in enumerate(layer_hits(values, config["hit_threshold"], config["tile_threshold"])):
                if hit:
                    found.add(tile_index(build, half, layer, t))
    return found


def persistent(hits_by_frame, frame, persist):
    """Tiles hit in any released frame of [F-P+1, F], with P = persist + 1"""
    tiles = set()
    for f in range(frame - persist, frame + 1):
        tiles |= hits_by_frame.get(f, set())
    return tiles


def layer_hit(build, tiles, half, layer):
    return any(tile_index(build, half, layer, t) in tiles for t in range(build.tiles))


def in_range(range_entry, x):
    return to_signed(range_entry, 6) <= x <= to_signed(range_entry >> 8, 6)


def cluster_flags(build, tiles, half, x, match, ranges):
    """Decisions 4 to 7 as bits 3:0 (layer 1, layer 2, matched, matched with X)"""
    l1 = layer_hit(build, tiles, half, 0)
    l2 = layer_hit(build, tiles, half, 1)
    matched = False
    matched_x = False
    for a in range(build.tiles):
        if tile_index(build, half, 0, a) not in tiles:
            continue
        mask = match[half * build.tiles + a]
        for b in range(build.tiles):
            if not (mask >> b & 1) or tile_index(build, half, 1, b) not in tiles:
                continue
            matched = True
            if (in_range(ranges[tile_index(build, half, 0, a)], x)
                    and in_range(ranges[tile_index(build, half, 1, b)], x)):
                matched_x = True
    return int(l1) | int(l2) << 1 | int(matched) << 2 | int(matched_x) << 3


def layers_both_hit(build, tiles, half):
    return layer_hit(build, tiles, half, 0) and layer_hit(build, tiles, half, 1)


def single_with_hodo(bits, passed, ctrl, flags):
    """Singles decision bits 8:0 and pass, adding decisions 4 to 7 from the hodoscope flags"""
    bits = (bits & 0x1F) | flags << 5
    for n in range(4):
        if ctrl >> (3 + n) & 1 and not flags >> n & 1:
            passed = False
    return bits, passed

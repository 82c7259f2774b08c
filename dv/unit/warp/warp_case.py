#!/usr/bin/env python3
"""Write the stimulus and expected beats of the warp unit test."""

import os
import sys

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import dof_fixed  # noqa: E402

I64 = np.int64
TILE_W = 256
TILE_H = 192
WORD_PX = 8
LANES = 2
LEVELS = 3

PASS_FUSED = 0
PASS_STORED = 1
PASS_MEASURE = 3

# Packed widths, checked by the testbench against its own types
WORD_BITS = 8 + 8 + 3 * WORD_PX * 12 + 3 * WORD_PX + 2
PROP_BITS = 8 + 8 + LANES * 48 + 2
BEAT_BITS = 8 + 8 + 3 * LANES * 12 + 2 * LANES * 3 + 3 * LANES * 16 + LANES * 2 + 2

# Frames of the geometry styles: width, height, tile column and tile row
GEOMETRY = {
    "interior": (1920, 1080, 3, 3),
    "partial": (1000, 600, 4, 3),
    "corner_br": (1920, 1080, 8, 6),
    "corner_tl": (1920, 1080, 0, 0),
    "small": (200, 100, 0, 0),
    "tiny": (32, 32, 0, 0),
}

STOP_NONE = 0
STOP_ABORT = 1
STOP_RESET = 2

# name, level, kind, warp, geometry, flow style, flag density, words, prop and ready percentages,
# stop kind and cycle, chaining (1 in the cycle after the previous pass's last beat, 2 in the first
# cycle after the previous case's reset), job start before the case
CASES = [
    ("l0_plain_full", 0, PASS_FUSED, 0, "interior", "none", 0.01, 100, 100, 100, STOP_NONE, 0, 0, 1),
    ("l0_subpixel_full", 0, PASS_FUSED, 1, "interior", "random", 0.01, 100, 100, 100, STOP_NONE, 0, 0, 0),
    ("l0_subpixel_stalls", 0, PASS_FUSED, 1, "interior", "random", 0.02, 70, 60, 50, STOP_NONE, 0, 0, 0),
    ("l0_words_starved", 0, PASS_FUSED, 1, "interior", "random", 0.01, 25, 100, 90, STOP_NONE, 0, 0, 0),
    ("l0_prop_starved", 0, PASS_FUSED, 1, "interior", "random", 0.01, 100, 20, 90, STOP_NONE, 0, 0, 0),
    ("l0_fraction_sweep", 0, PASS_FUSED, 1, "interior", "sweep", 0.01, 90, 90, 80, STOP_NONE, 0, 0, 0),
    ("l0_integer_shifts", 0, PASS_FUSED, 1, "interior", "integer", 0.08, 80, 80, 70, STOP_NONE, 0, 0, 0),
    ("l0_reach", 0, PASS_FUSED, 1, "interior", "reach", 0.01, 95, 95, 95, STOP_NONE, 0, 0, 0),
    ("l0_flags_dense", 0, PASS_FUSED, 1, "interior", "halves", 0.25, 70, 70, 70, STOP_NONE, 0, 0, 0),
    ("l0_tile_edges", 0, PASS_FUSED, 1, "interior", "outward", 0.01, 90, 80, 85, STOP_NONE, 0, 0, 0),
    ("l0_partial_edge", 0, PASS_FUSED, 1, "partial", "random", 0.02, 75, 65, 60, STOP_NONE, 0, 0, 0),
    ("l0_corner_bottom_right", 0, PASS_FUSED, 1, "corner_br", "outward", 0.01, 100, 100, 100, STOP_NONE, 0, 0, 0),
    ("l0_corner_top_left", 0, PASS_FUSED, 1, "corner_tl", "inward", 0.01, 85, 85, 85, STOP_NONE, 0, 0, 0),
    ("l0_small_frame", 0, PASS_FUSED, 1, "small", "outward", 0.02, 80, 70, 75, STOP_NONE, 0, 0, 0),
    ("l1_subpixel", 1, PASS_FUSED, 1, "interior", "random", 0.02, 70, 60, 65, STOP_NONE, 0, 0, 0),
    ("l1_reach", 1, PASS_FUSED, 1, "interior", "reach", 0.01, 100, 100, 100, STOP_NONE, 0, 0, 0),
    ("l1_partial_edge", 1, PASS_FUSED, 1, "partial", "outward", 0.03, 80, 80, 70, STOP_NONE, 0, 0, 0),
    ("l1_integer_shifts", 1, PASS_FUSED, 1, "corner_br", "integer", 0.10, 90, 60, 80, STOP_NONE, 0, 0, 0),
    ("l1_plain", 1, PASS_FUSED, 0, "partial", "none", 0.05, 60, 100, 60, STOP_NONE, 0, 0, 0),
    ("l2_plain_stalls", 2, PASS_FUSED, 0, "partial", "none", 0.05, 55, 100, 45, STOP_NONE, 0, 0, 0),
    ("l2_measure", 2, PASS_MEASURE, 0, "corner_tl", "none", 0.03, 80, 100, 70, STOP_NONE, 0, 0, 0),
    ("l1_stored_no_beats", 1, PASS_STORED, 0, "interior", "none", 0.0, 100, 100, 100, STOP_NONE, 0, 0, 0),
    ("l0_plain_measure", 0, PASS_MEASURE, 0, "corner_br", "none", 0.02, 100, 100, 100, STOP_NONE, 0, 0, 0),
    ("chain_l1_first", 1, PASS_FUSED, 1, "interior", "random", 0.02, 85, 85, 85, STOP_NONE, 0, 0, 0),
    ("chain_l0_second", 0, PASS_FUSED, 1, "interior", "random", 0.01, 100, 100, 100, STOP_NONE, 0, 1, 0),
    ("chain_l0_third", 0, PASS_FUSED, 1, "interior", "halves", 0.03, 80, 90, 70, STOP_NONE, 0, 1, 0),
    ("abort_mid_pass", 0, PASS_FUSED, 1, "interior", "random", 0.02, 80, 80, 70, STOP_ABORT, 6000, 0, 0),
    ("after_abort", 0, PASS_FUSED, 1, "partial", "random", 0.02, 90, 80, 80, STOP_NONE, 0, 0, 1),
    ("abort_in_fill", 1, PASS_FUSED, 1, "interior", "random", 0.02, 90, 90, 90, STOP_ABORT, 120, 0, 0),
    ("after_fill_abort", 1, PASS_FUSED, 1, "interior", "reach", 0.02, 90, 90, 90, STOP_NONE, 0, 0, 1),
    ("reset_mid_pass", 0, PASS_FUSED, 1, "interior", "random", 0.02, 80, 80, 70, STOP_RESET, 9000, 0, 0),
    ("after_reset", 1, PASS_FUSED, 1, "partial", "random", 0.02, 80, 80, 80, STOP_NONE, 0, 0, 1),
    ("l0_ready_starved", 0, PASS_FUSED, 1, "partial", "random", 0.02, 100, 100, 12, STOP_NONE, 0, 0, 0),
    ("l1_corner_top_left", 1, PASS_FUSED, 1, "corner_tl", "inward", 0.02, 75, 90, 80, STOP_NONE, 0, 0, 0),
    ("chain_l0_before_l2", 0, PASS_FUSED, 1, "corner_br", "random", 0.01, 90, 90, 90, STOP_NONE, 0, 0, 0),
    ("chain_l2_plain", 2, PASS_FUSED, 0, "corner_br", "none", 0.05, 90, 100, 90, STOP_NONE, 0, 1, 0),
    ("abort_late", 0, PASS_FUSED, 1, "interior", "random", 0.02, 100, 100, 100, STOP_ABORT, 24900, 0, 0),
    ("after_late_abort", 0, PASS_FUSED, 0, "interior", "none", 0.02, 100, 100, 100, STOP_NONE, 0, 0, 1),
    ("reset_in_fill", 0, PASS_FUSED, 1, "interior", "random", 0.02, 100, 100, 100, STOP_RESET, 300, 0, 0),
    ("start_after_reset", 0, PASS_FUSED, 1, "small", "random", 0.02, 100, 100, 100, STOP_NONE, 0, 2, 1),
    ("l0_tiny_frame", 0, PASS_FUSED, 1, "tiny", "random", 0.02, 85, 85, 85, STOP_NONE, 0, 0, 0),
    ("l1_tiny_frame", 1, PASS_FUSED, 1, "tiny", "random", 0.02, 85, 85, 85, STOP_NONE, 0, 0, 0),
    ("l0_random_geometry", 0, PASS_FUSED, 1, "random", "random", 0.03, 75, 75, 75, STOP_NONE, 0, 0, 0),
    ("l1_random_geometry", 1, PASS_FUSED, 1, "random", "random", 0.03, 75, 75, 75, STOP_NONE, 0, 0, 0),
]


def pack(fields):
    """Pack (value, width) pairs, first pair most significant."""
    word = 0
    for value, width in fields:
        word = (word << width) | (int(value) & ((1 << width) - 1))
    return word


def pack_array(values, width):
    """Pack a flat list with element 0 least significant, as a packed SystemVerilog array."""
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (index * width)
    return word


def in_frame_bounds(geom):
    inside = geom.in_frame
    rows = np.nonzero(inside.any(axis=1))[0]
    cols = np.nonzero(inside.any(axis=0))[0]
    return int(cols[0]), int(cols[-1]), int(rows[0]), int(rows[-1])


def make_planes(rng, height, width, bounds):
    """Texture of the three frames, replicated outside the in-frame bounds as a loaded tile is."""
    col_first, col_last, row_first, row_last = bounds
    yy, xx = np.mgrid[0:height, 0:width]
    planes = []
    for t in (-1, 0, 1):
        value = (2048 + 1200 * np.sin((xx + 0.7 * t) * 0.37 + yy * 0.11)
                 * np.cos(yy * 0.29 - 0.4 * t) + rng.normal(0, 300, size=(height, width)))
        plane = np.clip(np.rint(value), 0, 4095).astype(I64)
        plane[rng.random((height, width)) < 0.01] = 4095
        plane[rng.random((height, width)) < 0.01] = 0
        rows = np.clip(np.arange(height), row_first, row_last)
        cols = np.clip(np.arange(width), col_first, col_last)
        planes.append(plane[np.ix_(rows, cols)])
    return planes


def make_flow(rng, style, level, height, width):
    reach = 256 * (16 >> level)
    shape = (height, width)
    r = np.arange(height)[:, None] + np.zeros(shape, dtype=I64)
    c = np.arange(width)[None, :] + np.zeros(shape, dtype=I64)
    if style == "none":
        return np.zeros(shape, I64), np.zeros(shape, I64), np.zeros(shape, I64)
    xp = rng.integers(-32768, 32768, size=shape)
    if style == "random":
        span = reach + 256
        up = rng.integers(-span, span + 1, size=shape)
        vp = rng.integers(-span, span + 1, size=shape)

        # Clear some fractions so single-axis and integer shifts appear
        up = np.where(rng.random(shape) < 0.15, up & ~255, up)
        vp = np.where(rng.random(shape) < 0.15, vp & ~255, vp)
        wild = rng.random(shape) < 0.002
        up = np.where(wild, rng.choice([-32768, 32767], size=shape), up)
        vp = np.where(rng.random(shape) < 0.002, rng.choice([-32768, 32767], size=shape), vp)
    elif style == "sweep":
        fx = (c * 7 + r) & 255
        fy = (r * 13 + c * 3) & 255
        up = (rng.integers(-4, 5, size=shape) << 8) + fx
        vp = (rng.integers(-4, 5, size=shape) << 8) + fy
        up = np.where((r + c) % 4 == 0, -up, up)
        vp = np.where((r + 2 * c) % 3 == 0, -vp, vp)
    elif style == "integer":
        top = reach // 256
        up = rng.integers(-top - 1, top + 2, size=shape) << 8
        vp = rng.integers(-top - 1, top + 2, size=shape) << 8
        one_axis = rng.random(shape) < 0.3
        up = np.where(one_axis, up + rng.integers(1, 256, size=shape), up)
        vp = np.where(rng.random(shape) < 0.3, vp + rng.integers(1, 256, size=shape), vp)
    elif style == "halves":
        top = reach // 128
        up = rng.integers(-top, top + 1, size=shape) * 128
        vp = rng.integers(-top, top + 1, size=shape) * 128
    elif style == "reach":
        edges = np.array([reach, reach - 1, reach + 1, reach - 255, reach - 256, reach + 255,
                          reach + 256, 0, 1, 255, 256], dtype=I64)
        edges = np.concatenate([edges, -edges])
        up = rng.choice(edges, size=shape)
        vp = rng.choice(edges, size=shape)
    elif style in ("outward", "inward"):
        # Point away from the tile centre (or towards it) with a sub-pixel part
        sign = 1 if style == "outward" else -1
        magnitude = rng.integers(0, reach + 512, size=shape)
        up = sign * np.where(c >= width // 2, 1, -1) * magnitude
        vp = sign * np.where(r >= height // 2, 1, -1) * rng.integers(0, reach + 512, size=shape)
    else:
        raise ValueError(style)
    return up.astype(I64), vp.astype(I64), xp.astype(I64)


def coverage(bad, up, vp, sign, geom):
    """Count the samples that reach the warp's special conditions."""
    height, width = bad.shape
    reach = dof_fixed.WARP_REACH[geom.level]
    r = np.arange(height)[:, None]
    c = np.arange(width)[None, :]
    py = 256 * r + sign * up
    px = 256 * c + sign * up
    y0, fy, x0, fx = py >> 8, py & 255, px >> 8, px & 255
    inside = geom.in_frame
    counts = {"zero_weight_flag": 0, "at_reach": 0, "frame_only": 0}
    zero_weight_flag = np.zeros(bad.shape, dtype=bool)
    frame_only = np.zeros(bad.shape, dtype=bool)
    for dy in (0, 1):
        for dx in (0, 1):
            ty, tx = y0 + dy, x0 + dx
            used = ((fy != 0) | (dy == 0)) & ((fx != 0) | (dx == 0))
            in_tile = (ty >= 0) & (ty < height) & (tx >= 0) & (tx < width)
            in_window = (np.abs(ty - r) <= reach) & (np.abs(tx - c) <= reach)
            cy, cx = np.clip(ty, 0, height - 1), np.clip(tx, 0, width - 1)
            zero_weight_flag |= ~used & in_tile & bad[cy, cx]
            frame_only |= used & in_tile & in_window & ~inside[cy, cx]
    counts["zero_weight_flag"] = int(zero_weight_flag.sum())
    counts["frame_only"] = int(frame_only.sum())
    counts["at_reach"] = int(((np.abs(up) == 256 * reach) | (np.abs(vp) == 256 * reach)).sum())
    return counts


def write_case(out_dir, index, spec, rng):
    (name, level, kind, warp, geometry, style, density, words_pct, prop_pct, ready_pct,
     stop_kind, stop_at, chained, job_start) = spec
    if geometry == "random":
        frame_w = int(rng.integers(32, 4097))
        frame_h = int(rng.integers(32, 4097))
        cols, rows = dof_fixed.tile_counts(frame_w, frame_h)
        tx = int(rng.choice([0, cols - 1, rng.integers(0, cols)]))
        ty = int(rng.choice([0, rows - 1, rng.integers(0, rows)]))
    else:
        frame_w, frame_h, tx, ty = GEOMETRY[geometry]
    height = TILE_H >> level
    width = TILE_W >> level
    geoms = [dof_fixed.tile_geometry(tx, ty, lvl, frame_w, frame_h) for lvl in range(LEVELS)]
    bounds = [in_frame_bounds(g) for g in geoms]
    geom = geoms[level]

    P, C, N = make_planes(rng, height, width, bounds[level])
    bad = [rng.random((height, width)) < density for _ in range(3)]
    up, vp, xp = make_flow(rng, style, level, height, width)

    # Expected samples and flags
    if warp:
        prev, inv_p, out_p = dof_fixed.warp(P, bad[0], up, vp, -1, geom)
        nxt, inv_n, out_n = dof_fixed.warp(N, bad[2], up, vp, +1, geom)
        beat_up, beat_vp, beat_xp = up, vp, xp
    else:
        prev, inv_p, out_p = P, bad[0], np.zeros_like(bad[0])
        nxt, inv_n, out_n = N, bad[2], np.zeros_like(bad[2])
        beat_up = beat_vp = beat_xp = np.zeros_like(up)
    has_words = kind != PASS_STORED
    has_prop = has_words and warp == 1

    prefix = os.path.join(out_dir, f"case{index}")
    word_count = height * width // WORD_PX if has_words else 0
    with open(prefix + "_words.hex", "w", encoding="ascii") as handle:
        for row in range(height if has_words else 0):
            for col in range(0, width, WORD_PX):
                samples = []
                flags = []
                for plane, flag in zip((P, C, N), bad):
                    samples += [plane[row, col + p] for p in range(WORD_PX)]
                    flags += [flag[row, col + p] for p in range(WORD_PX)]
                eol = int(col == width - WORD_PX)
                eop = int(eol and row == height - 1)
                word = pack([(row, 8), (col, 8), (pack_array(samples, 12), 3 * WORD_PX * 12),
                             (pack_array(flags, 1), 3 * WORD_PX), (eol, 1), (eop, 1)])
                handle.write(f"{word:x}\n")

    beat_count = height * width // LANES if has_words else 0
    prop_count = beat_count if has_prop else 0
    with open(prefix + "_prop.hex", "w", encoding="ascii") as handle:
        for row in range(height if has_prop else 0):
            for col in range(0, width, LANES):
                lanes = []
                for lane in range(LANES):
                    lanes.append(pack([(xp[row, col + lane], 16), (vp[row, col + lane], 16),
                                       (up[row, col + lane], 16)]))
                eol = int(col == width - LANES)
                eop = int(eol and row == height - 1)
                beat = pack([(row, 8), (col, 8), (pack_array(lanes, 48), LANES * 48), (eol, 1), (eop, 1)])
                handle.write(f"{beat:x}\n")

    with open(prefix + "_exp.hex", "w", encoding="ascii") as handle:
        for row in range(height if has_words else 0):
            for col in range(0, width, LANES):
                pix = [col + lane for lane in range(LANES)]
                bad_bits = [int(inv_p[row, c]) | (int(bad[1][row, c]) << 1) | (int(inv_n[row, c]) << 2)
                            for c in pix]
                raw_bits = [int(bad[0][row, c]) | (int(bad[1][row, c]) << 1) | (int(bad[2][row, c]) << 2)
                            for c in pix]
                outside = [int(out_p[row, c]) | (int(out_n[row, c]) << 1) for c in pix]
                eol = int(col == width - LANES)
                eop = int(eol and row == height - 1)
                beat = pack([
                    (row, 8), (col, 8),
                    (pack_array([prev[row, c] for c in pix], 12), 24),
                    (pack_array([C[row, c] for c in pix], 12), 24),
                    (pack_array([nxt[row, c] for c in pix], 12), 24),
                    (pack_array(bad_bits, 3), 6),
                    (pack_array(raw_bits, 3), 6),
                    (pack_array([beat_up[row, c] for c in pix], 16), 32),
                    (pack_array([beat_vp[row, c] for c in pix], 16), 32),
                    (pack_array([beat_xp[row, c] for c in pix], 16), 32),
                    (pack_array(outside, 2), 4),
                    (eol, 1), (eop, 1)])
                handle.write(f"{beat:x}\n")

    # Case line: counts, bounds of every level and the run settings
    fields = [name, level, kind, warp, word_count, prop_count, beat_count]
    for lvl in range(LEVELS):
        fields += list(bounds[lvl])
    fields += [words_pct, prop_pct, ready_pct, stop_kind, stop_at, chained, job_start]
    invalid = int(inv_p.sum() + inv_n.sum()) if warp else 0
    outside_count = int(out_p.sum() + out_n.sum()) if warp else 0
    print(f"warp case {name}: level {level}, {height}x{width}, warp {warp}, tile {tx},{ty} of "
          f"{frame_w}x{frame_h}, {invalid} invalid and {outside_count} outside samples")
    if warp:
        counts = [coverage(bad[f], up, vp, sign, geom) for f, sign in ((0, -1), (2, 1))]
        print("  " + ", ".join(f"{key} {counts[0][key] + counts[1][key]}" for key in counts[0]))
    return " ".join(str(v) for v in fields)


def main():
    out_dir = sys.argv[1]
    os.makedirs(out_dir, exist_ok=True)
    rng = np.random.default_rng(20261220)
    lines = [write_case(out_dir, index, spec, rng) for index, spec in enumerate(CASES)]
    with open(os.path.join(out_dir, "cases.txt"), "w", encoding="ascii") as handle:
        handle.write(f"{WORD_BITS} {PROP_BITS} {BEAT_BITS} {len(lines)}\n")
        for line in lines:
            handle.write(line + "\n")


if __name__ == "__main__":
    main()

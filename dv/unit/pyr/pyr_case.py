#!/usr/bin/env python3
"""Write the loader writes and expected coarse planes of the pyramid unit test."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import dof_fixed  # noqa: E402

PAD_W = dof_fixed.PAD_W
PAD_H = dof_fixed.PAD_H
CORE_W = dof_fixed.CORE_W
CORE_H = dof_fixed.CORE_H
HALO = dof_fixed.HALO
FRAME_WORDS_PER_ROW = PAD_W // 8
MASK_WORDS_PER_ROW = PAD_W // 32
L2_BASE = (PAD_H // 2) * (PAD_W // 2) // 8
COARSE_WORDS = L2_BASE + (PAD_H // 4) * (PAD_W // 4) // 8
SEL_MASK = 3

# Modes of a case
MODE_NORMAL = 0
MODE_OVERLAP = 1
MODE_ABORT = 2
MODE_RESET = 3


class Case:
    def __init__(self, name, depth12=0, mask_en=0, sat8=0, sat12=0, levels=3, write_pct=100,
                 frame_ready_pct=100, coarse_ready_pct=100, mode=MODE_NORMAL, stop_at=0,
                 first_bank=0, style="random", mask_pct=0.0, size=(900, 700), tiles=((1, 1),),
                 same_bank_after_stop=1):
        self.name = name
        self.depth12 = depth12
        self.mask_en = mask_en
        self.sat8 = sat8
        self.sat12 = sat12
        self.levels = levels
        self.write_pct = write_pct
        self.frame_ready_pct = frame_ready_pct
        self.coarse_ready_pct = coarse_ready_pct
        self.mode = mode
        self.stop_at = stop_at
        self.first_bank = first_bank
        self.style = style
        self.mask_pct = mask_pct
        self.size = size
        self.tiles = tiles
        self.same_bank_after_stop = same_bank_after_stop


CASES = [
    Case("random_8bit", style="random"),
    Case("random_12bit", depth12=1, write_pct=60, frame_ready_pct=80,
         style="random", first_bank=1),
    Case("masked_1pct", mask_en=1, mask_pct=0.01, write_pct=85, style="texture"),
    Case("masked_30pct", depth12=1, mask_en=1, mask_pct=0.30, style="texture"),
    Case("sat8_clusters", sat8=0xF0, sat12=0x100, style="sat_clusters", write_pct=90),
    Case("sat12_clusters", depth12=1, sat8=0x01, sat12=0xE00, mask_en=1, mask_pct=0.01,
         style="sat_clusters", first_bank=1),
    Case("flagged_regions", depth12=1, mask_en=1, sat12=0xFF0, style="flag_regions"),
    Case("all_masked", mask_en=1, mask_pct=1.0, style="texture", write_pct=70),
    Case("sat8_whole_frame", sat8=0x80, style="half_saturated"),
    Case("edge_corners", size=(470, 330), tiles=((0, 0), (2, 0), (0, 2), (2, 2)), style="texture",
         mask_en=1, mask_pct=0.02, write_pct=75),
    Case("edge_sides", depth12=1, size=(470, 330), tiles=((1, 0), (0, 1), (2, 1), (1, 2)),
         style="texture", sat12=0xF80, write_pct=100, first_bank=1),
    Case("edge_small_frame", size=(40, 33), tiles=((0, 0),), style="random", mask_en=1,
         mask_pct=0.05),
    Case("full_rate_12bit", depth12=1, style="random", write_pct=100, frame_ready_pct=100),
    Case("frame_ready_stalls", style="texture", write_pct=100, frame_ready_pct=55),
    Case("back_to_back", mode=MODE_OVERLAP, tiles=((0, 0), (1, 0), (2, 0)), style="texture",
         mask_en=1, mask_pct=0.01, sat8=0xFA, write_pct=100),
    Case("back_to_back_gaps", depth12=1, mode=MODE_OVERLAP, tiles=((1, 1), (2, 1)),
         style="random", first_bank=1, write_pct=50),
    Case("abort_mid_tile", mode=MODE_ABORT, stop_at=7000, tiles=((1, 1), (2, 1)), mask_en=1,
         mask_pct=0.01, style="texture", write_pct=90),
    Case("abort_after_last_write", depth12=1, mode=MODE_ABORT, stop_at=-1, tiles=((0, 1), (1, 1)),
         style="random", write_pct=100, same_bank_after_stop=0),
    Case("reset_mid_tile", mode=MODE_RESET, stop_at=12000, tiles=((1, 1), (1, 2)), style="texture",
         mask_en=1, mask_pct=0.01, write_pct=100, same_bank_after_stop=0),
    Case("levels_1", levels=1, mask_en=1, mask_pct=0.01, style="texture", tiles=((0, 0), (1, 0))),
    Case("levels_2", levels=2, depth12=1, sat12=0xFC0, style="random", write_pct=80, first_bank=1),
]


def frame_planes(rng, case):
    """Raw frame codes (8 or 12 bit) of t-1, t, t+1 and the validity plane."""
    width, height = case.size
    top = 4095 if case.depth12 else 255
    yy, xx = np.mgrid[0:height, 0:width]
    planes = []
    for t in range(3):
        if case.style == "random":
            plane = rng.integers(0, top + 1, size=(height, width))
        elif case.style == "half_saturated":
            plane = rng.integers(0, top + 1, size=(height, width))
            plane[:, : width // 2] = np.maximum(plane[:, : width // 2], (top + 1) // 2)
        else:
            value = (0.5 + 0.35 * np.sin(xx * 0.13 + 0.7 * t) * np.cos(yy * 0.09 - 0.4 * t)
                     + 0.1 * np.sin((xx + yy) * 0.031))
            plane = np.clip(np.rint(value * top + rng.normal(0, top * 0.02, size=(height, width))),
                            0, top).astype(np.int64)
        if case.style == "sat_clusters":
            code = case.sat12 if case.depth12 else case.sat8
            for _ in range(60):
                cy = rng.integers(0, height)
                cx = rng.integers(0, width)
                radius = rng.integers(1, 9)
                blob = (yy - cy) ** 2 + (xx - cx) ** 2 <= radius ** 2
                plane[blob] = rng.integers(code - 2, top + 1, size=int(blob.sum()))
            # Put exact threshold codes on a sparse lattice
            plane[5::17, 3::13] = code
            plane[9::23, 7::11] = code - 1
        if case.style == "flag_regions":
            plane[150:176, 400:450] = top
        planes.append(np.asarray(plane, dtype=np.int64))

    valid = rng.random((height, width)) >= case.mask_pct
    if case.style == "flag_regions":
        # Place every region inside the window of tile (1, 1), rows 144 to 335 and columns 208 to 463
        valid[:] = True
        # Fully masked block
        valid[160:200, 230:290] = False
        # Odd rows masked, so interior coarse pixels keep exactly half their weight
        valid[211:260:2, 300:400] = False
        # Odd rows masked plus a few even-row pixels, just below half
        valid[265:320:2, 220:300] = False
        valid[268:320:6, 223:300:5] = False
        # Odd columns masked
        valid[265:330, 321:460:2] = False
        # Scattered isolated defects
        valid &= rng.random((height, width)) >= 0.003
    return planes, valid


def saturated(code, case):
    if case.depth12:
        if case.sat12 == 0:
            return np.zeros(code.shape, dtype=bool)
        return code >= case.sat12
    if case.sat8 == 0:
        return np.zeros(code.shape, dtype=bool)
    return code >= case.sat8


def padded_tile(plane, tx, ty):
    height, width = plane.shape
    rows = np.clip(CORE_H * ty - HALO + np.arange(PAD_H), 0, height - 1)
    cols = np.clip(CORE_W * tx - HALO + np.arange(PAD_W), 0, width - 1)
    return plane[np.ix_(rows, cols)]


def loader_writes(rng, case, samples, valid):
    """The loader's writes of one tile in order: (sel, word, data) with data as an integer."""
    frame_writes = []
    for sel in range(3):
        for row in range(PAD_H):
            for wordcol in range(FRAME_WORDS_PER_ROW):
                data = 0
                for p in range(8):
                    data |= int(samples[sel][row, 8 * wordcol + p]) << (12 * p)
                frame_writes.append((sel, row * FRAME_WORDS_PER_ROW + wordcol, data))
    mask_writes = []
    for row in range(PAD_H):
        for maskcol in range(MASK_WORDS_PER_ROW):
            data = 0
            if case.mask_en:
                for b in range(32):
                    data |= int(valid[row, 32 * maskcol + b]) << b
            else:
                data = 0xFFFFFFFF
            mask_writes.append((SEL_MASK, row * MASK_WORDS_PER_ROW + maskcol, data))
    if case.mask_en:
        return mask_writes + frame_writes

    # Scatter the mask fill over spare slots of the frame planes
    slots = np.sort(rng.integers(0, len(frame_writes) + 1, size=len(mask_writes)))
    writes = []
    index = 0
    for slot, fill in zip(slots, mask_writes):
        writes.extend(frame_writes[index:slot])
        index = slot
        writes.append(fill)
    writes.extend(frame_writes[index:])
    return writes


def coarse_words(levels_samples, levels_flags, levels):
    """Expected coarse words of one frame: {cword: data}."""
    words = {}
    for level, base, per_row in ((1, 0, (PAD_W // 2) // 8), (2, L2_BASE, (PAD_W // 4) // 8)):
        # A two-level job has no L2 plane
        if level >= levels:
            continue
        sample = levels_samples[level]
        flag = levels_flags[level]
        for row in range(sample.shape[0]):
            for wordcol in range(per_row):
                data = 0
                for p in range(8):
                    col = 8 * wordcol + p
                    pixel = (int(flag[row, col]) << 12) | int(sample[row, col])
                    data |= pixel << (13 * p)
                words[base + row * per_row + wordcol] = data
    return words


def write_tile(out_dir, case, index, rng, planes, valid, tx, ty):
    top = 4095 if case.depth12 else 255
    tile_valid = padded_tile(valid, tx, ty)
    samples = []
    expected = {}
    flagged = []

    # Build each frame's L0 tile and flags, then both coarse levels
    for sel in range(3):
        code = padded_tile(planes[sel], tx, ty)
        assert code.max() <= top
        sample = code if case.depth12 else code << 4
        masked = ~tile_valid if case.mask_en else np.zeros(code.shape, dtype=bool)
        level_samples = [sample]
        level_flags = [masked | saturated(code, case)]
        for _ in range(2):
            coarse, flag = dof_fixed.pyramid_level(level_samples[-1], level_flags[-1])
            level_samples.append(coarse)
            level_flags.append(flag)
        samples.append(sample)
        for cword, data in coarse_words(level_samples, level_flags, case.levels).items():
            expected[(sel, cword)] = data
        flagged.append([int(f.sum()) for f in level_flags])

    writes = loader_writes(rng, case, samples, tile_valid)
    base = os.path.join(out_dir, f"{case.name}_t{index}")
    with open(base + ".in", "w", encoding="ascii") as stim:
        for sel, word, data in writes:
            stim.write(f"{sel:x} {word:x} {data:x}\n")
    with open(base + ".exp", "w", encoding="ascii") as exp:
        for (sel, cword), data in sorted(expected.items()):
            exp.write(f"{sel:x} {cword:x} {data:x}\n")
    assert len(expected) == 3 * {1: 0, 2: L2_BASE, 3: COARSE_WORDS}[case.levels]
    return len(writes), flagged


def main():
    out_dir = sys.argv[1]
    os.makedirs(out_dir, exist_ok=True)
    rng = np.random.default_rng(20261220)
    with open(os.path.join(out_dir, "cases.txt"), "w", encoding="ascii") as case_list:
        for case in CASES:
            planes, valid = frame_planes(rng, case)
            counts = []
            for index, (tx, ty) in enumerate(case.tiles):
                count, flagged = write_tile(out_dir, case, index, rng, planes, valid, tx, ty)
                counts.append(count)
                print(f"pyr case {case.name}: tile {index} ({tx}, {ty}) with {count} writes, "
                      f"flags per frame and level {flagged}")
            stop_at = case.stop_at if case.stop_at >= 0 else counts[0]
            case_list.write(f"{case.name} {case.depth12} {case.mask_en} {case.sat8:x} {case.sat12:x} "
                            f"{case.levels} {case.write_pct} {case.frame_ready_pct} "
                            f"{case.coarse_ready_pct} {case.mode} {stop_at} {case.first_bank} "
                            f"{case.same_bank_after_stop} {len(case.tiles)}\n")


if __name__ == "__main__":
    main()

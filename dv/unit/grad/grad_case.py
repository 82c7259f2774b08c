#!/usr/bin/env python3
"""Write the stimulus and expected beats of the gradient filter unit test."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import dof_fixed  # noqa: E402

TILE_W = 256
TILE_H = 192

# Name, level, k0, k1, spatial shift, temporal shift, alpha squared, lambda squared,
# input valid and output ready percentages, stimulus style
CASES = [
    ("l0_default", 0, 2, 1, 3, 3, 0x10000, 0x10000, 100, 100, "texture"),
    ("l0_stalls", 0, 2, 1, 3, 3, 0x00400, 0x00100, 60, 45, "texture"),
    ("l1_prop", 1, 2, 1, 3, 3, 0x01000, 0x02000, 80, 70, "moving"),
    ("l2_negative", 2, -3, 5, 2, 5, 0x000001, 0x000000, 70, 90, "texture"),
    ("l2_extreme", 2, 127, -128, 0, 12, 0xFFFFFF, 0xFFFFFF, 90, 60, "extreme"),
    ("l0_flat", 0, 2, 1, 3, 3, 0x10000, 0x10000, 100, 80, "flat"),
]


def frames(rng, style, height, width):
    if style == "flat":
        base = np.full((height, width), 1234, dtype=np.int64)
        return base, base.copy(), base.copy()
    if style == "extreme":
        return tuple(rng.choice([0, 4095], size=(height, width)).astype(np.int64) for _ in range(3))
    yy, xx = np.mgrid[0:height, 0:width]
    shift = 1.5 if style == "moving" else 0.6
    planes = []
    for t in (-1, 0, 1):
        value = (2048 + 900 * np.sin((xx - shift * t) * 0.21) * np.cos(yy * 0.17 + 0.3 * t)
                 + rng.normal(0, 40, size=(height, width)))
        planes.append(np.clip(np.rint(value), 0, 4095).astype(np.int64))
    return tuple(planes)


def main():
    out_dir = sys.argv[1]
    os.makedirs(out_dir, exist_ok=True)
    rng = np.random.default_rng(20261220)
    with open(os.path.join(out_dir, "cases.txt"), "w", encoding="ascii") as case_list:
        for name, level, k0, k1, ss, st, alpha, lam, in_pct, out_pct, style in CASES:
            height = TILE_H >> level
            width = TILE_W >> level
            P, C, N = frames(rng, style, height, width)
            bad = {key: rng.random((height, width)) < 0.01 for key in ("P", "C", "N")}
            up = rng.integers(-4096, 4096, size=(height, width))
            vp = rng.integers(-4096, 4096, size=(height, width))
            xp = rng.integers(-32768, 32768, size=(height, width))
            params = dof_fixed.Params(k0=k0, k1=k1, ss=ss, st=st, alpha_sq=alpha, lambda_sq=lam)
            grad = dof_fixed.gradients(P, C, N, bad, params, up, vp)
            input_bad = bad["P"] | bad["C"] | bad["N"]

            with open(os.path.join(out_dir, name + ".in"), "w", encoding="ascii") as stim:
                for row in range(height):
                    for col in range(0, width, 2):
                        fields = [row, col]
                        for plane in (P, C, N):
                            fields += [plane[row, col], plane[row, col + 1]]
                        for lane in (0, 1):
                            c = col + lane
                            fields.append(int(bad["P"][row, c]) | (int(bad["C"][row, c]) << 1)
                                          | (int(bad["N"][row, c]) << 2))
                        for plane in (up, vp, xp):
                            fields += [plane[row, col] & 0xFFFF, plane[row, col + 1] & 0xFFFF]
                        stim.write(" ".join(f"{int(v):x}" for v in fields) + "\n")

            with open(os.path.join(out_dir, name + ".exp"), "w", encoding="ascii") as exp:
                for row in range(height):
                    for col in range(0, width, 2):
                        fields = [row, col]
                        for lane in (0, 1):
                            c = col + lane
                            fields += [grad["Ix"][row, c] & 0x7FFF, grad["Iy"][row, c] & 0x7FFF,
                                       grad["Itp"][row, c] & 0x7FFF, grad["S1"][row, c],
                                       grad["e"][row, c], grad["w"][row, c],
                                       int(input_bad[row, c]) << 1,
                                       up[row, c] & 0xFFFF, vp[row, c] & 0xFFFF, xp[row, c] & 0xFFFF]
                        eol = int(col == width - 2)
                        fields += [eol, int(eol and row == height - 1)]
                        exp.write(" ".join(f"{int(v):x}" for v in fields) + "\n")

            case_list.write(f"{name} {level} {k0 & 0xFF:x} {k1 & 0xFF:x} {ss:x} {st:x} "
                            f"{alpha:x} {lam:x} {in_pct} {out_pct}\n")
            print(f"grad case {name}: {height}x{width} written")


if __name__ == "__main__":
    main()

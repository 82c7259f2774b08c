#!/usr/bin/env python3
"""Write the stimulus and expected beats of the SOR cascade unit test."""

import argparse
import os
import sys

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import dof_fixed  # noqa: E402

TILE_W = 256
TILE_H = 192
HALO = 16
LANES = 2

# Case list: name, level, omega, lambda squared, input valid and output ready percentages,
# interruption (0 none, 1 abort, 2 reset) and its cycle, stimulus style, frame bounds as
# fractions of the tile (first and last column, first and last row), and the pass kind (an SOR
# pass or a prior measurement). Alpha squared only shapes the reciprocal words, because the
# cascade never sees it.
CASES = [
    ("l2_full_rate", 2, 3, 0x10000, 100, 100, 0, 0, "typical", (0.0, 1.0, 0.0, 1.0), "sor"),
    ("l2_stalls", 2, 1, 0x0C000, 55, 60, 0, 0, "typical", (0.2, 1.0, 0.0, 0.7), "sor"),
    ("l2_extreme", 2, 3, 0xFFFFFF, 80, 70, 0, 0, "extreme", (0.0, 1.0, 0.0, 1.0), "sor"),
    ("l2_flat", 2, 2, 0x10000, 90, 90, 0, 0, "flat", (0.0, 1.0, 0.0, 1.0), "sor"),
    ("l2_steep", 2, 3, 0x10, 85, 75, 0, 0, "steep", (0.0, 1.0, 0.0, 1.0), "sor"),
    ("l2_abort", 2, 3, 0x10000, 70, 70, 1, 900, "typical", (0.0, 1.0, 0.0, 1.0), "sor"),
    ("l2_after_abort", 2, 3, 0x10000, 70, 70, 0, 0, "typical", (0.0, 0.6, 0.3, 1.0), "sor"),
    ("l2_reset", 2, 0, 0x10000, 80, 40, 2, 1500, "typical", (0.0, 1.0, 0.0, 1.0), "sor"),
    ("l2_after_reset", 2, 1, 0x10000, 80, 80, 0, 0, "mixed", (0.1, 1.0, 0.0, 1.0), "sor"),
    ("l1_full_rate", 1, 2, 0x10000, 100, 100, 0, 0, "typical", (0.0, 1.0, 0.0, 1.0), "sor"),
    ("l1_stalls", 1, 0, 0x20000, 50, 70, 0, 0, "typical", (0.0, 0.5, 0.0, 1.0), "sor"),
    ("l0_full_rate", 0, 3, 0x10000, 100, 100, 0, 0, "typical", (0.0, 1.0, 0.0, 1.0), "sor"),
    ("l0_stalls", 0, 1, 0x08000, 70, 50, 0, 0, "mixed", (0.0, 0.9, 0.4, 1.0), "sor"),
    ("l0_measure", 0, 3, 0x10000, 100, 100, 0, 0, "typical", (0.0, 1.0, 0.0, 1.0), "measure"),
    ("l0_measure_stalls", 0, 3, 0x10000, 60, 50, 0, 0, "mixed", (0.1, 0.8, 0.3, 1.0), "measure"),
    ("l0_measure_saturated", 0, 3, 0x10000, 90, 90, 0, 0, "wild", (0.0, 1.0, 0.0, 1.0), "measure"),
    ("l2_measure_edges", 2, 3, 0x10000, 75, 60, 0, 0, "extreme", (0.4, 1.0, 0.0, 0.5), "measure"),
    ("l0_measure_abort", 0, 3, 0x10000, 80, 80, 1, 6000, "typical", (0.0, 1.0, 0.0, 1.0), "measure"),
    ("l1_after_measure", 1, 1, 0x10000, 80, 70, 0, 0, "mixed", (0.0, 1.0, 0.0, 0.8), "sor"),
    ("l0_sum_limit", 0, 3, 0, 90, 80, 0, 0, "sum_limit", (0.0, 1.0, 0.0, 1.0), "sor"),
]


def pack(fields):
    """Pack (value, width) pairs, first pair most significant."""
    word = 0
    for value, width in fields:
        word = (word << width) | (int(value) & ((1 << width) - 1))
    return word


def make_state(rng, style, height, width):
    # Drive sum3 past 2^32-1
    # With Ix = Iy = 64, alpha squared 1 and lambda squared 0, Us and Vs follow about -2*(It' + Xa).
    # Rows of xi at 32767, 32767, -32768, -32768 keep its average swinging, so with It' set by row
    # phase U and V jump between their limits on nearly every core pixel in iteration 4.
    if style == "sum_limit":
        phase = np.broadcast_to(np.arange(height)[:, None] % 4, (height, width))
        flow = np.full((height, width, 3), -32768, dtype=np.int64)
        flow[..., 2] = np.where(phase < 2, 32767, -32768)
        ix = np.full((height, width), 64, dtype=np.int64)
        iy = ix.copy()
        itp = np.array([2048, -16384, -16384, 16383], dtype=np.int64)[phase]
        weight = np.ones((height, width), dtype=np.int64)
        return flow, ix, iy, itp, weight
    if style == "flat":
        flow = rng.integers(-300, 300, size=(height, width, 3))
        ix = np.zeros((height, width), dtype=np.int64)
        iy = np.zeros((height, width), dtype=np.int64)
        itp = np.zeros((height, width), dtype=np.int64)
        weight = np.ones((height, width), dtype=np.int64)
        return flow, ix, iy, itp, weight
    if style == "wild":
        flow = rng.choice([-32768, 32767], size=(height, width, 3))
        ix = rng.choice([-16384, 16383], size=(height, width))
        iy = rng.choice([-16384, 16383], size=(height, width))
        itp = rng.integers(-16384, 16384, size=(height, width))
        weight = (rng.random((height, width)) < 0.9).astype(np.int64)
        return flow, ix, iy, itp, weight
    spread = {"typical": 600, "mixed": 2500, "extreme": 16383, "steep": 3}[style]
    flow = np.clip(rng.normal(0, 800, size=(height, width, 3)), -32768, 32767).astype(np.int64)
    ix = rng.integers(-spread, spread + 1, size=(height, width))
    iy = rng.integers(-spread, spread + 1, size=(height, width))
    itp = rng.integers(-4 * spread, 4 * spread + 1, size=(height, width))
    weight = (rng.random((height, width)) < 0.9).astype(np.int64)
    if style == "steep":
        flow = rng.integers(-32768, 32768, size=(height, width, 3))
        itp = rng.integers(-16384, 16384, size=(height, width))
    if style in ("mixed", "extreme"):
        wild = rng.random((height, width)) < 0.05
        flow[wild] = rng.choice([-32768, -32767, 32766, 32767], size=(int(wild.sum()), 3))
        sharp = rng.random((height, width)) < 0.05
        ix[sharp] = rng.choice([-16384, 16383], size=int(sharp.sum()))
        iy[sharp] = rng.choice([-16384, 16383], size=int(sharp.sum()))
    ix = np.clip(ix, -16384, 16383)
    iy = np.clip(iy, -16384, 16383)
    itp = np.clip(itp, -16384, 16383)
    return flow, ix, iy, itp, weight


def write_case(out_dir, index, case):
    name, level, omega, lambda_sq, valid_pct, ready_pct, stop_kind, stop_at, style, bounds, kind = case
    rng = np.random.default_rng(1000 + index)
    width = TILE_W >> level
    height = TILE_H >> level
    halo = HALO >> level
    pairs = width // LANES
    print(f"sor_case: {name} {kind} {width}x{height} omega {omega} lambda {lambda_sq:#x} style {style}")

    flow, ix, iy, itp, weight = make_state(rng, style, height, width)
    alpha_sq = {"steep": 0x10, "sum_limit": 0x1}.get(style, 0x10000)
    denominator = alpha_sq + ix.astype(np.int64) ** 2 + iy.astype(np.int64) ** 2 + lambda_sq
    s1, exponent = dof_fixed.reciprocal(np.minimum(denominator, (1 << 30) - 1))
    flags = rng.integers(0, 4, size=(height, width))

    # In-frame bounds and the core mask
    col_first = int(bounds[0] * (width - 1))
    col_last = int(bounds[1] * (width - 1))
    row_first = int(bounds[2] * (height - 1))
    row_last = int(bounds[3] * (height - 1))
    rows = np.arange(height)[:, None]
    cols = np.arange(width)[None, :]
    core_mask = ((rows >= max(row_first, halo)) & (rows <= min(row_last, height - 1 - halo)) &
                 (cols >= max(col_first, halo)) & (cols <= min(col_last, width - 1 - halo)))

    grad = {"Ix": ix, "Iy": iy, "Itp": itp, "S1": s1, "e": exponent, "w": weight}

    # Measure the prior, or run the pass
    # A measurement pass sees It' = It, so the beat's temporal gradient is the model's It.
    measure = kind == "measure"
    residual = 0
    if measure:
        residual = dof_fixed.prior_residual(dict(grad, It=itp), flow, core_mask)
        saturated = " (saturated)" if residual == (1 << 32) - 1 else ""
        print(f"sor_case: {name} prior residual sum {residual}{saturated}")
        final = np.zeros_like(flow)
        sum3 = sum7 = 0
        sat_any = False
        sat_pix = np.zeros((height, width), dtype=np.int64)
    else:
        # Report how often the first iteration clamps q, to show the stimulus reaches the limits
        average = np.asarray(flow, dtype=np.int64)
        numer = ix * average[..., 0] + iy * average[..., 1] + ((itp + average[..., 2]) << 8)
        q_raw = (numer * s1 + (np.int64(1) << (exponent + 1))) >> (exponent + 2)
        q_clamped = int(((q_raw >= (1 << 23)) | (q_raw < -(1 << 23))).sum())
        print(f"sor_case: {name} about {q_clamped} q clamps in the first iteration")
        final, sum3, sum7, sat_any, sat_pix = dof_fixed.sor_pass(flow, grad, lambda_sq, omega, core_mask)
        for label, value in (("sum3", sum3), ("sum7", sum7)):
            if value == dof_fixed.SUM_MAX:
                print(f"sor_case: {name} {label} saturated at {value}")

    def grad_word(r, c):
        return pack([(flags[r, c], 2), (weight[r, c], 1), (exponent[r, c], 5), (s1[r, c], 16),
                     (itp[r, c], 15), (iy[r, c], 15), (ix[r, c], 15)])

    def flow_word(state, r, c):
        return pack([(state[r, c, 2], 16), (state[r, c, 1], 16), (state[r, c, 0], 16)])

    prefix = os.path.join(out_dir, f"case{index}")
    with open(prefix + "_grad.hex", "w") as grad_file, \
            open(prefix + "_flow.hex", "w") as flow_file, \
            open(prefix + "_out.hex", "w") as out_file:
        for r in range(height):
            for j in range(pairs):
                c = 2 * j
                eol = int(j == pairs - 1)
                eop = int(eol and r == height - 1)
                grads = [(grad_word(r, c + 1), 69), (grad_word(r, c), 69)]
                flows = [(flow_word(flow, r, c + 1), 48), (flow_word(flow, r, c), 48)]
                # The propagation flow is carried by the gradient beat but not used by the cascade.
                prop = [(rng.integers(0, 1 << 48), 48), (rng.integers(0, 1 << 48), 48)]
                grad_file.write(f"{pack([(r, 8), (c, 8)] + grads + prop + [(eol, 1), (eop, 1)]):063x}\n")
                flow_file.write(f"{pack([(r, 8), (c, 8)] + flows + [(eol, 1), (eop, 1)]):029x}\n")
                news = [(flow_word(final, r, c + 1), 48), (flow_word(final, r, c), 48)]
                sats = [(sat_pix[r, c + 1], 1), (sat_pix[r, c], 1)]
                out_file.write(f"{pack([(r, 8), (c, 8)] + news + grads + sats + [(eol, 1), (eop, 1)]):064x}\n")

    return (f"{name} {level} {omega} {lambda_sq} {col_first} {col_last} {row_first} {row_last} "
            f"{valid_pct} {ready_pct} {stop_kind} {stop_at} {sum3} {sum7} {int(sat_any)} "
            f"{int(measure)} {residual}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out_dir")
    args = parser.parse_args()
    os.makedirs(args.out_dir, exist_ok=True)
    lines = [write_case(args.out_dir, index, case) for index, case in enumerate(CASES)]
    with open(os.path.join(args.out_dir, "cases.txt"), "w") as listing:
        listing.write(f"{len(lines)}\n")
        listing.writelines(lines)
    print(f"sor_case: wrote {len(lines)} cases")


if __name__ == "__main__":
    main()

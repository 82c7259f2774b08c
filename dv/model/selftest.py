#!/usr/bin/env python3
# Model self-test

import dataclasses
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import dof_fixed as fx  # noqa: E402
import dof_float as fl  # noqa: E402
import gen_cases as gc  # noqa: E402
import measure_cases as mc  # noqa: E402

RESULTS = []


def check(name, ok, detail=""):
    RESULTS.append(bool(ok))
    print("%s %s %s" % ("PASS" if ok else "FAIL", name, detail), flush=True)


# Scalar SOR reference written pixel by pixel

def scalar_iteration(O, g, lam, m):
    H, W, _ = O.shape
    Z = np.zeros_like(O)
    satp = np.zeros((H, W), dtype=bool)

    def s16(a):
        return max(-32768, min(32767, a))

    for r in range(H):
        for c in range(W):
            cl = max(c - 1, 0)
            cr = min(c + 1, W - 1)
            up = O[0] if r == 0 else Z[r - 1]
            lo = O[H - 1] if r == H - 1 else O[r + 1]
            avg = [(int(up[cl][k]) + int(up[cr][k]) + int(lo[cl][k]) + int(lo[cr][k]) + 2) >> 2 for k in range(3)]
            ix, iy, itp = int(g["Ix"][r, c]), int(g["Iy"][r, c]), int(g["Itp"][r, c])
            s1, e, w = int(g["S1"][r, c]), int(g["e"][r, c]), int(g["w"][r, c])
            n = ix * avg[0] + iy * avg[1] + ((itp + avg[2]) << 8)
            q = max(-(1 << 23), min((1 << 23) - 1, (n * s1 + (1 << (e + 1))) >> (e + 2))) if w else 0
            fs = [s16(avg[0] - ((ix * q + (1 << 13)) >> 14)), s16(avg[1] - ((iy * q + (1 << 13)) >> 14)),
                  s16(avg[2] - ((lam * q + (1 << 21)) >> 22))]
            for k in range(3):
                fo = int(O[r, c, k])
                d = fs[k] - fo
                raw = fo + d + ((d * m) >> 2)
                Z[r, c, k] = s16(raw)
                satp[r, c] |= Z[r, c, k] != raw
    return Z, satp


def random_grad(rng, H, W, alpha, lam, big=False):
    span = 16000 if big else 600
    Ix = rng.integers(-span, span, (H, W))
    Iy = rng.integers(-span, span, (H, W))
    Itp = rng.integers(-span, span, (H, W))
    S1, e = fx.reciprocal(alpha + Ix * Ix + Iy * Iy + lam)
    return {"Ix": Ix, "Iy": Iy, "Itp": Itp, "S1": S1, "e": e, "w": (rng.random((H, W)) > 0.15).astype(np.int64)}


def test_sor_scalar():
    rng = np.random.default_rng(11)
    for trial, (H, W, big) in enumerate(((7, 9, False), (5, 12, True), (1, 6, False), (6, 1, True))):
        O = rng.integers(-30000 if big else -4000, 30000 if big else 4000, (H, W, 3))
        g = random_grad(rng, H, W, 1 << 10, 1 << 12, big)
        for m in range(4):
            Zv, sv = fx.sor_iteration(O, g, 1 << 12, m)
            Zs, ss = scalar_iteration(O, g, 1 << 12, m)
            check("sor_iteration vs scalar %dx%d big=%d omega=%d" % (H, W, big, m),
                  np.array_equal(Zv, Zs) and np.array_equal(sv, ss), "sat=%d" % ss.sum())


def test_reciprocal():
    D = np.unique(np.concatenate([np.arange(1, 5000), np.geomspace(5000, (1 << 30) - 1, 200000).astype(np.int64),
                                  np.array([(1 << 30) - 1, 1 << 16, (1 << 16) - 1, 1 << 29])]))
    S1, e = fx.reciprocal(D)
    approx = S1 * 2.0 ** (-16.0 - e)
    rel = np.abs(approx * D - 1.0)
    check("reciprocal relative error below 2^-13 (table and one Newton step)", rel.max() < 2.0 ** -13, "max %.3g mean %.3g" % (rel.max(), rel.mean()))
    check("reciprocal S1 in [2^15, 2^16)", S1.min() >= 1 << 15 and S1.max() < 1 << 16, "min %d max %d" % (S1.min(), S1.max()))
    check("reciprocal exponent", np.array_equal(e, np.floor(np.log2(D.astype(float))).astype(np.int64)))


def test_seed():
    seed = fx.seed_table()
    check("seed table length 64 and decreasing", len(seed) == 64 and np.all(np.diff(seed) < 0))
    check("seed table range", seed[0] <= 65535 and seed[-1] > 32768, "%d..%d" % (seed[-1], seed[0]))
    d = 32768 + 512 * np.arange(64) + 256
    err = np.abs(seed * d / 2.0 ** 31 - 1)
    check("seed table midpoint accuracy", err.max() < 1e-4, "max %.3g" % err.max())
    rcp = fx.rcp_table()
    flat = fx.pyramid_level(np.full((8, 8), 1234), np.zeros((8, 8), bool))[0]
    check("rcp table and full-weight pyramid", rcp[256] == 65536 and rcp[128] == 131072 and np.all(flat == 1234))


def test_pyramid_fill():
    rng = np.random.default_rng(3)
    S = rng.integers(0, 4096, (16, 16))
    bad = np.zeros((16, 16), bool)
    coarse, flag = fx.pyramid_level(S, bad)
    ref = np.zeros((8, 8), np.int64)
    for r in range(8):
        for c in range(8):
            acc = 0
            for i in range(-2, 3):
                for j in range(-2, 3):
                    acc += fx.GAUSS[i + 2] * fx.GAUSS[j + 2] * S[min(max(2 * r + i, 0), 15), min(max(2 * c + j, 0), 15)]
            ref[r, c] = (acc + 128) >> 8
    check("pyramid clean equals rnd(s_all, 8)", np.array_equal(coarse, ref) and not flag.any())
    bad[4, 4] = True
    coarse2, flag2 = fx.pyramid_level(S, bad)
    check("pyramid isolated defect filled", not flag2.any() and abs(int(coarse2[2, 2]) - int(ref[2, 2])) < 400)
    bad[:, :] = True
    coarse3, flag3 = fx.pyramid_level(S, bad)
    check("pyramid all-bad flagged", flag3.all() and np.array_equal(coarse3, ref))


def test_warp_identity():
    rng = np.random.default_rng(5)
    S = rng.integers(0, 4096, (48, 64))
    geom = fx.tile_geometry(1, 1, 2, 1920, 1080)
    zero = np.zeros((48, 64), np.int64)
    value, invalid, _ = fx.warp(S, np.zeros((48, 64), bool), zero, zero, 1, fx.tile_geometry(1, 1, 1, 1920, 1080))
    check("warp by zero flow is identity", np.array_equal(value, S) and not invalid.any())
    half = np.full((48, 64), 128)
    value, invalid, _ = fx.warp(S, np.zeros((48, 64), bool), half, zero, 1, fx.tile_geometry(1, 1, 1, 1920, 1080))
    expect = (S[:, :-1] * 128 + S[:, 1:] * 128) * 256 + (1 << 15) >> 16
    check("warp half-pixel shift", np.array_equal(value[:, :-1], expect) and invalid[:, -1].all() and not invalid[:, :-1].any())
    del geom


def test_gradients_scalar():
    rng = np.random.default_rng(9)
    H, W = 6, 7
    P, C, N = (rng.integers(0, 4096, (H, W)) for _ in range(3))
    bad = {"P": rng.random((H, W)) < 0.05, "C": np.zeros((H, W), bool), "N": np.zeros((H, W), bool)}
    up = rng.integers(-900, 900, (H, W))
    vp = rng.integers(-900, 900, (H, W))
    params = fx.Params(k0=3, k1=-1, ss=2, st=4, alpha_sq=777, lambda_sq=4321)
    g = fx.gradients(P, C, N, bad, params, up, vp)

    def at(A, r, c):
        return int(A[min(max(r, 0), H - 1), min(max(c, 0), W - 1)])

    def asum(r, c):
        return at(P, r, c) + 2 * at(C, r, c) + at(N, r, c)

    def s15(a):
        return max(-16384, min(16383, a))

    def rnd(a, s):
        return a if s == 0 else (a + (1 << (s - 1))) >> s

    k = {-1: -1, 0: 3, 1: -1}
    ok = True
    for r in range(H):
        for c in range(W):
            dx = sum(k[i] * (asum(min(max(r + i, 0), H - 1), c + 1) - asum(min(max(r + i, 0), H - 1), c - 1)) for i in (-1, 0, 1))
            dy = sum(k[j] * (asum(r + 1, min(max(c + j, 0), W - 1)) - asum(r - 1, min(max(c + j, 0), W - 1))) for j in (-1, 0, 1))
            dt = sum(k[i] * k[j] * (at(N, r + i, c + j) - at(P, r + i, c + j)) for i in (-1, 0, 1) for j in (-1, 0, 1))
            ix, iy, it = s15(rnd(dx, 2)), s15(rnd(dy, 2)), s15(rnd(dt, 4))
            itp = s15(it - rnd(ix * int(up[r, c]) + iy * int(vp[r, c]), 8))
            w = 0 if any(at(bad["P"], r + i, c + j) for i in (-1, 0, 1) for j in (-1, 0, 1)) else 1
            ok &= (int(g["Ix"][r, c]), int(g["Iy"][r, c]), int(g["It"][r, c]), int(g["Itp"][r, c]), int(g["w"][r, c])) == (ix, iy, it, itp, w)
    check("gradients vs scalar", ok)


# Scalar forward-backward check written pixel by pixel

def scalar_check(x, y, u, v, conf, flags, prior, params, rejected=False, failed=()):
    """Check one record; prior maps (x, y) to the tap record's (u, v, conf)."""
    large = abs(u) > 512 or abs(v) > 512
    px = 32 * x - u
    py = 32 * y - v
    outside = px < 0 or py < 0 or px > 32 * (params.width - 1) or py > 32 * (params.height - 1)
    used = []
    if not large and not outside:
        x0, frac_x, y0, frac_y = px // 32, px % 32, py // 32, py % 32
        for tap_x, tap_y, weight in ((x0, y0, (32 - frac_x) * (32 - frac_y)), (x0 + 1, y0, frac_x * (32 - frac_y)),
                                     (x0, y0 + 1, (32 - frac_x) * frac_y), (x0 + 1, y0 + 1, frac_x * frac_y)):
            if weight:
                used.append((tap_x, tap_y, weight))
    if any((tap_x, tap_y) in failed for tap_x, tap_y, _ in used):
        return 0, flags | 0x10, fx.CHECK_READ_ERR
    if large or rejected or any(prior[(tap_x, tap_y)][2] == 0 for tap_x, tap_y, _ in used):
        return conf, flags, fx.CHECK_UNCHECKED
    if outside:
        return min(conf, params.fb_conf_cap), flags | 0x80, fx.CHECK_OCCLUDED

    def s16(a):
        return max(-32768, min(32767, a))

    pu = (sum(w * prior[(tap_x, tap_y)][0] for tap_x, tap_y, w in used) + 512) // 1024
    pv = (sum(w * prior[(tap_x, tap_y)][1] for tap_x, tap_y, w in used) + 512) // 1024
    du = s16(pu - u)
    dv = s16(pv - v)
    threshold = (params.fb_alpha * (u * u + v * v + pu * pu + pv * pv)) // 65536 + 64 * params.fb_beta
    if du * du + dv * dv > threshold:
        return min(conf, params.fb_conf_cap), flags | 0x80, fx.CHECK_OCCLUDED
    return conf, flags, fx.CHECK_CONSISTENT


def prior_table(prior_u, prior_v, prior_conf):
    height, width = prior_u.shape
    return {(x, y): (int(prior_u[y, x]), int(prior_v[y, x]), int(prior_conf[y, x]))
            for y in range(height) for x in range(width)}


def compare_check(name, pixels, prior, params, rejected=False, failed=()):
    """Check (x, y, u, v, conf, flags) rows with the model and with the scalar check."""
    rows = np.array(pixels, dtype=np.int64).reshape(-1, 6)
    mask = np.zeros((params.height, params.width), dtype=bool)
    for x, y in failed:
        mask[y, x] = True
    conf, flags, outcome = fx.forward_backward_check(rows[:, 0], rows[:, 1], rows[:, 2], rows[:, 3], rows[:, 4],
                                                     rows[:, 5], prior, params, rejected, mask)
    table = prior_table(*prior)
    wrong = 0
    expected = []
    for k, (x, y, u, v, c, f) in enumerate(rows.tolist()):
        want = scalar_check(x, y, u, v, c, f, table, params, rejected, set(failed))
        expected.append(want[2])
        seen = (int(conf[k]), int(flags[k]), int(outcome[k]))
        if want != seen:
            if wrong < 3:
                print("  pixel x %d y %d u %d v %d: model %s, scalar %s" % (x, y, u, v, seen, want), flush=True)
            wrong += 1
    counts = np.bincount(np.array(expected, dtype=np.int64), minlength=4)
    check("check %s vs scalar" % name, wrong == 0,
          "%d pixels, %d differ, outcomes %s" % (len(rows), wrong, counts.tolist()))
    return [int(o) for o in outcome], counts


def uniform_prior(params, u, v, conf=100):
    shape = (params.height, params.width)
    return np.full(shape, u), np.full(shape, v), np.full(shape, conf)


def test_check_random():
    rng = np.random.default_rng(41)
    params = fx.Params(width=40, height=36, fb_conf_cap=17)
    shape = (params.height, params.width)
    base_u = 100 + rng.integers(-3, 4, shape)
    base_v = -60 + rng.integers(-3, 4, shape)
    wild = rng.random(shape) < 0.05
    prior_u = np.where(wild, rng.integers(-32768, 32768, shape), base_u)
    prior_v = np.where(wild, rng.integers(-32768, 32768, shape), base_v)
    prior_conf = np.where(rng.random(shape) < 0.15, 0, rng.integers(1, 256, shape))
    prior = (prior_u, prior_v, prior_conf)

    # Mix flows near the prior, random flows and wild ones
    pixels = []
    for _ in range(20000):
        x = int(rng.integers(0, params.width))
        y = int(rng.integers(0, params.height))
        kind = rng.random()
        if kind < 0.5:
            u = int(100 + rng.integers(-30, 31))
            v = int(-60 + rng.integers(-30, 31))
        elif kind < 0.9:
            u, v = (int(a) for a in rng.integers(-600, 601, 2))
        else:
            u, v = (int(a) for a in rng.integers(-32768, 32768, 2))
        pixels.append((x, y, u, v, int(rng.integers(0, 256)), int(rng.integers(0, 128))))
    failed = {(int(rng.integers(0, params.width)), int(rng.integers(0, params.height))) for _ in range(40)}
    _, counts = compare_check("random pixels", pixels, prior, params, failed=failed)
    check("check random pixels reach every outcome", (counts > 100).all(), str(counts.tolist()))
    compare_check("random pixels, prior rejected", pixels[:3000], prior, params, rejected=True, failed=failed)
    widest = dataclasses.replace(params, fb_alpha=0xFFFF, fb_beta=0xFFFF, fb_conf_cap=255)
    compare_check("random pixels, widest tolerances", pixels[:3000], prior, widest)
    tightest = dataclasses.replace(params, fb_alpha=0, fb_beta=0, fb_conf_cap=0)
    compare_check("random pixels, zero tolerances", pixels[:3000], prior, tightest)


def test_check_edges():
    rng = np.random.default_rng(43)
    params = fx.Params(width=37, height=33, fb_conf_cap=5)
    shape = (params.height, params.width)
    w, h = params.width, params.height
    prior = (rng.integers(-80, 80, shape), rng.integers(-80, 80, shape), np.where(rng.random(shape) < 0.1, 0, 100))

    # Send flows around every frame edge
    pixels = []
    for x in (0, 1, 2, w - 3, w - 2, w - 1):
        for y in (0, 1, h // 2, h - 2, h - 1):
            for u in (-70, -64, -33, -32, -31, -1, 0, 1, 31, 32, 33, 64, 70):
                for v in (-33, -32, -1, 0, 1, 32, 33):
                    pixels.append((x, y, u, v, 200, 0))
    compare_check("taps at frame edges", pixels, prior, params)

    # Land p exactly on each edge and one step beyond, with the prior equal to the flow
    cases = [((w - 2, 3, -32, 0), fx.CHECK_CONSISTENT), ((w - 2, 3, -33, 0), fx.CHECK_OCCLUDED),
             ((1, 3, 32, 0), fx.CHECK_CONSISTENT), ((1, 3, 33, 0), fx.CHECK_OCCLUDED),
             ((3, h - 2, 0, -32), fx.CHECK_CONSISTENT), ((3, h - 2, 0, -33), fx.CHECK_OCCLUDED),
             ((3, 1, 0, 32), fx.CHECK_CONSISTENT), ((3, 1, 0, 33), fx.CHECK_OCCLUDED),
             ((w - 1, h - 1, 0, 0), fx.CHECK_CONSISTENT), ((0, 0, 0, 0), fx.CHECK_CONSISTENT)]
    for (x, y, u, v), want in cases:
        outcome, _ = compare_check("p at x %d y %d from u %d v %d" % (x - u / 32, y - v / 32, u, v),
                                   [(x, y, u, v, 200, 3)], uniform_prior(params, u, v), params)
        check("p at x %g y %g gives outcome %d" % (x - u / 32, y - v / 32, want), outcome[0] == want,
              "seen %d" % outcome[0])


def test_check_unused_taps():
    params = fx.Params(width=40, height=36, fb_conf_cap=9)
    w = params.width

    # Make every record but the used taps conf 0 and failed
    cases = [("p on a record", (10, 10, 96, 0), [(7, 10)]),
             ("p between two columns", (10, 10, 91, 0), [(7, 10), (8, 10)]),
             ("p between two rows", (10, 10, 0, -70), [(10, 12), (10, 13)]),
             ("p on the right frame edge", (w - 2, 5, -32, 0), [(w - 1, 5)])]
    for name, (x, y, u, v), taps in cases:
        prior_u, prior_v, prior_conf = uniform_prior(params, u, v)
        prior_conf = np.zeros_like(prior_conf)
        for tap_x, tap_y in taps:
            prior_conf[tap_y, tap_x] = 100
        failed = [(tap_x, tap_y) for tap_x in range(w) for tap_y in range(params.height)
                  if (tap_x, tap_y) not in taps]
        outcome, _ = compare_check("%s, other taps conf 0 and failed" % name, [(x, y, u, v, 50, 0)],
                                   (prior_u, prior_v, prior_conf), params, failed=failed)
        check("%s, zero-weight taps have no effect" % name, outcome[0] == fx.CHECK_CONSISTENT,
              "outcome %d" % outcome[0])

        # Make one used tap conf 0, then failed
        for tap in taps:
            zero = prior_conf.copy()
            zero[tap[1], tap[0]] = 0
            outcome, _ = compare_check("%s, used tap %s conf 0" % (name, tap), [(x, y, u, v, 50, 0)],
                                       (prior_u, prior_v, zero), params)
            check("%s, used tap %s conf 0 leaves it unchecked" % (name, tap), outcome[0] == fx.CHECK_UNCHECKED)
            outcome, _ = compare_check("%s, used tap %s failed" % (name, tap), [(x, y, u, v, 50, 0)],
                                       (prior_u, prior_v, zero), params, failed=[tap])
            check("%s, used tap %s failed gives the read error" % (name, tap), outcome[0] == fx.CHECK_READ_ERR)


def test_check_large_flow():
    params = fx.Params(width=40, height=36)
    for u, v in ((512, 0), (513, 0), (-512, 0), (-513, 0), (0, 512), (0, 513), (0, -512), (0, -513),
                 (512, -512), (-512, 513), (513, 513)):
        want = fx.CHECK_UNCHECKED if max(abs(u), abs(v)) > 512 else fx.CHECK_CONSISTENT
        outcome, _ = compare_check("flow u %d v %d" % (u, v), [(20, 18, u, v, 80, 0)], uniform_prior(params, u, v),
                                   params)
        check("flow u %d v %d gives outcome %d" % (u, v, want), outcome[0] == want, "seen %d" % outcome[0])

    # Take a large flow whose p lies outside the frame
    outcome, _ = compare_check("large flow out of the frame", [(2, 18, 513, 0, 80, 0)], uniform_prior(params, 0, 0),
                               params)
    check("large flow out of the frame is unchecked", outcome[0] == fx.CHECK_UNCHECKED)


def test_check_threshold():
    for alpha, beta, pu, pv in ((0, 8, 0, 0), (0x028F, 8, 100, -40), (0x028F, 0, 37, 250), (0x2000, 3, -300, 120),
                                (0xFFFF, 1, 5, 7)):
        params = fx.Params(width=40, height=36, fb_alpha=alpha, fb_beta=beta, fb_conf_cap=11)

        # Search the flows whose D2 meets the threshold exactly or passes it by the least step
        u, v = np.meshgrid(np.arange(-512, 513), np.arange(-512, 513))
        margin = (pu - u) ** 2 + (pv - v) ** 2 - (alpha * (u * u + v * v + pu * pu + pv * pv)) // 65536 - 64 * beta
        exact = np.argwhere(margin == 0)[:20]
        above = np.argwhere(margin == margin[margin > 0].min())[:20]
        pixels = [(20, 18, int(u[i, j]), int(v[i, j]), 200, 0) for i, j in exact]
        pixels += [(20, 18, int(u[i, j]), int(v[i, j]), 200, 0) for i, j in above]
        if not exact.size or not above.size:
            check("threshold search alpha %d beta %d" % (alpha, beta), False, "no flow meets the threshold")
            continue
        outcome, _ = compare_check("threshold alpha %d beta %d" % (alpha, beta), pixels,
                                   uniform_prior(params, pu, pv), params)
        check("D2 equal to T + 64*FB_BETA is consistent, alpha %d beta %d" % (alpha, beta),
              all(o == fx.CHECK_CONSISTENT for o in outcome[:len(exact)]), "%d flows" % len(exact))
        check("D2 just above T + 64*FB_BETA is occluded, alpha %d beta %d" % (alpha, beta),
              all(o == fx.CHECK_OCCLUDED for o in outcome[len(exact):]), "%d flows" % len(above))


def test_check_window():
    rng = np.random.default_rng(47)
    params = fx.Params(width=1000, height=700, flow_stride=8016)
    job = fx.Job(prior=0x123450, prior_en=1, fb_en=1)
    cols, rows = fx.tile_counts(params.width, params.height)
    outside = 0
    for _ in range(20000):
        x = int(rng.integers(0, params.width))
        y = int(rng.integers(0, params.height))
        u, v = (int(a) for a in rng.integers(-512, 513, 2))
        px, py = 32 * x - u, 32 * y - v
        if px < 0 or py < 0 or px > 32 * (params.width - 1) or py > 32 * (params.height - 1):
            continue
        y_lo, y_hi, x_lo, x_hi = fx.tile_window(x // 224, y // 160, params.width, params.height)
        taps = [(px // 32, py // 32)]
        if px % 32:
            taps.append((px // 32 + 1, py // 32))
        if py % 32:
            taps.append((px // 32, py // 32 + 1))
        if px % 32 and py % 32:
            taps.append((px // 32 + 1, py // 32 + 1))
        outside += sum(1 for tap_x, tap_y in taps if not (x_lo <= tap_x <= x_hi and y_lo <= tap_y <= y_hi))
    check("every used tap of a checked pixel lies in its tile's window", outside == 0, "%d taps outside" % outside)

    # List every tile's beats from its records
    total = 0
    ok = True
    for ty in range(rows):
        for tx in range(cols):
            y_lo, y_hi, x_lo, x_hi = fx.tile_window(tx, ty, params.width, params.height)
            expected = []
            for y in range(y_lo, y_hi + 1):
                row_beats = sorted({(job.prior + y * params.flow_stride + 8 * x) >> 4 for x in range(x_lo, x_hi + 1)})
                expected += [16 * beat for beat in row_beats]
            seen = fx.check_stream_beats(params, job, tx, ty)
            ok &= seen == expected
            bursts = fx.check_stream_bursts(params, job, tx, ty)
            flat = [first + 16 * k for first, count in bursts for k in range(count)]
            ok &= flat == expected
            ok &= all(1 <= count <= 16 and first // 4096 == (first + 16 * count - 1) // 4096 for first, count in bursts)
            ok &= all((tx, ty) in fx.check_beat_tiles(params, job, addr) for addr in expected[::97])
            ok &= all(y_lo <= y <= y_hi for addr in expected for _, y in fx.check_beat_records(params, job, addr))
            total += len(expected)
    check("check stream beats in row order, bursts and readers", ok, "%d beats over %d tiles" % (total, cols * rows))

    # Count the bytes of the check stream in the traffic expectation
    info = {"width": params.width, "height": params.height, "depth": 8, "levels": 3, "prev": 0x1000000,
            "cur": 0x2000000, "next": 0x3000000, "frame_stride": 1024, "mask": 0, "mask_stride": 128, "mask_en": 0,
            "prior": job.prior, "prior_en": 1, "out": 0x4000000, "flow_stride": params.flow_stride, "stats": 0,
            "stats_en": 1}
    plain_read, plain_write = mc.traffic_expectation(info)
    info["fb_en"] = 1
    check_read, check_write = mc.traffic_expectation(info)
    check("traffic expectation adds exactly the check stream", check_read - plain_read == 16 * total
          and check_write == plain_write, "%d bytes added, %d expected" % (check_read - plain_read, 16 * total))


def test_check_registers():
    defaults = fx.Params().to_regs()
    check("check parameter reset values", (defaults[0x44], defaults[0x48], defaults[0x4C]) == (0x028F, 0x0008, 0),
          "%x %x %x" % (defaults[0x44], defaults[0x48], defaults[0x4C]))
    blank = fx.Params.from_regs({})
    check("check parameters default from reset", (blank.fb_alpha, blank.fb_beta, blank.fb_conf_cap) == (0x028F, 8, 0))
    params = fx.Params.from_regs({0x44: 0xFFFF1234, 0x48: 0x00055678, 0x4C: 0x1AB})
    check("check parameter fields", (params.fb_alpha, params.fb_beta, params.fb_conf_cap) == (0x1234, 0x5678, 0xAB))
    check("check enable in JOB_CTRL bit 20", fx.Job(tag=5, fb_en=1).ctrl() == 0x100005)
    params = fx.Params(width=64, height=64, frame_stride=64, mask_stride=8, flow_stride=512)
    check("check without the prior is illegal", not fx.is_legal(params, fx.Job(fb_en=1, prior_en=0)))
    check("check with the prior is legal", fx.is_legal(params, fx.Job(fb_en=1, prior_en=1)))


def check_job_setup(levels, stop_thresh=0, reject_thresh=0):
    spec = {"width": 260, "height": 180, "depth": 12, "seed": 45, "motion": {"shift": [1.4, -0.8]}}
    seq = gc.make_sequence(spec)
    layout = gc.simple_layout(seq)
    rng = np.random.default_rng(46)
    prior = gc.synthetic_prior(seq, rng, zero_fraction=0.05)

    # Shift the prior of one patch so the check flags it
    records = prior.reshape(seq.height, seq.width, 8)
    u, v, xi, conf, flags = fx.decode_records(records.reshape(seq.height, -1), seq.width)
    u[60:90, 200:240] += 120
    v[20:40, 30:60] -= 700
    prior = fx.encode_records(u, v, xi, conf, flags)
    memory = fx.Memory()
    job = gc.place_sequence(memory, seq, layout, tag=0x77, prior=prior)
    params = fx.Params(width=seq.width, height=seq.height, depth=1, levels=levels, frame_stride=layout["frame_stride"],
                       mask_stride=layout["mask_stride"], flow_stride=layout["flow_stride"], passes=(2, 1, 2),
                       stop_thresh=stop_thresh, reject_thresh=reject_thresh, fb_conf_cap=23)
    return memory, job, params


def expected_check(plain, params, job, memory, failed_by_tile):
    """Records and statistics of a check job from the scalar check on the plain job's records."""
    raw = memory.read_rows(job.prior, params.flow_stride, params.height, 8 * params.width)
    prior_u, prior_v, _, prior_conf, _ = fx.decode_records(raw, params.width)
    table = prior_table(prior_u, prior_v, prior_conf)
    fields = plain.fields
    conf = fields["conf"].copy()
    flags = fields["flags"].copy()
    outcome = np.full(conf.shape, -1)
    for (tx, ty), info in plain.tiles.items():
        rejected = bool(info["tile_flags"] & fx.FLAG_PRIOR_REJ)
        failed = failed_by_tile.get((tx, ty), set())
        for y in range(160 * ty, min(params.height, 160 * ty + 160)):
            for x in range(224 * tx, min(params.width, 224 * tx + 224)):
                conf[y, x], flags[y, x], outcome[y, x] = scalar_check(
                    x, y, int(fields["u"][y, x]), int(fields["v"][y, x]), int(conf[y, x]), int(flags[y, x]), table,
                    params, rejected, failed)
    records = fx.encode_records(fields["u"], fields["v"], fields["xi"], conf, flags)
    stats = list(plain.stats)
    bins = np.minimum(15, (np.abs(fields["u"]) + np.abs(fields["v"])) >> params.stats_shift)
    stats[:16] = np.bincount(bins.ravel(), minlength=16).tolist()
    stats[16] = int((conf == 0).sum())
    stats[22] = int((outcome == fx.CHECK_OCCLUDED).sum())
    stats[23] = int(((outcome == fx.CHECK_UNCHECKED) | (outcome == fx.CHECK_READ_ERR)).sum())
    return records, stats, outcome


def test_check_job():
    first = None
    for levels, stop_thresh, reject_thresh in ((1, 0, 0), (3, 1, 0), (2, 0, 100)):
        name = "%d level(s)%s%s" % (levels, ", early stop" if stop_thresh else "",
                                    ", rejection" if reject_thresh else "")
        memory, job, params = check_job_setup(levels, stop_thresh, reject_thresh)
        plain = fx.run_job(memory, job, params)
        checked_job = dataclasses.replace(job, fb_en=1)
        start = time.time()
        result = fx.run_job(memory, checked_job, params)
        print("  %s: check job in %.1f s, tile flags %s" % (name, time.time() - start,
              sorted(info["tile_flags"] for info in result.tiles.values())), flush=True)
        records, stats, outcome = expected_check(plain, params, checked_job, memory, {})
        counts = np.bincount(outcome.ravel(), minlength=4).tolist()
        check("check job %s records vs scalar" % name, np.array_equal(result.records, records), "outcomes %s" % counts)
        check("check job %s statistics" % name, result.stats == stats, "words 16 to 24 %s" % result.stats[16:25])
        check("check job %s status and log" % name, result.status == fx.STATUS_DONE and not result.errlog)
        check("check job %s leaves flow and residual alone" % name,
              all(np.array_equal(result.fields[k], plain.fields[k]) for k in ("u", "v", "xi"))
              and result.stats[17:22] == plain.stats[17:22] and result.stats[24] == plain.stats[24])

        # Merge the guard and the pass limit into UNSETTLED
        tile_ok = True
        limit_tiles = 0
        for (tx, ty), info in plain.tiles.items():
            core = plain.fields["flags"][160 * ty:160 * ty + 160, 224 * tx:224 * tx + 224]
            unsettled = bool(info["tile_flags"] & (fx.FLAG_DIVERGED | fx.FLAG_PASS_LIMIT))
            limit_tiles += bool(info["tile_flags"] & fx.FLAG_PASS_LIMIT)
            tile_ok &= bool(np.all((core & fx.FLAG_UNSETTLED) != 0) == unsettled)
            tile_ok &= not np.any(core & fx.FLAG_OCCLUDED)
        check("job %s without the check: UNSETTLED per tile, OCCLUDED never, word 24" % name,
              tile_ok and plain.stats[24] == limit_tiles and plain.stats[22:24] == [0, 0],
              "%d pass-limit tiles" % limit_tiles)
        if levels == 3:
            check("job %s reaches the pass limit" % name, limit_tiles > 0)
        if reject_thresh:
            rejected = sum(1 for info in plain.tiles.values() if info["tile_flags"] & fx.FLAG_PRIOR_REJ)
            check("job %s rejects the prior in some tiles but not all" % name, 0 < rejected < len(plain.tiles),
                  "%d of %d" % (rejected, len(plain.tiles)))
        if first is None:
            first = (plain, result, memory, checked_job, params)
    test_check_read_errors(*first)


def test_check_read_errors(plain, clean, memory, job, params):
    # Fail a beat that tiles 0,0 and 1,0 both read, in tile 1,0 only
    addr = job.prior + 50 * params.flow_stride + 8 * 226
    readers = fx.check_beat_tiles(params, job, addr)
    check("shared check beat is read by tiles 0,0 and 1,0", readers == [(0, 0), (1, 0)], str(readers))

    # Fail a beat of tile 0,1's top window row that no pixel uses
    quiet = job.prior + 144 * params.flow_stride + 8 * 100

    # Name a beat outside tile 1,1's window
    foreign = job.prior + 2 * params.flow_stride + 8 * 10
    errors = {((1, 0), addr), ((0, 1), quiet), ((1, 1), foreign)}
    result = fx.run_job(memory, job, params, check_error_beats=errors)
    failed = {(1, 0): {(226, 50), (227, 50)}, (0, 1): {(100, 144), (101, 144)}}
    records, stats, outcome = expected_check(plain, params, job, memory, failed)
    changed = np.any(result.records != clean.records, axis=2)
    check("check read error records vs scalar", np.array_equal(result.records, records),
          "%d records changed, %d read-error outcomes" % (changed.sum(), (outcome == fx.CHECK_READ_ERR).sum()))
    check("check read error changes tile 1,0 only", changed.any() and not changed[:, :224].any()
          and not changed[160:].any())
    check("check read error statistics", result.stats == stats, "words 16 to 24 %s" % result.stats[16:25])
    check("check read error log and status", result.status == fx.STATUS_DONE | fx.STATUS_READ_ERR
          and result.errlog == [(fx.LOG_CHECK_READ_ERR, 1, 0, job.tag), (fx.LOG_CHECK_READ_ERR, 0, 1, job.tag)]
          and result.tiles[(1, 1)]["check_read_error"] is False, str(result.errlog))

    # Fail a prior beat of tile 1,0's loader, which the check stream reads intact
    beat = (job.prior + 60 * params.flow_stride + 8 * 230) >> 4
    loader_plain = fx.run_job(memory, dataclasses.replace(job, fb_en=0), params, {beat}, read_error_tiles={(1, 0)})
    result = fx.run_job(memory, job, params, {beat}, read_error_tiles={(1, 0)})
    records, stats, outcome = expected_check(loader_plain, params, job, memory, {})
    tile = outcome[:160, 224:]
    check("loader read error of the prior leaves the check's prior intact", np.array_equal(result.records, records)
          and result.stats == stats and (tile == fx.CHECK_CONSISTENT).any() and (tile == fx.CHECK_OCCLUDED).any(),
          "tile 1,0 outcomes %s" % np.bincount(tile.ravel(), minlength=4).tolist())
    check("loader read error log and status", result.status == fx.STATUS_DONE | fx.STATUS_READ_ERR
          and result.errlog == [(fx.LOG_READ_ERR, 1, 0, job.tag)] and result.stats[19] >> 16 == 1, str(result.errlog))


def test_check_float():
    memory, job, params = check_job_setup(3)
    job = dataclasses.replace(job, fb_en=1)
    fixed = fx.run_job(memory, job, params)
    check_float = {}
    fl.run_job(memory, job, params, check=check_float)
    agree, count = fl.occlusion_agreement(fixed.fields["check"], check_float["outcome"])
    fixed_counts = np.bincount(fixed.fields["check"].ravel(), minlength=4).tolist()
    float_counts = np.bincount(check_float["outcome"].ravel(), minlength=4).tolist()
    print("  outcomes fixed %s, float %s" % (fixed_counts, float_counts), flush=True)
    check("fixed and float OCCLUDED decisions agree, target 98%", agree >= 0.98,
          "%.4f over %d checked pixels" % (agree, count))


def run_synthetic(name, spec, levels, passes):
    seq = gc.make_sequence(spec)
    layout = gc.simple_layout(seq)
    params = fx.Params(width=seq.width, height=seq.height, depth=1 if seq.depth == 12 else 0, levels=levels,
                       frame_stride=layout["frame_stride"], mask_stride=layout["mask_stride"],
                       flow_stride=layout["flow_stride"], passes=passes)
    params = gc.apply_param_overrides(params, spec.get("params", {}))
    memory = fx.Memory()
    job = gc.place_sequence(memory, seq, layout, tag=1, mask=bool(spec.get("mask_fraction")))
    start = time.time()
    fixed = fx.run_job(memory, job, params)
    fixed_time = time.time() - start
    uf, vf, _ = fl.run_job(memory, job, params)
    u = fixed.fields["u"] / 32.0
    v = fixed.fields["v"] / 32.0
    border = 8
    sl = (slice(border, seq.height - border), slice(border, seq.width - border))
    epe_fixed = np.hypot(u - seq.flow_u, v - seq.flow_v)[sl].mean()
    epe_float = np.hypot(uf - seq.flow_u, vf - seq.flow_v)[sl].mean()
    diff = np.hypot(u - uf, v - vf)[sl].mean()
    print("  %s: fixed EPE %.4f px, float EPE %.4f px, fixed-float mean %.4f px, model %.1f s"
          % (name, epe_fixed, epe_float, diff, fixed_time), flush=True)
    return epe_fixed, epe_float, diff


def test_fixed_vs_float():
    spec = {"width": 200, "height": 150, "depth": 12, "seed": 21, "motion": {"shift": [0.6, -0.35]}}
    _, _, diff = run_synthetic("small translation, one level", spec, 1, (2, 2, 4))
    check("fixed vs float, one level translation (release-2 target 0.02 px)", diff <= 0.02, "%.4f px" % diff)
    _, _, diff3 = run_synthetic("small translation, three levels", spec, 3, (2, 2, 4))
    check("fixed vs float, three levels translation (release-2 target 0.02 px)", diff3 <= 0.02, "%.4f px" % diff3)


def test_accuracy():
    cases = {
        "translation": {"width": 320, "height": 240, "depth": 12, "seed": 31, "motion": {"shift": [1.7, -1.2]}},
        "rotation": {"width": 320, "height": 240, "depth": 12, "seed": 32, "motion": {"rotate_deg": 0.8}},
        "divergence": {"width": 320, "height": 240, "depth": 12, "seed": 33, "motion": {"divergence": 0.012}},
        "large translation": {"width": 320, "height": 240, "depth": 12, "seed": 35, "motion": {"shift": [4.5, -3.0]}},
        "translation 8-bit": {"width": 320, "height": 240, "depth": 8, "seed": 34, "motion": {"shift": [-2.3, 0.9]}},
    }
    clean = {}
    for name, spec in cases.items():
        epe, epe_float, _ = run_synthetic(name, spec, 3, (2, 2, 4))
        clean[name] = epe
        check("accuracy %s, three levels, target 0.3 px" % name, epe <= 0.3, "EPE %.4f px" % epe)
    noisy = dict(cases["translation"])
    noisy.update({"noise": 0.01, "gain_ramp": 0.10, "mask_fraction": 0.01})
    epe_noisy, _, _ = run_synthetic("translation with noise, gain ramp, mask", noisy, 3, (2, 2, 4))
    rise = epe_noisy - clean["translation"]
    check("robustness rise, target 0.15 px", rise <= 0.15, "rise %.4f px" % rise)


def main():
    tests = [test_sor_scalar, test_reciprocal, test_seed, test_pyramid_fill, test_warp_identity, test_gradients_scalar,
             test_check_registers, test_check_random, test_check_edges, test_check_unused_taps, test_check_large_flow,
             test_check_threshold, test_check_window, test_check_job, test_check_float, test_fixed_vs_float,
             test_accuracy]
    quick = "--quick" in sys.argv
    for test in tests:
        if quick and test in (test_accuracy,):
            continue
        print("running %s" % test.__name__, flush=True)
        test()
    passed = sum(RESULTS)
    failed = len(RESULTS) - passed
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

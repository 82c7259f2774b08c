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

def scalar_check(x, y, u, v, conf, flags, prior, params, rejected=False, failed=(), lowest_u=-32767):
    """Check one record; prior maps (x, y) to the tap record's (u, v, conf).

    lowest_u is the value a tap's u of -32768 is read as.
    """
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

    # Try the rows in the order of the outcome table
    if rejected:
        return conf, flags, fx.CHECK_UNCHECKED
    if any((tap_x, tap_y) in failed for tap_x, tap_y, _ in used):
        return 0, flags | 0x10, fx.CHECK_READ_ERR
    if large:
        return conf, flags, fx.CHECK_UNCHECKED
    if outside:
        return min(conf, params.fb_conf_cap), flags | 0x80, fx.CHECK_OCCLUDED
    if any(prior[(tap_x, tap_y)][2] == 0 for tap_x, tap_y, _ in used):
        return conf, flags, fx.CHECK_UNCHECKED

    def s16(a):
        return max(-32768, min(32767, a))

    def tap_u(tap_x, tap_y):
        value = prior[(tap_x, tap_y)][0]
        return lowest_u if value == -32768 else value

    pu = (sum(w * tap_u(tap_x, tap_y) for tap_x, tap_y, w in used) + 512) // 1024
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
    prior_u = np.where(rng.random(shape) < 0.02, -32768, prior_u)
    prior_v = np.where(rng.random(shape) < 0.02, -32768, prior_v)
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


def test_check_order():
    params = fx.Params(width=40, height=36, fb_conf_cap=9)
    prior_u, prior_v, prior_conf = uniform_prior(params, 64, 0)

    # Reject the tile under a pixel whose used tap failed
    outcome, _ = compare_check("failed tap under a rejected prior", [(10, 10, 64, 0, 70, 0)],
                               (prior_u, prior_v, prior_conf), params, rejected=True, failed=[(8, 10)])
    check("failed tap under a rejected prior is unchecked", outcome[0] == fx.CHECK_UNCHECKED, "seen %d" % outcome[0])

    # Fail one used tap and zero the conf of the other
    zero = prior_conf.copy()
    zero[10, 9] = 0
    outcome, _ = compare_check("failed tap beside a conf-0 tap", [(10, 10, 48, 0, 70, 0)],
                               (prior_u, prior_v, zero), params, failed=[(8, 10)])
    check("failed tap beside a conf-0 tap gives the read error", outcome[0] == fx.CHECK_READ_ERR,
          "seen %d" % outcome[0])

    # Take a flow both large and out of the frame, with every record failed
    everything = [(x, y) for x in range(params.width) for y in range(params.height)]
    outcome, _ = compare_check("flow large and p outside", [(5, 20, 640, 0, 70, 0), (5, 20, 0, 680, 70, 0)],
                               uniform_prior(params, 640, 0), params, failed=everything)
    check("flow large and p outside is unchecked", outcome == [fx.CHECK_UNCHECKED] * 2, str(outcome))

    # Send p outside the frame with every record failed and conf 0
    outcome, _ = compare_check("p outside over failed conf-0 records", [(5, 20, 192, 0, 70, 0)],
                               uniform_prior(params, 192, 0, conf=0), params, failed=everything)
    check("p outside over failed conf-0 records is occluded", outcome[0] == fx.CHECK_OCCLUDED, "seen %d" % outcome[0])


def test_check_lowest_u():
    params = fx.Params(width=40, height=36)
    x, y = 20, 18

    # Find flows whose outcome depends on reading a tap's u of -32768 as -32767, with p on a tap
    # row (v 0) or halfway between a row of -32768 and a row of 0 (v -16)
    found = []
    for alpha in (0xFFFF, 0xF800, 0xE000):
        for u in range(-512, 513):
            for v in (0, -16):
                margins = []
                for tap_u in (-32767, -32768):
                    pu = (1024 * tap_u + 512) >> 10 if v == 0 else (512 * tap_u + 512) >> 10
                    du = max(-32768, min(32767, pu - u))
                    margins.append(du * du + v * v - (alpha * (u * u + v * v + pu * pu)) // 65536)
                low, high = sorted(margins)
                beta = -(-low // 64)
                if low != high and 0 <= beta <= 0xFFFF and 64 * beta < high:
                    found.append((alpha, beta, u, v))
    check("flows that tell -32768 from -32767 apart exist", len(found) > 50, "%d flows" % len(found))

    # Check them against the scalar check reading -32767, and away from it reading -32768
    follow = 0
    for alpha, beta, u, v in found[::max(1, len(found) // 200)]:
        tolerant = dataclasses.replace(params, fb_alpha=alpha, fb_beta=beta)
        prior_u, prior_v, prior_conf = uniform_prior(tolerant, -32768, 0)
        if v:
            prior_u[:, :] = 0
            prior_u[y, :] = -32768
        pixel = (x, y, u, v, 90, 0)
        outcome, _ = compare_check("tap u -32768, alpha %d beta %d u %d v %d" % (alpha, beta, u, v), [pixel],
                                   (prior_u, prior_v, prior_conf), tolerant)
        other = scalar_check(*pixel, prior_table(prior_u, prior_v, prior_conf), tolerant, lowest_u=-32768)[2]
        follow += outcome[0] == other
    check("tap u of -32768 is read as -32767", follow == 0, "%d of the flows follow -32768" % follow)

    # Keep a tap's v of -32768 as it is
    prior_u, prior_v, prior_conf = uniform_prior(params, 0, -32768)
    outcome, _ = compare_check("tap v -32768", [(x, y, 0, 0, 90, 0)], (prior_u, prior_v, prior_conf), params)
    pv_outcome = scalar_check(x, y, 0, 0, 90, 0, prior_table(prior_u, prior_v, prior_conf), params)[2]
    check("tap v of -32768 is read unchanged", outcome[0] == pv_outcome == fx.CHECK_OCCLUDED)

    # Find whole-pixel flows whose float64 outcome depends on the same reading
    betas = np.arange(0x10000)
    cases = []
    for alpha in (0xFFFF, 0xFF00):
        for u in range(-16, 17):
            margins = [(pu - u) ** 2 - alpha / 65536.0 * (u * u + pu * pu) - betas / 16.0
                       for pu in (-32767 / 32.0, -32768 / 32.0)]
            differ = np.flatnonzero((margins[0] > 0) != (margins[1] > 0))
            cases += [(alpha, int(beta), u, bool(margins[0][beta] > 0)) for beta in differ[:3]]
    wrong = 0
    for alpha, beta, u, occluded in cases:
        tolerant = dataclasses.replace(params, fb_alpha=alpha, fb_beta=beta)
        outcome = fl.forward_backward_check(np.array([x]), np.array([y]), np.array([float(u)]), np.array([0.0]),
                                            uniform_prior(tolerant, -32768, 0), tolerant)
        wrong += (outcome[0] == fx.CHECK_OCCLUDED) != occluded
    check("float64 check reads a tap's u of -32768 as -32767", cases and wrong == 0,
          "%d flows, %d differ" % (len(cases), wrong))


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
    check("check without the prior is illegal", not fx.is_legal(params, fx.Job(fb_en=1, prior_en=0, out=0x10000)))
    check("check with the prior is legal",
          fx.is_legal(params, fx.Job(fb_en=1, prior_en=1, prior=0x100000, out=0x200000)))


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


# Camera contexts

def context_params():
    return fx.Params(width=100, height=80, frame_stride=128, mask_stride=16, flow_stride=816)


def test_context_fields():
    job = fx.Job(tag=0xBEEF, param_set=3, prior_en=1, mask_en=1, stats_en=1, fb_en=1, camera=2, ctx_prior=1,
                 ctx_update=1)
    want = 0xBEEF | 1 << 16 | 1 << 17 | 1 << 18 | 1 << 19 | 1 << 20 | 1 << 21 | 1 << 22 | 1 << 23 | 2 << 24
    check("JOB_CTRL of every field", job.ctrl() == want, "%08x" % job.ctrl())
    for param_set in range(4):
        ctrl = fx.Job(param_set=param_set).ctrl()
        check("parameter set %d in JOB_CTRL bits 21 and 16" % param_set,
              (ctrl >> 16 & 1) + 2 * (ctrl >> 21 & 1) == param_set and ctrl & ~(1 << 16 | 1 << 21) == 0)
    again = fx.Job.from_ctrl(want, prior=0x1230, out=0x4560)
    check("JOB_CTRL decodes to the same job", again.ctrl() == want and (again.camera, again.param_set) == (2, 3)
          and (again.prior, again.out) == (0x1230, 0x4560))
    sources = [(fx.Job(), fx.PRIOR_NONE), (fx.Job(prior_en=1), fx.PRIOR_ADDRESS),
               (fx.Job(ctx_prior=1), fx.PRIOR_CONTEXT), (fx.Job(prior_en=1, ctx_prior=1), fx.PRIOR_CONTEXT)]
    check("prior source from JOB_CTRL bits 22 and 17", all(job.source == want for job, want in sources))
    ctx = fx.Context(valid=True, tag=0x8001, updates=0x1234, base=0xAB_1234_5670, width=4096, height=33,
                     flow_stride=0xFFFFF0)
    regs = ctx.to_regs()
    check("context registers", regs == {0x00: 0x80010001, 0x04: 0x1234, 0x08: 0x12345670, 0x0C: 0xAB,
                                        0x10: 0x00211000, 0x14: 0xFFFFF0}, str({k: hex(v) for k, v in regs.items()}))
    check("context register blocks", fx.CONTEXT_BASE == (0x080, 0x0A0, 0x0C0, 0x0E0)
          and fx.PARAM_BASE == (0x100, 0x180, 0x200, 0x280))
    check("reset contexts are invalid and zero", all(c.to_regs() == {k: 0 for k in regs} for c in fx.reset_contexts()))


def test_context_resolution():
    params = context_params()
    base = 0x400000
    contexts = fx.reset_contexts()
    contexts[2] = fx.Context(valid=True, tag=0x55, updates=3, base=base, width=100, height=80, flow_stride=816)
    job = fx.Job(out=0x800000, tag=7, camera=2, ctx_prior=1, prior=0x123458, prior_en=1)

    # Take the context on a match
    hit = fx.resolve_prior(job, params, contexts)
    check("context hit runs with the context base as an address prior",
          (hit.prior_en, hit.prior, hit.resolved, hit.miss, hit.ctx_tag) == (1, base, fx.PRIOR_CONTEXT, 0, 0x55))
    check("context hit word 25", fx.context_word(hit) == 2 | 2 << 4 | 0x55 << 16, "%08x" % fx.context_word(hit))
    check("context hit is legal with a misaligned prior base register", fx.is_legal(params, hit))
    running, legal, log = fx.start_job(job, params, contexts)
    check("context hit logs nothing", legal and log == [] and fx.completion_status(running, 1) == 1)

    # Miss on every field that must match
    changes = {"invalid": dict(valid=False), "width": dict(width=101), "height": dict(height=79),
               "flow stride": dict(flow_stride=832)}
    for name, change in changes.items():
        other = list(contexts)
        other[2] = dataclasses.replace(contexts[2], **change)
        miss = fx.resolve_prior(job, params, other)
        check("context %s misses and runs without a prior" % name,
              (miss.prior_en, miss.resolved, miss.miss, miss.ctx_tag) == (0, fx.PRIOR_NONE, 1, 0)
              and fx.context_word(miss) == 2 | 1 << 8 and fx.is_legal(params, miss))
    miss = fx.resolve_prior(dataclasses.replace(job, camera=1), params, contexts)
    check("another camera's context is not taken", miss.miss == 1 and fx.context_word(miss) == 1 | 1 << 8)
    running, legal, log = fx.start_job(dataclasses.replace(job, camera=3), params, contexts)
    check("context miss logs code 10 with the camera", legal and log == [(fx.LOG_CONTEXT_MISS, 3, 0, 7)]
          and fx.completion_status(running, fx.STATUS_DONE) == fx.STATUS_DONE | fx.STATUS_NO_PRIOR)
    running, legal, log = fx.start_job(dataclasses.replace(job, camera=3, out=0x12), params, contexts)
    check("context miss of an illegal job logs code 10 before code 7", not legal
          and log == [(fx.LOG_CONTEXT_MISS, 3, 0, 7), (fx.LOG_ILLEGAL, 0, 0, 7)])

    # Pass the other sources through
    address = fx.resolve_prior(fx.Job(prior_en=1, prior=0x1230, camera=1), params, contexts)
    none = fx.resolve_prior(fx.Job(prior=0x1230, camera=3, ctx_update=1), params, contexts)
    check("address source keeps its prior", (address.prior_en, address.prior, address.resolved, address.miss)
          == (1, 0x1230, fx.PRIOR_ADDRESS, 0) and fx.context_word(address) == 1 | 1 << 4)
    check("source none has no prior and no miss", (none.prior_en, none.resolved, none.miss) == (0, fx.PRIOR_NONE, 0)
          and fx.context_word(none) == 3)
    check("a resolved job resolves to itself", fx.resolve_prior(hit, params, fx.reset_contexts()) == hit)


def test_context_legality():
    params = fx.Params(width=64, height=40, frame_stride=64, mask_stride=8, flow_stride=1024)
    size = 1024 * 39 + 8 * 64
    out = 0x1000000
    top = 1 << 40

    # Compare the prior region with the output region on both resolved sources
    cases = [("prior just above the output", out + size, True),
             ("prior one beat into the output end", out + size - 16, False),
             ("prior just below the output", out - size, True),
             ("prior one beat into the output base", out - size + 16, False),
             ("prior on the output", out, False), ("prior rows between output rows", out + 512, False),
             ("prior ending at the top", top - size, True), ("prior one beat past the top", top - size + 16, False)]
    for name, prior, legal in cases:
        address = fx.Job(out=out, prior=prior, prior_en=1)
        contexts = fx.reset_contexts()
        contexts[1] = fx.Context(valid=True, base=prior, width=64, height=40, flow_stride=1024)
        context = fx.resolve_prior(fx.Job(out=out, camera=1, ctx_prior=1), params, contexts)
        check("%s is %s" % (name, "legal" if legal else "illegal"),
              fx.is_legal(params, address) == legal and context.resolved == fx.PRIOR_CONTEXT
              and fx.is_legal(params, context) == legal)
    wide = fx.Params(width=2048, height=512, frame_stride=2048, flow_stride=32768)
    check("a 16.6 MB prior region wrapping in 40 bits over a low output is illegal",
          not fx.is_legal(wide, fx.Job(out=0x1000, prior=0xFF_FFF0_0000, prior_en=1)))
    check("the same prior region is legal below the top",
          fx.is_legal(wide, fx.Job(out=0x1000, prior=0xFE_FFF0_0000, prior_en=1)))

    # Keep the output region below the top
    check("output region ending at the top is legal", fx.is_legal(params, fx.Job(out=top - size)))
    check("output region past the top is illegal", not fx.is_legal(params, fx.Job(out=top - size + 16)))
    check("output region past the top is illegal with any prior source",
          not fx.is_legal(params, fx.Job(out=top - 16, camera=0, ctx_prior=1)))
    check("a context miss is never compared", fx.is_legal(params, fx.Job(out=out, prior=out, camera=0, ctx_prior=1)))

    # Ask for the check on every source
    contexts = fx.reset_contexts()
    contexts[0] = fx.Context(valid=True, base=0x4000000, width=64, height=40, flow_stride=1024)
    check("check with source none is illegal", not fx.is_legal(params, fx.Job(out=out, fb_en=1)))
    check("check with source address is legal", fx.is_legal(params, fx.Job(out=out, fb_en=1, prior_en=1, prior=0)))
    check("check with a context hit is legal",
          fx.is_legal(params, fx.resolve_prior(fx.Job(out=out, fb_en=1, ctx_prior=1), params, contexts)))
    check("check with a context miss is legal",
          fx.is_legal(params, fx.resolve_prior(fx.Job(out=out, fb_en=1, ctx_prior=1, camera=3), params, contexts)))
    check("an unresolved context job is resolved against reset contexts",
          fx.is_legal(params, fx.Job(out=out, fb_en=1, ctx_prior=1, prior=0x77)))
    check("misaligned prior base with source address is illegal",
          not fx.is_legal(params, fx.Job(out=out, prior_en=1, prior=0x4000008)))


def test_context_updates():
    params = context_params()
    contexts = fx.reset_contexts()
    contexts[1] = fx.Context(valid=False, tag=3, updates=0xFFFE, base=0x10, width=5, height=6, flow_stride=7)
    before = [dataclasses.replace(ctx) for ctx in contexts]
    job = fx.Job(out=0x500000, tag=0x1234, camera=1, ctx_update=1)
    want = dict(tag=0x1234, updates=0xFFFF, base=0x500000, width=100, height=80, flow_stride=816)

    # Set or clear valid from the completion's status
    outcomes = [("done", fx.STATUS_DONE, True), ("read error", fx.STATUS_DONE | fx.STATUS_READ_ERR, True),
                ("no prior", fx.STATUS_DONE | fx.STATUS_NO_PRIOR, True),
                ("write error", fx.STATUS_DONE | fx.STATUS_WRITE_ERR, False),
                ("write timeout", fx.STATUS_DONE | fx.STATUS_READ_ERR | fx.STATUS_WTIMEOUT, False),
                ("abort", fx.STATUS_DONE | fx.STATUS_ABORTED, False), ("illegal", fx.STATUS_ILLEGAL, False)]
    for name, status, valid in outcomes:
        after = fx.update_context(contexts, job, params, status)
        check("update after %s leaves the context %s" % (name, "valid" if valid else "invalid"),
              after[1] == fx.Context(valid=valid, **want) and after[0] == after[2] == after[3] == fx.Context()
              and contexts == before)
    wrapped = fx.update_context(fx.update_context(contexts, job, params, 1), job, params, 1)
    check("update count wraps at 16 bits", wrapped[1].updates == 0)
    check("a job without the update bit changes no context",
          fx.update_context(contexts, dataclasses.replace(job, ctx_update=0), params, 1) == contexts)

    # Invalidate, alone and in the completion's cycle
    valid = [fx.Context(valid=True, tag=t, base=0x1000 * t) for t in range(4)]
    after = fx.invalidate_contexts(valid, 0b10101)
    check("invalidation clears the valid bits named", [c.valid for c in after] == [False, True, False, True]
          and [c.tag for c in after] == [0, 1, 2, 3] and all(c.valid for c in valid))
    met = fx.context_cycle(valid, (job, params, fx.STATUS_DONE), 0b0010)
    check("invalidation in the completion cycle writes the update's fields and ends invalid",
          met[1] == fx.Context(valid=False, tag=0x1234, updates=1, base=0x500000, width=100, height=80,
                               flow_stride=816))
    apart = fx.context_cycle(valid, (job, params, fx.STATUS_DONE), 0b0001)
    check("invalidation of another camera in the completion cycle", apart[1].valid and not apart[0].valid)


def camera_stream(memory, region, seed, shift, width, height, levels):
    spec = {"width": width, "height": height, "depth": 12, "seed": seed, "motion": {"shift": shift}}
    seq = gc.make_sequence(spec)
    layout = gc.simple_layout(seq, region=region)
    job = gc.place_sequence(memory, seq, layout, tag=0)
    params = fx.Params(width=width, height=height, depth=1, levels=levels, frame_stride=layout["frame_stride"],
                       mask_stride=layout["mask_stride"], flow_stride=layout["flow_stride"], passes=(1, 1, 1),
                       fb_conf_cap=31)
    return job, layout, params


def same_job(name, result, reference, word25):
    """Records and statistics of a context job against its twin with an address prior or without one."""
    check("%s records equal those of its twin" % name, np.array_equal(result.records, reference.records))
    check("%s statistics words 0 to 24 equal its twin's, word 25 %08x" % (name, word25),
          result.stats[:25] == reference.stats[:25] and result.stats[25] == word25 and result.stats[26:] == [0] * 6,
          "word 25 %08x" % result.stats[25])


def test_context_jobs():
    memory = fx.Memory()
    first, layout_a, params_a = camera_stream(memory, 0x100000, 61, [0.8, -0.5], 120, 90, 2)
    second, layout_b, params_b = camera_stream(memory, 0x4000000, 62, [-1.2, 0.4], 150, 70, 1)
    engine = fx.Engine(memory)
    engine.params[0] = params_a
    engine.params[1] = params_b
    engine.params[2] = dataclasses.replace(params_b, flow_stride=params_b.flow_stride + 16)
    engine.params[3] = engine.params[2]

    # Restart both cameras
    restart_a = dataclasses.replace(first, tag=1, camera=0, ctx_update=1)
    restart_b = dataclasses.replace(second, tag=2, camera=1, ctx_update=1, param_set=1)
    result = engine.run(restart_a)
    engine.run(restart_b)
    ctx = engine.contexts
    check("restarts update their contexts",
          ctx[0] == fx.Context(True, 1, 1, layout_a["out"], 120, 90, params_a.flow_stride)
          and ctx[1] == fx.Context(True, 2, 1, layout_b["out"], 150, 70, params_b.flow_stride)
          and not ctx[2].valid and not ctx[3].valid)
    check("restart word 25 and status", result.stats[25] == 0 and result.status == fx.STATUS_DONE)

    # Take camera 0's context with the check, against the same job with an address prior
    job = dataclasses.replace(first, tag=3, camera=0, ctx_prior=1, ctx_update=1, fb_en=1, out=layout_a["out2"],
                              stats=layout_a["stats2"])
    twin = dataclasses.replace(first, tag=3, prior_en=1, prior=layout_a["out"], fb_en=1, out=layout_a["out2"],
                               stats=layout_a["stats2"])
    reference = fx.run_job(memory.copy(), twin, params_a)
    result = engine.run(job)
    same_job("context hit", result, reference, 0 | 2 << 4 | 1 << 16)
    check("context hit status and log", result.status == reference.status == fx.STATUS_DONE
          and result.errlog == reference.errlog == [])
    outcomes = np.bincount(result.fields["check"].ravel(), minlength=4).tolist()
    check("context hit checks its pixels", outcomes[fx.CHECK_CONSISTENT] > 0, str(outcomes))
    check("context hit updates camera 0 only", engine.contexts[0] == fx.Context(True, 3, 2, layout_a["out2"], 120, 90,
                                                                                params_a.flow_stride)
          and engine.contexts[1] == ctx[1])

    # Change camera 1's flow stride, so its context misses and its check leaves every pixel unchecked
    before = list(engine.contexts)
    job = dataclasses.replace(second, tag=4, camera=1, ctx_prior=1, ctx_update=1, fb_en=1, param_set=2,
                              out=layout_b["out2"], stats=layout_b["stats2"])
    twin = dataclasses.replace(second, tag=4, param_set=2, out=layout_b["out2"], stats=layout_b["stats2"])
    reference = fx.run_job(memory.copy(), twin, engine.params[2])
    float_check = {}
    fl.run_job(memory, job, engine.params[2], check=float_check, contexts=before)
    result = engine.run(job)
    written = 150 * 70
    same_job("context miss with the check", dataclasses.replace(result, stats=result.stats[:22] + [0, 0]
                                                                 + result.stats[24:]), reference, 1 | 1 << 8)
    check("context miss status and log", result.status == fx.STATUS_DONE | fx.STATUS_NO_PRIOR
          and result.errlog == [(fx.LOG_CONTEXT_MISS, 1, 0, 4)], str(result.errlog))
    check("context miss leaves every pixel unchecked and counted", np.all(result.fields["check"] == fx.CHECK_UNCHECKED)
          and result.stats[22:24] == [0, written] and not np.any(result.fields["flags"] & fx.FLAG_OCCLUDED))
    check("context miss reads no check rows", fx.check_stream_beats(engine.params[2], result.job, 0, 0) == []
          and fx.check_stream_bursts(engine.params[2], result.job, 0, 0) == [] and not result.job.prior_en)
    check("float64 model leaves every pixel unchecked on a context miss",
          np.all(float_check["outcome"] == fx.CHECK_UNCHECKED))
    check("context miss updates camera 1 only", engine.contexts[1] == fx.Context(
        True, 4, 2, layout_b["out2"], 150, 70, params_b.flow_stride + 16) and engine.contexts[0] == before[0])

    # Fail a write of camera 0's next job, whose successor then runs without a prior
    job = dataclasses.replace(first, tag=5, camera=0, ctx_prior=1, ctx_update=1)
    twin = dataclasses.replace(first, tag=5, prior_en=1, prior=layout_a["out2"])
    reference = fx.run_job(memory.copy(), twin, params_a)
    result = engine.run(job, outcome=fx.STATUS_WRITE_ERR)
    same_job("context hit with a write error", result, reference, 0 | 2 << 4 | 3 << 16)
    check("write error invalidates camera 0 only", engine.contexts[0] == fx.Context(
        False, 5, 3, layout_a["out"], 120, 90, params_a.flow_stride) and engine.contexts[1].valid)
    job = dataclasses.replace(first, tag=6, camera=0, ctx_prior=1, out=layout_a["out2"], stats=layout_a["stats2"])
    twin = dataclasses.replace(first, tag=6, out=layout_a["out2"], stats=layout_a["stats2"])
    reference = fx.run_job(memory.copy(), twin, params_a)
    result = engine.run(job)
    same_job("context miss after a write error", result, reference, 1 << 8)
    check("a job without the update bit leaves its context", engine.contexts[0].updates == 3)

    # Hit camera 1's context with an output on top of it
    job = dataclasses.replace(second, tag=7, camera=1, ctx_prior=1, ctx_update=1, param_set=3, out=layout_b["out2"])
    result = engine.run(job)
    check("prior on the output is illegal and clears the context", not result.legal
          and result.status == fx.STATUS_ILLEGAL and result.errlog == [(fx.LOG_ILLEGAL, 0, 0, 7)]
          and engine.contexts[1] == fx.Context(False, 7, 3, layout_b["out2"], 150, 70, params_b.flow_stride + 16))
    result = engine.run(dataclasses.replace(job, tag=8, fb_en=1, out=layout_b["out"]))
    check("a miss that the check would need is legal",
          result.legal and result.errlog[0] == (fx.LOG_CONTEXT_MISS, 1, 0, 8)
          and result.status == fx.STATUS_DONE | fx.STATUS_NO_PRIOR and engine.contexts[1].valid)

    # Abort jobs before their legality decision, on a hit and on a miss
    engine.invalidate(0b0010)
    engine.run(dataclasses.replace(first, tag=9, camera=0, ctx_update=1))
    running, status, log = engine.abort_before_decision(dataclasses.replace(first, tag=10, camera=0, ctx_prior=1,
                                                                           ctx_update=1))
    check("early abort on a hit", status == fx.STATUS_DONE | fx.STATUS_ABORTED and log == []
          and running.resolved == fx.PRIOR_CONTEXT and not engine.contexts[0].valid and engine.contexts[0].tag == 10)
    running, status, log = engine.abort_before_decision(dataclasses.replace(second, tag=11, camera=1, ctx_prior=1,
                                                                           param_set=1))
    check("early abort on a miss", status == fx.STATUS_DONE | fx.STATUS_ABORTED | fx.STATUS_NO_PRIOR
          and log == [(fx.LOG_CONTEXT_MISS, 1, 0, 11)] and engine.contexts[1].updates == 4)
    engine.reset()
    check("reset clears every context", engine.contexts == fx.reset_contexts())


# Read errors by address

def tile_reads(params, job, tx, ty):
    """Words (address >> 4) of a tile's loader reads and of its check stream, from the Tiling rules."""
    bpp = 2 if params.depth else 1
    x_lo = max(0, 224 * tx - 16)
    x_hi = min(params.width - 1, 224 * tx + 239)
    loader = set()
    for r in range(192):
        y = min(max(160 * ty - 16 + r, 0), params.height - 1)
        for base in (job.prev, job.cur, job.next):
            loader.update(range((base + y * params.frame_stride + bpp * x_lo) >> 4,
                                ((base + y * params.frame_stride + bpp * x_hi + bpp - 1) >> 4) + 1))
        if job.mask_en:
            row = job.mask + y * params.mask_stride
            loader.update(range((row + x_lo // 8) >> 4, ((row + x_hi // 8) >> 4) + 1))
        if job.prior_en and r % (1 << (params.levels - 1)) == 0:
            row = job.prior + y * params.flow_stride
            loader.update(range((row + 8 * x_lo) >> 4, ((row + 8 * x_hi + 7) >> 4) + 1))
    stream = set()
    if job.fb_en and job.prior_en:
        for y in range(max(0, 160 * ty - 16), min(params.height - 1, 160 * ty + 175) + 1):
            row = job.prior + y * params.flow_stride
            stream.update(range((row + 8 * x_lo) >> 4, ((row + 8 * x_hi + 7) >> 4) + 1))
    return loader, stream


def run_failed_words(name, memory, job, params, failed, want_loader, want_check):
    """Run a job with failed words and compare it with the burst-level run and the scalar check."""
    tiles = [(tx, ty) for ty in range(2) for tx in range(2)]
    words = {addr >> 4 for addr in failed}
    loader = sorted(t for t in tiles if tile_reads(params, job, *t)[0] & words)
    failed_by_tile = {}
    for tile in tiles:
        for word in tile_reads(params, job, *tile)[1] & words:
            y, byte = divmod(16 * word - job.prior, params.flow_stride)
            failed_by_tile.setdefault(tile, set()).update({(byte // 8, y), (byte // 8 + 1, y)})
    check("%s: tiles that read the failed words" % name, loader == want_loader
          and sorted(failed_by_tile) == want_check and fx.loader_error_tiles(params, job, failed) == loader,
          "loader %s, check %s" % (loader, sorted(failed_by_tile)))

    # Build the expected job from the loader's failed beats and the scalar check
    plain = fx.run_job(memory, dataclasses.replace(job, fb_en=0), params, words)
    records, stats, outcome = expected_check(plain, params, job, memory, failed_by_tile)
    result = fx.run_job(memory, job, params, failed_addrs=failed)
    check("%s: records vs scalar" % name, np.array_equal(result.records, records),
          "%d read-error outcomes" % (outcome == fx.CHECK_READ_ERR).sum())
    check("%s: statistics" % name, result.stats == stats, "words 16 to 24 %s" % result.stats[16:25])
    log = sorted([(fx.LOG_READ_ERR, tx, ty, job.tag) for tx, ty in loader]
                 + [(fx.LOG_CHECK_READ_ERR, tx, ty, job.tag) for tx, ty in failed_by_tile])
    check("%s: log and status" % name, sorted(result.errlog) == log
          and result.status == fx.STATUS_DONE | fx.STATUS_READ_ERR, str(result.errlog))
    for tx, ty in loader:
        core = result.fields["conf"][160 * ty:160 * ty + 160, 224 * tx:224 * tx + 224]
        flags = result.fields["flags"][160 * ty:160 * ty + 160, 224 * tx:224 * tx + 224]
        check("%s: tile %d,%d has conf 0 and READ_ERR on every pixel" % (name, tx, ty),
              np.all(core == 0) and np.all(flags & fx.FLAG_READ_ERR))
    moved = fx.run_job(memory, job, params, failed_addrs=[(addr & ~15) + 7 for addr in failed])
    check("%s: any byte of a word names it" % name, np.array_equal(moved.records, result.records)
          and moved.stats == result.stats)
    return result


def test_failed_words():
    memory, job, params = check_job_setup(3)
    job = dataclasses.replace(job, fb_en=1)
    clean = fx.run_job(memory, job, params)

    # Fail a frame word of tiles 0,0 and 1,0, a prior word of tile 1,0's check only and a prior word
    # of the checks of tiles 0,0 and 0,1, on rows that the three-level loader skips
    frame_word = (job.cur + 100 * params.frame_stride + 2 * 230) & ~15
    check_only = (job.prior + 50 * params.flow_stride + 8 * 250) & ~15
    shared = (job.prior + 150 * params.flow_stride + 8 * 100) & ~15
    result = run_failed_words("frame and check words", memory, job, params, [frame_word, check_only, shared],
                              [(0, 0), (1, 0)], [(0, 0), (0, 1), (1, 0)])
    check("frame and check words: tile 1,1 bit-identical to the clean run",
          np.array_equal(result.records[160:, 224:], clean.records[160:, 224:]))

    # Fail a prior word on a row that both the loader and the check streams read
    both = (job.prior + 148 * params.flow_stride + 8 * 240) & ~15
    run_failed_words("prior word of both streams", memory, job, params, [both], [(1, 0), (1, 1)], [(1, 0), (1, 1)])
    check("burst-level and address read errors cannot be mixed",
          raises(lambda: fx.run_job(memory, job, params, {both >> 4}, failed_addrs=[both])))


def raises(action):
    try:
        action()
    except ValueError:
        return True
    return False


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
             test_check_threshold, test_check_order, test_check_lowest_u, test_check_window, test_check_job,
             test_context_fields, test_context_resolution, test_context_legality, test_context_updates,
             test_context_jobs, test_failed_words, test_check_float, test_fixed_vs_float, test_accuracy]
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

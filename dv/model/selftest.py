#!/usr/bin/env python3
# Model self-test

import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import dof_fixed as fx  # noqa: E402
import dof_float as fl  # noqa: E402
import gen_cases as gc  # noqa: E402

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
             test_fixed_vs_float, test_accuracy]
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

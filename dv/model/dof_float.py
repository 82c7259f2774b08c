# Dandiya-OFE float64 model

import numpy as np

import dof_fixed as fx

F64 = np.float64
GAUSS = np.array([1.0, 4.0, 6.0, 4.0, 1.0])
OMEGA = (1.0, 1.25, 1.5, 1.75)


# Pyramid

def pyramid_level(S, bad):
    S = np.asarray(S, dtype=F64)
    bad = np.asarray(bad).astype(bool)
    H, W = S.shape
    rows = np.arange(H // 2) * 2
    cols = np.arange(W // 2) * 2
    s_all = np.zeros((H // 2, W // 2))
    s_ok = np.zeros_like(s_all)
    w_ok = np.zeros_like(s_all)
    for i in range(-2, 3):
        ri = np.clip(rows + i, 0, H - 1)
        for j in range(-2, 3):
            cj = np.clip(cols + j, 0, W - 1)
            weight = GAUSS[i + 2] * GAUSS[j + 2]
            tap = S[np.ix_(ri, cj)]
            ok = ~bad[np.ix_(ri, cj)]
            s_all += weight * tap
            s_ok += np.where(ok, weight * tap, 0.0)
            w_ok += np.where(ok, weight, 0.0)
    enough = w_ok >= 128
    coarse = np.where(enough, s_ok / np.maximum(w_ok, 1.0), s_all / 256.0)
    return coarse, ~enough


# Prior, upsampling and warp

def sample_prior(u, v, xi, conf, level):
    step = 1 << level
    keep = np.asarray(conf)[::step, ::step] != 0
    U = np.asarray(u, dtype=F64)[::step, ::step] * 8.0 / step
    V = np.asarray(v, dtype=F64)[::step, ::step] * 8.0 / step
    X = np.asarray(xi, dtype=F64)[::step, ::step]
    return np.stack([np.where(keep, U, 0.0), np.where(keep, V, 0.0), np.where(keep, X, 0.0)], axis=-1)


def upsample(F):
    F = np.asarray(F, dtype=F64)
    Hc, Wc, _ = F.shape
    r = np.arange(2 * Hc)
    c = np.arange(2 * Wc)
    a = r >> 1
    b = c >> 1
    a2 = np.minimum(a + (r & 1), Hc - 1)
    b2 = np.minimum(b + (c & 1), Wc - 1)
    S = F[np.ix_(a, b)] + F[np.ix_(a, b2)] + F[np.ix_(a2, b)] + F[np.ix_(a2, b2)]
    return S[..., 0] / 2.0, S[..., 1] / 2.0, S[..., 2] / 4.0


def warp(S, bad, Up, Vp, sign, geom):
    S = np.asarray(S, dtype=F64)
    bad = np.asarray(bad).astype(bool)
    H, W = S.shape
    reach = fx.WARP_REACH[geom.level]
    r = np.arange(H)[:, None].astype(F64)
    c = np.arange(W)[None, :].astype(F64)
    py = r + sign * np.asarray(Vp, dtype=F64) / 256.0
    px = c + sign * np.asarray(Up, dtype=F64) / 256.0
    y0 = np.floor(py)
    x0 = np.floor(px)
    fy = py - y0
    fxr = px - x0
    y0 = y0.astype(np.int64)
    x0 = x0.astype(np.int64)
    ri = r.astype(np.int64)
    ci = c.astype(np.int64)
    invalid = np.zeros((H, W), dtype=bool)
    value = np.zeros((H, W))
    for dy in (0, 1):
        for dx in (0, 1):
            ty = y0 + dy
            tx = x0 + dx
            weight = (fy if dy else 1.0 - fy) * (fxr if dx else 1.0 - fxr)
            used = weight != 0
            out = (np.abs(ty - ri) > reach) | (np.abs(tx - ci) > reach)
            out |= (ty < 0) | (ty >= H) | (tx < 0) | (tx >= W)
            fy_abs = geom.origin_y + ty
            fx_abs = geom.origin_x + tx
            out |= (fy_abs < 0) | (fy_abs >= geom.frame_h) | (fx_abs < 0) | (fx_abs >= geom.frame_w)
            cy = np.clip(ty, 0, H - 1)
            cx = np.clip(tx, 0, W - 1)
            out |= bad[cy, cx]
            invalid |= used & out
            value += weight * S[cy, cx]
    return np.where(invalid, 0.0, value), invalid


# Gradients

def _clamped(A, dr, dc):
    H, W = A.shape
    ri = np.clip(np.arange(H) + dr, 0, H - 1)
    ci = np.clip(np.arange(W) + dc, 0, W - 1)
    return A[np.ix_(ri, ci)]


def gradients(P, C, N, bad, params, up=None, vp=None):
    P = np.asarray(P, dtype=F64)
    C = np.asarray(C, dtype=F64)
    N = np.asarray(N, dtype=F64)
    k = {-1: float(params.k1), 0: float(params.k0), 1: float(params.k1)}
    A = P + 2 * C + N
    dx = _clamped(A, 0, 1) - _clamped(A, 0, -1)
    dy = _clamped(A, 1, 0) - _clamped(A, -1, 0)
    dt = N - P
    Ix = sum(k[i] * _clamped(dx, i, 0) for i in (-1, 0, 1)) / (1 << params.ss)
    Iy = sum(k[j] * _clamped(dy, 0, j) for j in (-1, 0, 1)) / (1 << params.ss)
    It = sum(k[i] * k[j] * _clamped(dt, i, j) for i in (-1, 0, 1) for j in (-1, 0, 1)) / (1 << params.st)
    Itp = It if up is None else It - (Ix * up + Iy * vp) / 256.0
    inv = np.asarray(bad["P"]).astype(bool) | np.asarray(bad["C"]).astype(bool) | np.asarray(bad["N"]).astype(bool)
    any_inv = np.zeros_like(inv)
    for i in (-1, 0, 1):
        for j in (-1, 0, 1):
            any_inv |= _clamped(inv, i, j)
    D = float(params.alpha_sq) + Ix * Ix + Iy * Iy + float(params.lambda_sq)
    return {"Ix": Ix, "Iy": Iy, "It": It, "Itp": Itp, "D": D, "w": (~any_inv).astype(F64)}


# SOR update

def sor_iteration(O, grad, lam_sq, omega):
    O = np.asarray(O, dtype=F64)
    H, W, _ = O.shape
    Ofm = np.ascontiguousarray(np.moveaxis(O, 2, 0))
    cols = np.arange(W)
    cl = np.maximum(cols - 1, 0)
    cr = np.minimum(cols + 1, W - 1)
    Z = np.empty_like(Ofm)
    gain = grad["w"] / grad["D"]
    for r in range(H):
        up_row = Ofm[:, 0] if r == 0 else Z[:, r - 1]
        low_row = Ofm[:, H - 1] if r == H - 1 else Ofm[:, r + 1]
        avg = (up_row[:, cl] + up_row[:, cr] + low_row[:, cl] + low_row[:, cr]) / 4.0
        ix = grad["Ix"][r]
        iy = grad["Iy"][r]
        q = (ix * avg[0] + iy * avg[1] + (grad["Itp"][r] + avg[2]) * 256.0) * gain[r]
        Fs = np.stack([avg[0] - ix * q, avg[1] - iy * q, avg[2] - lam_sq * q / 256.0])
        Fo = Ofm[:, r]
        Z[:, r] = Fo + omega * (Fs - Fo)
    return np.moveaxis(Z, 0, 2).copy()


def sor_pass(O, grad, lam_sq, omega, core_mask):
    state = np.asarray(O, dtype=F64)
    core = np.asarray(core_mask).astype(bool)
    sums = {}
    for k in range(8):
        new = sor_iteration(state, grad, lam_sq, omega)
        if k in (3, 7):
            delta = np.abs(new[..., 0] - state[..., 0]) + np.abs(new[..., 1] - state[..., 1])
            sums[k] = float(delta[core].sum())
        state = new
    return state, sums[3], sums[7]


# Tile and job

def process_tile(tile, tx, ty, params, job, info=None):
    p = params
    K = p.levels
    coarsest = K - 1
    frames = [{name: tile[name].astype(F64) for name in ("P", "C", "N")}]
    flags = [{name: tile["bad_" + name] for name in ("P", "C", "N")}]
    for level in range(1, K):
        frames.append({})
        flags.append({})
        for name in ("P", "C", "N"):
            frames[level][name], flags[level][name] = pyramid_level(frames[level - 1][name], flags[level - 1][name])

    guard_fired = False
    state = None
    for level in range(coarsest, -1, -1):
        geom = fx.tile_geometry(tx, ty, level, p.width, p.height)
        core = geom.core_in_frame
        count = geom.count
        S = frames[level]
        B = flags[level]
        if level == coarsest:
            Pw, invalid_p = S["P"], B["P"]
            Nw, invalid_n = S["N"], B["N"]
            up = vp = None
            if job.prior_en:
                init = sample_prior(*tile["prior"], level)
            else:
                init = np.zeros(S["C"].shape + (3,))
        else:
            up, vp, xp = upsample(state)
            Pw, invalid_p = warp(S["P"], B["P"], up, vp, -1, geom)
            Nw, invalid_n = warp(S["N"], B["N"], up, vp, +1, geom)
            init = np.stack([up, vp, xp], axis=-1)
        grad = gradients(Pw, S["C"], Nw, {"P": invalid_p, "C": B["C"], "N": invalid_n}, p, up, vp)

        # Measure and reject the prior
        if level == coarsest and job.prior_en and p.reject_thresh != 0:
            res = np.abs(grad["Ix"] * init[..., 0] + grad["Iy"] * init[..., 1]
                         + (grad["It"] + init[..., 2]) * 256.0) / 256.0
            if res[core & (grad["w"] == 1)].sum() > p.reject_thresh * count:
                init = np.zeros_like(init)
                if info is not None:
                    info["rejected"] = True

        state = init
        for index in range(p.passes[level]):
            omega = 1.0 if guard_fired else OMEGA[p.omega]
            state, sum3, sum7 = sor_pass(state, grad, float(p.lambda_sq), omega, core)
            if p.guard and sum7 > sum3 and sum7 > p.div_thresh * count:
                guard_fired = True
            if p.stop_thresh != 0 and sum7 <= p.stop_thresh * count:
                break
    return state


# Forward-backward check

def forward_backward_check(xs, ys, u, v, prior, params, rejected=False):
    """Outcome codes of the check of flow (u, v) in pixels against the prior records (u, v, conf)."""
    u = np.asarray(u, dtype=F64)
    v = np.asarray(v, dtype=F64)
    prior_u = np.where(np.asarray(prior[0]) == -32768, -32767, np.asarray(prior[0])).astype(F64) / 32.0
    prior_v = np.asarray(prior[1], dtype=F64) / 32.0
    prior_conf = np.asarray(prior[2])
    height, width = prior_u.shape
    px = np.asarray(xs, dtype=F64) - u
    py = np.asarray(ys, dtype=F64) - v
    large = (np.abs(u) > fx.LARGE_FLOW / 32.0) | (np.abs(v) > fx.LARGE_FLOW / 32.0)
    outside = (px < 0) | (py < 0) | (px > width - 1) | (py > height - 1)
    sampled = ~large & ~outside

    # Sample the prior bilinearly
    x0 = np.floor(px)
    y0 = np.floor(py)
    fxr = px - x0
    fyr = py - y0
    x0 = x0.astype(np.int64)
    y0 = y0.astype(np.int64)
    sample_u = np.zeros(u.shape)
    sample_v = np.zeros(u.shape)
    tap_zero = np.zeros(u.shape, dtype=bool)
    for dy in (0, 1):
        for dx in (0, 1):
            weight = (fyr if dy else 1.0 - fyr) * (fxr if dx else 1.0 - fxr)
            used = sampled & (weight != 0)
            cy = np.clip(y0 + dy, 0, height - 1)
            cx = np.clip(x0 + dx, 0, width - 1)
            sample_u += np.where(used, weight * prior_u[cy, cx], 0.0)
            sample_v += np.where(used, weight * prior_v[cy, cx], 0.0)
            tap_zero |= used & (prior_conf[cy, cx] == 0)

    # Test the difference against the tolerance
    alpha = params.fb_alpha / 65536.0
    beta = params.fb_beta / 16.0
    d2 = (sample_u - u) ** 2 + (sample_v - v) ** 2
    inconsistent = d2 > alpha * (u * u + v * v + sample_u ** 2 + sample_v ** 2) + beta

    outcome = np.full(u.shape, fx.CHECK_CONSISTENT, dtype=np.int64)
    outcome = np.where(outside | inconsistent, fx.CHECK_OCCLUDED, outcome)
    return np.where(large | tap_zero | bool(rejected), fx.CHECK_UNCHECKED, outcome)


def occlusion_agreement(fixed_outcome, float_outcome, select=None):
    """Share of pixels that either model checked with the same OCCLUDED decision, and their count."""
    fixed_outcome = np.asarray(fixed_outcome)
    float_outcome = np.asarray(float_outcome)
    checked = ((fixed_outcome == fx.CHECK_CONSISTENT) | (fixed_outcome == fx.CHECK_OCCLUDED)
               | (float_outcome == fx.CHECK_CONSISTENT) | (float_outcome == fx.CHECK_OCCLUDED))
    if select is not None:
        checked &= np.asarray(select).astype(bool)
    count = int(checked.sum())
    if count == 0:
        return float("nan"), 0
    same = (fixed_outcome == fx.CHECK_OCCLUDED) == (float_outcome == fx.CHECK_OCCLUDED)
    return float(same[checked].mean()), count


def run_job(memory, job, params, progress=None, check=None, contexts=None):
    """Float flow (u, v in pixels, xi in state units) over the frame.

    With the check enabled and a dict as check, check["outcome"] receives the outcome code of
    every pixel. A job not yet resolved is resolved against contexts (reset contexts when None).
    """
    p = params
    job = fx.resolve_prior(job, p, fx.reset_contexts() if contexts is None else contexts)
    planes = fx.JobPlanes(memory, job, p)
    H, W = p.height, p.width
    u = np.zeros((H, W))
    v = np.zeros((H, W))
    xi = np.zeros((H, W))
    outcome = np.full((H, W), -1, dtype=np.int64)
    cols, rows = fx.tile_counts(W, H)
    for ty in range(rows):
        for tx in range(cols):
            tile = planes.tile(tx, ty, False)
            info = {"rejected": False}
            state = process_tile(tile, tx, ty, p, job, info)
            y0 = fx.CORE_H * ty
            x0 = fx.CORE_W * tx
            y1 = min(H, y0 + fx.CORE_H)
            x1 = min(W, x0 + fx.CORE_W)
            crop = state[fx.HALO:fx.HALO + y1 - y0, fx.HALO:fx.HALO + x1 - x0]
            u[y0:y1, x0:x1] = crop[..., 0] / 256.0
            v[y0:y1, x0:x1] = crop[..., 1] / 256.0
            xi[y0:y1, x0:x1] = crop[..., 2]

            # Check the core against the prior, or leave it unchecked without one
            if job.fb_en and not job.prior_en:
                outcome[y0:y1, x0:x1] = fx.CHECK_UNCHECKED
            elif job.fb_en:
                prior_u, prior_v, _, prior_conf = planes.clean["prior"]
                ys, xs = np.mgrid[y0:y1, x0:x1]
                outcome[y0:y1, x0:x1] = forward_backward_check(
                    xs, ys, u[y0:y1, x0:x1], v[y0:y1, x0:x1], (prior_u, prior_v, prior_conf), p, info["rejected"])
            if progress:
                progress(tx, ty, cols, rows)
    if check is not None:
        check["outcome"] = outcome
    return u, v, xi

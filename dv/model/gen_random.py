#!/usr/bin/env python3
# Random job scenarios

import argparse
import collections
import dataclasses
import functools
import multiprocessing
import os
import random
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import dof_fixed as fx  # noqa: E402
import gen_cases as gc  # noqa: E402

ADDR_TOP = (1 << 40) - 1
PREFILL = 0xEE
GAP_CHECK = 32
PASS_CYCLES_MIN = 24576

# Bus stalls ended around an abort
STALL_SHARE = 0.7
STALL_READ_SHARE = 0.25
STALL_MIN = 1000
STALL_MAX = 20000
RELEASE_LEAD_MAX = 150
RELEASE_LAG_SHORT = 8
RELEASE_LAG_MAX = 2000
TIMEOUT_MARGIN = 4000

PARAM_NAMES = list(gc.PARAM_OFFSETS)
FIELD_MASKS = {0x00: 0x1FFF1FFF, 0x04: 0x31, 0x08: 0xFFFFFF, 0x0C: 0xFFFFFF, 0x10: 0xFFFFFF, 0x14: 0xFFF,
               0x18: 0x13, 0x1C: 0xFFFFFF, 0x20: 0xFFFFFF, 0x24: 0xFFFF, 0x28: 0xFFFF, 0x2C: 0xFFFF,
               0x30: 0xFFFFFF, 0x34: 0x0FFF00FF, 0x38: 0xF0F, 0x3C: 0xF, 0x40: 0xFFFFFFFF,
               0x44: 0xFFFF, 0x48: 0xFFFF, 0x4C: 0xFF}
JOB_HI_OFFSETS = (0x44, 0x4C, 0x54, 0x5C, 0x64, 0x6C, 0x74)
JOB_CTRL_UNUSED = 0xFC000000
KINDS = ["plain", "queue", "abort", "rderr", "wrerr"]
SOURCE_NAMES = {fx.PRIOR_NONE: "none", fx.PRIOR_ADDRESS: "address", fx.PRIOR_CONTEXT: "context"}


# Random draws

def log_uniform(rng, low, high):
    return int(round(np.exp(rng.uniform(np.log(low), np.log(high)))))


def draw_size(rng, size):
    if size == "small":
        return rng.randint(32, 260), rng.randint(32, 200)
    if size == "mixed" and rng.random() < 0.08:
        return rng.randint(700, 1100), rng.randint(500, 720)
    return rng.randint(32, 700), rng.randint(32, 500)


def draw_stride(rng, row_bytes, step=1):
    pick = rng.random()
    if pick < 0.35:
        stride = row_bytes
    elif pick < 0.6:
        stride = row_bytes + rng.randint(1, 200)
    elif pick < 0.75:
        # Rows a few bytes off a 4 KB multiple cross the boundary at a drifting column
        stride = max(row_bytes, 4096 * rng.randint(1, 3) + rng.randint(-48, 48))
    elif pick < 0.92:
        stride = row_bytes + rng.randint(1, 4096)
    else:
        stride = rng.randint(1 << 18, (1 << 24) - 256)
    stride = gc.align(stride, step)
    return min(stride, 0xFFFFFF // step * step)


def draw_params(rng, width, height, depth, passes):
    bpp = 2 if depth == 12 else 1
    p = fx.Params(width=width, height=height, depth=1 if depth == 12 else 0, levels=1,
                  frame_stride=draw_stride(rng, width * bpp),
                  mask_stride=draw_stride(rng, (width + 7) // 8),
                  flow_stride=draw_stride(rng, 8 * width, 16),
                  passes=(passes, rng.randint(0, 15), rng.randint(0, 15)))
    p.omega = rng.randint(0, 3)
    p.guard = int(rng.random() < 0.5)
    p.alpha_sq = 0x10000 if rng.random() < 0.3 else log_uniform(rng, 1, (1 << 24) - 1)
    pick = rng.random()
    p.lambda_sq = 0x10000 if pick < 0.3 else 0 if pick < 0.45 else log_uniform(rng, 1, (1 << 24) - 1)
    p.stop_thresh = 0 if rng.random() < 0.5 else log_uniform(rng, 1, 400)
    p.div_thresh = rng.choice([0, rng.randint(0, 64), rng.randint(0, 0xFFFF)])
    p.reject_thresh = 0 if rng.random() < 0.4 else log_uniform(rng, 1, 4000)
    pick = rng.random()
    if pick < 0.4:
        p.k0, p.k1, p.ss, p.st = 2, 1, 3, 3
    elif pick < 0.8:
        p.k0, p.k1, p.ss, p.st = rng.randint(-8, 8), rng.randint(-4, 4), rng.randint(0, 6), rng.randint(0, 6)
    else:
        p.k0, p.k1, p.ss, p.st = rng.randint(-128, 127), rng.randint(-128, 127), rng.randint(0, 12), rng.randint(0, 12)
    p.sat8 = 0 if rng.random() < 0.5 else rng.randint(128, 255)
    p.sat12 = 0 if rng.random() < 0.5 else rng.randint(2048, 4095)
    p.conf_gshift = 8 if rng.random() < 0.5 else rng.randint(0, 15)
    p.conf_rshift = 0 if rng.random() < 0.5 else rng.randint(0, 15)
    p.stats_shift = 5 if rng.random() < 0.5 else rng.randint(0, 15)
    p.wtimeout = 0 if rng.random() < 0.85 else rng.randint(20000, 0xFFFFFFFF)
    draw_check_params(rng, p)
    return p


def draw_check_params(rng, p):
    pick = rng.random()
    if pick < 0.3:
        p.fb_alpha, p.fb_beta, p.fb_conf_cap = 0x028F, 0x0008, 0
    else:
        p.fb_alpha = rng.choice([0, rng.randint(0, 0x2000), rng.randint(0, 0xFFFF)])
        p.fb_beta = rng.choice([0, rng.randint(0, 64), rng.randint(0, 0xFFFF)])
        p.fb_conf_cap = rng.choice([0, 255, rng.randint(0, 255)])


def draw_motion(rng):
    motion = {"shift": [rng.uniform(-2.5, 2.5), rng.uniform(-2.5, 2.5)]}
    if rng.random() < 0.2:
        motion["rotate_deg"] = rng.uniform(-2.0, 2.0)
    if rng.random() < 0.2:
        motion["divergence"] = rng.uniform(-0.02, 0.02)
    return motion


def near_motion(rng, motion):
    """A camera's motion of the next frame, close to its last one."""
    moved = dict(motion)
    moved["shift"] = [value + rng.uniform(-0.25, 0.25) for value in motion["shift"]]
    return moved


def draw_sequence_spec(rng, width, height, depth, mask, motion=None):
    spec = {"width": width, "height": height, "depth": depth, "seed": rng.randint(1, 1 << 30),
            "texture": rng.choice(["noise", "noise", "sines", "flat"] if rng.random() < 0.1 else ["noise", "sines"]),
            "level": rng.uniform(0.1, 0.9)}
    low = rng.uniform(0.0, 0.3)
    high = rng.uniform(0.6, 1.0) if rng.random() < 0.7 else 1.0
    spec["range"] = [low, high]
    spec["motion"] = motion or draw_motion(rng)
    if rng.random() < 0.2:
        spec["noise"] = rng.uniform(0.0, 0.03)
    if rng.random() < 0.15:
        spec["gain_ramp"] = rng.uniform(-0.2, 0.2)
    if rng.random() < 0.05:
        spec["half_saturated"] = True
    if rng.random() < 0.1:
        boxes = []
        for _ in range(rng.randint(1, 3)):
            x0 = rng.randint(0, width - 1)
            y0 = rng.randint(0, height - 1)
            boxes.append([x0, y0, rng.randint(x0 + 1, width), rng.randint(y0 + 1, height)])
        spec["flat_boxes"] = boxes
    if mask:
        spec["mask_fraction"] = rng.choice([0.0, 0.001, 0.01, 0.05])
        spec["mask_holes"] = rng.randint(0, 40)
    return spec


def cycles(count):
    return "%d cycle%s" % (count, "" if count == 1 else "s")


def draw_axi(rng):
    return [rng.randint(0, 200), rng.randint(0, 200)] + [rng.randint(25, 100) for _ in range(5)]


# Address space

class Allocator:
    """Hands out disjoint byte ranges at random places of the 40-bit space."""

    def __init__(self, rng):
        self.rng = rng
        self.cursor = rng.choice([0x1000, rng.randint(0x1000, 1 << 32), rng.randint(1 << 32, 1 << 39)])

    def take(self, size, step=1):
        rng = self.rng
        self.cursor += rng.randint(64, 0x2000)
        if rng.random() < 0.3:
            # Start just below a 4 KB boundary so the first rows straddle it
            self.cursor = gc.align(self.cursor, 0x1000) + 0x1000 - rng.randint(1, 256)
        base = gc.align(self.cursor, step)
        self.cursor = base + size + 64
        if self.cursor > ADDR_TOP - (1 << 36):
            raise RuntimeError("address space exhausted")
        return base


class PlacedMemory:
    """Writes placement data to the model memory and, once frozen, to the initial image too."""

    def __init__(self, scenario):
        self.scenario = scenario

    def targets(self):
        sc = self.scenario
        return [sc.memory] if sc.initial is None else [sc.memory, sc.initial]

    def write(self, addr, data):
        for memory in self.targets():
            memory.write(addr, data)

    def write_rows(self, base, stride, data):
        for memory in self.targets():
            memory.write_rows(base, stride, data)


def plane_span(stride, height, row_bytes):
    return stride * (height - 1) + row_bytes


def same_geometry(a, b):
    return (a.width, a.height, a.flow_stride) == (b.width, b.height, b.flow_stride)


# One job's data

@dataclasses.dataclass
class JobPlan:
    job: fx.Job
    params: fx.Params
    seq: object
    prior_from: object = None
    rderr: dict = None
    wrerr: int = None
    aborted: bool = False
    illegal: str = ""
    clean_output: bool = True


def junk_gaps(memory, rng, base, stride, height, row_bytes):
    """Fill the bytes after each row with junk the design must not use."""
    gap = min(stride - row_bytes, GAP_CHECK)
    if gap > 0:
        for y in range(height):
            memory.write(base + y * stride + row_bytes, rng.integers(1, 256, gap, dtype=np.uint8))
    memory.write(base - 16, rng.integers(1, 256, 16, dtype=np.uint8))


def prefill_output(memory, job, params):
    row_bytes = 8 * params.width
    span = min(params.flow_stride, row_bytes + GAP_CHECK)
    fill = np.full(span, PREFILL, dtype=np.uint8)
    for y in range(params.height):
        memory.write(job.out + y * params.flow_stride, fill)
    memory.write(job.out - 16, np.full(16, PREFILL, dtype=np.uint8))
    if job.stats_en:
        memory.write(job.stats - 16, np.full(128 + 32, PREFILL, dtype=np.uint8))


def wild_prior(rng, shape):
    u = rng.integers(-32768, 32768, shape)
    v = rng.integers(-32768, 32768, shape)
    xi = rng.integers(-32768, 32768, shape)
    conf = rng.integers(0, 256, shape)
    return fx.encode_records(u, v, xi, conf, rng.integers(0, 256, shape))


def place_job(sc, alloc, rng, nrng, params, tag, param_set, mask_en, prior_mode, stats_en, prior_from, route):
    """Make one job's frames, mask and prior, and place them with its buffers."""
    p = params
    depth = 12 if p.depth else 8
    bpp = 2 if p.depth else 1
    seq = gc.make_sequence(draw_sequence_spec(rng, p.width, p.height, depth, mask_en, route["motion"]))
    memory = PlacedMemory(sc)
    bases = {}

    # Frames with junk in the row gaps and in the unused high bits
    for name, frame in zip(("prev", "cur", "next"), seq.frames):
        base = alloc.take(plane_span(p.frame_stride, p.height, p.width * bpp))
        data = gc.luma_bytes(seq, frame, nrng, junk=True)
        memory.write_rows(base, p.frame_stride, data)
        junk_gaps(memory, nrng, base, p.frame_stride, p.height, p.width * bpp)
        bases[name] = base

    # Mask with junk in the bits past the last column
    mask_bytes = (p.width + 7) // 8
    bases["mask"] = alloc.take(plane_span(p.mask_stride, p.height, mask_bytes))
    raw = gc.mask_bytes(seq)
    if p.width % 8:
        tail = (0xFF << (p.width % 8)) & 0xFF
        raw[:, -1] |= (nrng.integers(0, 256, p.height) & tail).astype(np.uint8)
    memory.write_rows(bases["mask"], p.mask_stride, raw)
    junk_gaps(memory, nrng, bases["mask"], p.mask_stride, p.height, mask_bytes)

    # Prior records
    flow_span = plane_span(p.flow_stride, p.height, 8 * p.width)
    prior_en = int(prior_mode is not None)
    if prior_mode == "chain":
        bases["prior"] = prior_from.job.out
    elif prior_mode == "context":
        # Leave a stray base and enable bit beside a context prior, which must ignore them
        bases["prior"] = rng.getrandbits(40)
        prior_en = rng.randint(0, 1)
    elif prior_mode is None:
        bases["prior"] = rng.choice([0, rng.getrandbits(40)])
    else:
        bases["prior"] = alloc.take(flow_span, 16)
        if prior_mode == "synthetic":
            prior = gc.synthetic_prior(seq, nrng, zero_fraction=rng.choice([0.0, 0.1, 0.5]))
        else:
            prior = wild_prior(nrng, (p.height, p.width))
        memory.write_rows(bases["prior"], p.flow_stride, prior.reshape(p.height, -1))
        junk_gaps(memory, nrng, bases["prior"], p.flow_stride, p.height, 8 * p.width)

    bases["out"] = alloc.take(flow_span + GAP_CHECK, 16)
    stats_base = alloc.take(256, 16)
    if rng.random() < 0.3:
        stats_base = alloc.take(0x2000, 16)
        stats_base = gc.align(stats_base, 0x1000) + 0x1000 - 16 * rng.randint(1, 7)
        alloc.cursor = max(alloc.cursor, stats_base + 256)
    job = fx.Job(prev=bases["prev"], cur=bases["cur"], next=bases["next"], prior=bases["prior"],
                 mask=bases["mask"], out=bases["out"], stats=stats_base, tag=tag, param_set=param_set,
                 prior_en=prior_en, mask_en=int(mask_en), stats_en=int(stats_en), fb_en=route["fb_en"],
                 camera=route["camera"], ctx_prior=int(prior_mode == "context"), ctx_update=route["ctx_update"])
    prefill_output(memory, job, p)
    return JobPlan(job=job, params=p, seq=seq, prior_from=prior_from)


# Read error placement

def read_spans(p, j, plane):
    """(base, stride, first byte, end byte) of each tile column's reads of a plane."""
    bpp = 2 if p.depth else 1
    base, stride, unit = {"prev": (j.prev, p.frame_stride, bpp), "cur": (j.cur, p.frame_stride, bpp),
                          "next": (j.next, p.frame_stride, bpp), "mask": (j.mask, p.mask_stride, None),
                          "prior": (j.prior, p.flow_stride, 8)}[plane]
    return base, stride, unit


def tile_window(params, tx, ty):
    return fx.tile_window(tx, ty, params.width, params.height)


def row_span(p, job, plane, tx, y):
    base, stride, unit = read_spans(p, job, plane)
    _, _, x_lo, x_hi = tile_window(p, tx, 0)
    if unit is None:
        first, end = x_lo >> 3, (x_hi >> 3) + 1
    else:
        first, end = x_lo * unit, (x_hi + 1) * unit
    row = base + y * stride
    return (row + first) & ~0xF, row + end


def place_read_error(rng, plan, running):
    """Pick a burst start that exactly one tile issues first, in exactly one of its bursts.

    The word there then fails in the reads of that tile only. The rules are those of a failed whole
    burst, so the fixed seeds still draw the scenarios they drew for it.
    """
    p = plan.params
    cols, rows = fx.tile_counts(p.width, p.height)

    # Favour the mask and prior, whose beats and rows the loader picks in its own way
    planes = ["prev", "cur", "next"] + (["mask"] * 2 if running.mask_en else [])

    # Keep the error off the prior of a job with the check, whose own stream reads the same beats
    if running.prior_en and not running.fb_en:
        planes += ["prior"] * 3
    for _ in range(200):
        plane = rng.choice(planes)
        tx = rng.randrange(cols)
        ty = rng.randrange(rows)
        y_lo, y_hi, _, _ = tile_window(p, tx, ty)
        y = rng.randint(y_lo, y_hi)
        addr, _ = row_span(p, running, plane, tx, y)

        # Reject a start that a split burst of another tile column could share
        clash = False
        for other in range(cols):
            if other == tx:
                continue
            start, end = row_span(p, running, plane, other, y)
            if start < addr < end and (addr % 256 == 0 or (addr - start) % 256 == 0):
                clash = True
        if clash:
            continue

        # Reject a start that the failing tile reads in another burst, whose order is free
        spot = fx.failing_read_burst(p, running, addr >> 4, 0, True)
        if spot is None or not spot["exact"]:
            continue
        return {"addr": addr, "plane": plane, "row": y, "tile": spot["tile"], "readers": spot["readers"]}
    return None


# Scenario with full-span output checks

class RandomScenario(gc.Scenario):
    def __init__(self, name, folder, seed, axi):
        super().__init__(name, folder, seed, axi)
        self.write_ranges = []

    def check_job(self, entry):
        job = entry.get("effective", entry["job"])
        params = entry["params"]
        result = entry["result"]
        if job.miss:
            self.comment("job %x: context miss, so it runs without a prior" % job.tag)
        else:
            self.comment("job %x: prior source %s%s" % (job.tag, SOURCE_NAMES[job.resolved],
                         " from the context of job %x at %x" % (job.ctx_tag, job.prior)
                         if job.resolved == fx.PRIOR_CONTEXT else ""))
        H, W = params.height, params.width
        strobe = np.full((H, W), 0xFF, dtype=np.int64)
        for tx, ty, rows in entry.get("skip_tiles", []):
            y0, x0 = fx.CORE_H * ty, fx.CORE_W * tx
            strobe[y0:y0 + min(rows, fx.CORE_H), x0:x0 + fx.CORE_W] = 0
        lines = self.record_lines(job, params, strobe)
        if result.stats is not None:
            for k in range(9):
                addr = job.stats + 16 * k
                lines.append("%010x %s %04x" % (addr, gc.hex_line(self.memory.read(addr, 16)), 0xFFFF))
        if lines:
            name = self.new_file("check_%04x" % job.tag)
            with open(os.path.join(self.folder, name), "w") as handle:
                handle.write("\n".join(lines) + "\n")
            self.emit("CHECK %s" % name)
        else:
            self.comment("job %x leaves nothing to check" % job.tag)
        summary = {}
        for info in result.tiles.values():
            summary[info["tile_flags"]] = summary.get(info["tile_flags"], 0) + 1
        self.comment("job %x: %d records, tile flags %s" % (job.tag, int(result.written.sum()),
                     ", ".join("%02x x%d" % kv for kv in sorted(summary.items()))))

    def record_lines(self, job, params, strobe):
        """Expected 16-byte lines of every record and the gap bytes after each row."""
        W = params.width
        row_bytes = 8 * W
        span = min(params.flow_stride, row_bytes + GAP_CHECK)
        byte_strobe = np.zeros(gc.align(span, 16), dtype=np.int64)
        lines = []
        for y in range(params.height):
            row = job.out + y * params.flow_stride
            byte_strobe[:] = 0
            if strobe is not None:
                bits = (strobe[y][:, None] >> np.arange(8)) & 1
                byte_strobe[:row_bytes] = bits.reshape(-1)
            byte_strobe[row_bytes:span] = 1
            data = self.memory.read(row, len(byte_strobe))
            for k in range(0, len(byte_strobe), 16):
                bits = byte_strobe[k:k + 16]
                if not bits.any():
                    continue
                mask = int((bits << np.arange(16)).sum())
                lines.append("%010x %s %04x" % (row + k, gc.hex_line(data[k:k + 16]), mask))
        return lines

    def check_gaps(self, job, params):
        """Only the gap bytes of an aborted job's rows, which must keep their fill."""
        lines = self.record_lines(job, params, None)
        if not lines:
            return
        name = self.new_file("gaps_%04x" % job.tag)
        with open(os.path.join(self.folder, name), "w") as handle:
            handle.write("\n".join(lines) + "\n")
        self.emit("CHECK %s" % name)

    def allow_writes(self, job, params):
        self.write_ranges.append((job.out, job.out + (params.height - 1) * params.flow_stride + 8 * params.width))
        if job.stats_en:
            self.write_ranges.append((job.stats, job.stats + 128))

    def emit_nowrite(self):
        cursor = 0
        for low, high in sorted(self.write_ranges):
            if low > cursor:
                self.emit("NOWRITE %010x %010x" % (cursor, low))
            cursor = max(cursor, high)
        self.emit("NOWRITE %010x %010x" % (cursor, ADDR_TOP))


# Scenario builder

class RandomCase:
    def __init__(self, seed, folder, name, size="mixed", work=None, avoid=(), levels=1):
        self.seed = seed
        self.levels = levels
        self.avoid = set(avoid)
        self.rng = random.Random(seed)
        self.nrng = np.random.default_rng(seed)
        self.size = size
        self.work = work
        self.sc = RandomScenario(name, folder, seed, draw_axi(self.rng))
        self.sc.context_checks = True
        self.alloc = Allocator(self.rng)
        self.tags = set()
        self.budget = 0
        self.first_job = True
        self.programmed = set()
        self.counts = collections.Counter()

        # Draw the abort stalls from a stream of their own, so that the other draws of a seed stay as they were
        self.stall_rng = random.Random("stall %d %d" % (seed, levels))

        # Give every camera its own set and a motion that drifts from frame to frame
        self.camera_set = list(range(fx.CAMERAS))
        self.rng.shuffle(self.camera_set)
        self.motions = [draw_motion(self.rng) for _ in range(fx.CAMERAS)]
        self.last_output = {}

        # Expected geometry and valid bit of each context, to draw context priors that mostly hit
        self.expected_contexts = {}

    def new_tag(self):
        while True:
            tag = self.rng.randint(0, 0xFFFF)
            if tag not in self.tags:
                self.tags.add(tag)
                return tag

    def job_budget(self, params, prior_en, fb_en):
        cols, rows = fx.tile_counts(params.width, params.height)
        axi = self.sc.axi
        duty = min(axi[2:]) / 100.0
        bpp = 2 if params.depth else 1
        beats = 3 * 192 * (256 * bpp // 16 + 2) + 192 * 3 + 192 * 130 * (int(prior_en) + int(fb_en)) + 2300
        coarse = sum(params.passes[level] * 30000 // 4 ** level for level in range(1, params.levels))
        per_tile = beats / duty + 4 * axi[0] + params.passes[0] * 30000 + coarse + 20000
        return int(3 * cols * rows * per_tile)

    def draw_geometry(self, jobs_left):
        rng = self.rng
        for _ in range(100):
            width, height = draw_size(rng, self.size)
            passes = rng.randint(1, 4)
            cols, rows = fx.tile_counts(width, height)
            # Count each tile's load as one more pass, because at a low ready duty it takes as long
            if self.work is None or cols * rows * (passes + 1) * jobs_left <= self.work:
                return width, height, passes
        return 32 + rng.randint(0, 192), 32 + rng.randint(0, 128), 1

    # Parameter sets
    def draw_set(self, param_set, jobs_left):
        """New values of a set; most keep its legal geometry, so the contexts of its cameras still match."""
        rng = self.rng
        old = self.sc.params[param_set]
        room = 0
        if param_set in self.programmed and fx.geometry_legal(old) and rng.random() < 0.8:
            cols, rows = fx.tile_counts(old.width, old.height)
            room = max(0, min(4, self.work // (cols * rows * jobs_left) - 1)) if self.work else 4
        if room:
            width, height, passes = old.width, old.height, rng.randint(1, room)
        else:
            width, height, passes = self.draw_geometry(jobs_left)
        params = draw_params(rng, width, height, rng.choice([8, 12]), passes)
        if room:
            params.flow_stride = old.flow_stride
        if self.levels > 1:
            params.levels = rng.randint(1, self.levels)
            params.passes = (passes, rng.randint(1, 3), rng.randint(1, 4))
        if "reject" in self.avoid:
            params.reject_thresh = 0
        self.sc.comment("set %d: %dx%d (%s), %d-bit, strides %x %x %x, %d level(s), passes %s, omega %d, guard %d, "
                        "grad %d %d %d %d, check %x %x %d"
                        % (param_set, width, height, "geometry kept" if room else "new geometry",
                           12 if params.depth else 8, params.frame_stride, params.mask_stride, params.flow_stride,
                           params.levels, "/".join(str(n) for n in params.passes[:params.levels]), params.omega,
                           params.guard, params.k0, params.k1, params.ss, params.st, params.fb_alpha, params.fb_beta,
                           params.fb_conf_cap))
        return params

    def program(self, param_set, params):
        sc = self.sc
        junk = self.rng.random() < 0.5
        for off, value in params.to_regs().items():
            if junk:
                value |= self.rng.getrandbits(32) & ~FIELD_MASKS[off] & 0xFFFFFFFF
            sc.write(gc.PARAM_BASE[param_set] + off, value)
        sc.params[param_set] = params
        self.programmed.add(param_set)
        if sc.pending:
            self.counts["set writes while busy"] += 1
        for off, value in params.to_regs().items():
            sc.read(gc.PARAM_BASE[param_set] + off, value)

    def refused_write(self, param_set):
        sc = self.sc
        off = gc.PARAM_OFFSETS[self.rng.choice(PARAM_NAMES)]
        sc.comment("set %d is named by a queued or running job, so a write to it is refused" % param_set)
        sc.write_param(param_set, off, self.rng.getrandbits(32), True)
        sc.read(gc.PARAM_BASE[param_set] + off, sc.params[param_set].to_regs()[off])
        self.counts["refused set writes"] += 1

    def free_set_write(self, param_set=None, jobs_left=1):
        """Program a set that no queued or running job names, which must be applied while the others wait."""
        sc = self.sc
        free = [number for number in range(fx.PARAM_SETS) if not sc.set_in_use(number)]
        if param_set is None:
            if not free:
                return
            param_set = self.rng.choice(free)
        assert param_set in free
        sc.comment("set %d is named by no queued or running job, so it changes while jobs of other sets wait"
                   % param_set)
        self.program(param_set, self.draw_set(param_set, jobs_left))

    # Camera contexts
    def invalidate(self, cameras):
        """Clear some of the given cameras' contexts, with junk above the camera bits now and then."""
        rng = self.rng
        sc = self.sc
        mask = sum(1 << camera for camera in cameras if rng.random() < 0.5)
        if not mask:
            return

        # See the running job busy first, because an invalidation in its start cycle would change its prior
        if sc.pending and mask >> sc.pending[0]["job"].camera & 1:
            running = sc.pending[0]["job"]
            sc.read(gc.REG_STATUS, 1 | (running.tag << 16), 0xFFFF0001)
        junk = rng.getrandbits(28) << 4 if rng.random() < 0.3 else 0
        sc.comment("invalidate the contexts of mask %x%s" % (mask, " while jobs wait" if sc.pending else ""))
        sc.invalidate(mask | junk)
        self.counts["invalidations"] += 1
        self.counts["invalidations while busy"] += int(bool(sc.pending))

        # A waiting job with the update bit still sets its camera's context afterwards
        updating = {entry["job"].camera for entry in sc.pending if entry["job"].ctx_update}
        for camera in range(fx.CAMERAS):
            if mask >> camera & 1 and camera in self.expected_contexts and camera not in updating:
                self.expected_contexts[camera] = (self.expected_contexts[camera][0], False)

    def open_cameras(self):
        """Cameras that an invalidation can name now; a running illegal job may have completed already."""
        sc = self.sc
        if sc.pending and sc.pending[0]["plan"].illegal:
            return [camera for camera in range(fx.CAMERAS) if camera != sc.pending[0]["job"].camera]
        return list(range(fx.CAMERAS))

    def draw_cameras(self, count):
        """Cameras of a phase's jobs, most of them streaming on from their last frame."""
        rng = self.rng
        streaming = [camera for camera in range(fx.CAMERAS)
                     if self.sc.contexts[camera].valid or camera in self.last_output]
        cameras = []
        for _ in range(count):
            if cameras and rng.random() < 0.7:
                cameras.append(rng.choice(cameras))
            elif streaming and rng.random() < 0.8:
                cameras.append(rng.choice(streaming))
            else:
                cameras.append(rng.randrange(fx.CAMERAS))
        return cameras

    # Jobs
    def make_job(self, camera, param_set, followed):
        """Draw a job of a camera: its prior source, the update bit and the check."""
        rng = self.rng
        params = self.sc.params[param_set]
        mask_en = rng.random() < 0.4
        route = {"camera": camera, "ctx_update": int(rng.random() < 0.8), "fb_en": 0, "motion": None}
        if rng.random() < 0.8:
            route["motion"] = near_motion(rng, self.motions[camera])
            self.motions[camera] = route["motion"]

        # Chain an address prior only to the camera's last whole output of the same geometry
        chain = self.last_output.get(camera)
        if chain is not None and not same_geometry(chain.params, params):
            chain = None
        geometry, valid = self.expected_contexts.get(camera, (None, False))
        hit = valid and geometry == (params.width, params.height, params.flow_stride)
        if hit:
            weights = {"context": 0.65, "chain": 0.2 if chain else 0.0, None: 0.05, "synthetic": 0.07, "wild": 0.03}
        elif chain is not None:
            weights = {"context": 0.15, "chain": 0.55, None: 0.15, "synthetic": 0.1, "wild": 0.05}
        else:
            weights = {"context": 0.2, None: 0.4, "synthetic": 0.27, "wild": 0.13}
        prior_mode = rng.choices(list(weights), list(weights.values()))[0]

        # Check against the camera's previous output only
        if prior_mode in ("context", "chain") and rng.random() < 0.7:
            route["fb_en"] = 1
        stats_en = rng.random() < 0.75
        if followed and "nostats_queue" in self.avoid:
            stats_en = True
        return place_job(self.sc, self.alloc, rng, self.nrng, params, self.new_tag(), param_set, mask_en,
                         prior_mode, stats_en, chain if prior_mode == "chain" else None, route)

    def make_illegal(self, plan, alone):
        rng = self.rng
        rules = ["out", "stats", "prior", "check_none", "overlap", "top"]
        if alone:
            rules += ["alpha", "shift", "passes", "flow_stride", "frame_stride", "mask_stride", "width"]
        rule = rng.choice(rules)
        job = plan.job
        p = dataclasses.replace(plan.params)
        span = plane_span(p.flow_stride, p.height, 8 * p.width)
        if rule in ("prior", "check_none", "overlap"):
            plan.prior_from = None
        if rule == "out":
            job.out += 8
        elif rule == "stats":
            job.stats_en = 1
            job.stats += rng.choice([4, 8, 12])
        elif rule == "prior":
            job.ctx_prior = 0
            job.prior_en = 1
            job.prior = (gc.align(job.prior, 16) + 8) & ADDR_TOP
        elif rule == "check_none":
            job.fb_en = 1
            job.ctx_prior = 0
            job.prior_en = 0
        elif rule == "overlap":
            # Start the prior anywhere from just below the output region to its last row
            job.ctx_prior = 0
            job.prior_en = 1
            job.prior = max(0, job.out + 16 * rng.randint(-(span // 16) + 1, (span - 1) // 16))
        elif rule == "top":
            job.out = min(gc.align((1 << 40) - span + 16, 16) + 16 * rng.randint(0, 64), (1 << 40) - 16)
        elif rule == "alpha":
            p.alpha_sq = 0
        elif rule == "shift":
            p.ss = rng.randint(13, 15)
        elif rule == "passes":
            p.passes = (0,) + tuple(p.passes[1:])
        elif rule == "flow_stride":
            p.flow_stride = 8 * p.width - 16 if rng.random() < 0.5 else gc.align(8 * p.width, 16) + 8
        elif rule == "frame_stride":
            p.frame_stride = p.width * (2 if p.depth else 1) - 1
        elif rule == "mask_stride":
            job.mask_en = 1
            p.mask_stride = (p.width + 7) // 8 - 1
        elif rule == "width":
            p.width = rng.choice([rng.randint(1, 31), rng.randint(4097, 8191)])
        plan.illegal = rule
        plan.params = p
        return p

    def stage_and_push(self, plan, extra):
        sc = self.sc
        job = plan.job
        regs = job.to_regs()
        junk = self.rng.random() < 0.5
        for off, value in regs.items():
            if junk and off in JOB_HI_OFFSETS:
                value |= self.rng.getrandbits(24) << 8
            if junk and off == 0x78:
                value |= self.rng.getrandbits(32) & JOB_CTRL_UNUSED
            sc.write(off, value)
        if junk:
            sc.read(0x78, job.ctrl())
            sc.read(0x6C, (job.out >> 32) & 0xFF)
        entry = sc.push(job, extra)
        assert entry is not None
        return entry

    def run_phase(self, phase):
        """Program the sets, push the phase's jobs, and check every outcome."""
        rng = self.rng
        sc = self.sc
        kind = phase["kind"]
        count = phase["jobs"]

        # Give each job a camera and, on most jobs, the camera's own set
        cameras = self.draw_cameras(count)
        order = [self.camera_set[camera] if rng.random() < 0.85 else rng.randrange(fx.PARAM_SETS)
                 for camera in cameras]

        # Invalidate contexts and program the sets while idle
        if rng.random() < 0.2:
            self.invalidate(range(fx.CAMERAS))
        for param_set in sorted(set(order)):
            self.program(param_set, self.draw_set(param_set, max(1, count)))

        # Make and push the jobs
        plans = []
        entries = []
        for index, (camera, param_set) in enumerate(zip(cameras, order)):
            if index > 0 and rng.random() < 0.2 and not sc.set_in_use(param_set):
                self.free_set_write(param_set, count)
            if index > 0 and rng.random() < 0.15:
                self.invalidate(self.open_cameras())
            if index > 0 and rng.random() < 0.1:
                self.refused_write(rng.choice(sorted({entry["set"] for entry in sc.pending})))
            plan = self.make_job(camera, param_set, index < len(order) - 1)
            alone = order.count(param_set) == 1
            if rng.random() < 0.06 and kind == "plain" and index == len(order) - 1:
                params = self.make_illegal(plan, alone)
                if alone:
                    self.program(param_set, params)
                else:
                    plan.params = sc.params[param_set]
            extra = {}
            if kind == "rderr" and index == 0 and not plan.illegal:
                running = fx.resolve_prior(plan.job, plan.params, sc.contexts)
                spot = place_read_error(rng, plan, running)
                if spot is not None:
                    plan.rderr = spot
                    sc.comment("read error on %s row %d of tile column %d, in the reads of tile %d,%d only"
                               % ((spot["plane"], spot["row"], spot["tile"][0]) + spot["tile"]))
                    extra.update(sc.fail_words(running, [spot["addr"]], only=spot["tile"], params=plan.params))
            if kind == "wrerr" and index == 0 and self.first_job and not plan.illegal:
                n = rng.randint(0, 7)
                plan.wrerr = n
                plan.clean_output = False
                sc.emit("WRERR %d %d" % (n, gc.RESP_SLVERR))
                sc.comment("write burst %d fails; it belongs to tile 0,0, whose rows it may cover are not checked" % n)
                rows = 2 if n == 0 else fx.CORE_H
                extra.update({"extra_status": fx.STATUS_WRITE_ERR, "extra_log": [(fx.LOG_WRITE_ERR, 0, 0)],
                              "skip_tiles": [(0, 0, rows)]})
            if kind == "abort" and index == 0:
                plan.clean_output = False
            if plan.illegal:
                sc.comment("job %x is illegal (%s)" % (plan.job.tag, plan.illegal))
                plan.clean_output = False
            self.describe(plan)
            entry = self.stage_and_push(plan, extra)
            entry["plan"] = plan
            plans.append(plan)
            entries.append(entry)
            self.first_job = False
            if not plan.illegal:
                sc.allow_writes(plan.job, plan.params)
                self.budget += self.job_budget(plan.params, plan.job.prior_en or plan.job.ctx_prior, plan.job.fb_en)
            else:
                self.budget += 100000
            if plan.clean_output:
                self.last_output[camera] = plan
            else:
                self.last_output.pop(camera, None)
            if plan.job.ctx_update:
                self.expected_contexts[camera] = ((plan.params.width, plan.params.height, plan.params.flow_stride),
                                                  plan.clean_output)

            # Check the queue while the first job cannot have completed
            if index == 1 and not plans[0].illegal and kind != "abort":
                running = sc.pending[0]["job"].tag
                sc.read(gc.REG_STATUS, 1 | (1 << 4) | (running << 16), 0xFFFF01F1)

        # Write the sets and contexts while the jobs wait
        if rng.random() < 0.3:
            self.free_set_write()
        if rng.random() < 0.3:
            self.invalidate(self.open_cameras())
        if rng.random() < 0.5 and not plans[0].illegal:
            self.refused_write(rng.choice(sorted({entry["set"] for entry in sc.pending})))

        # Abort the first job at a random point
        if kind == "abort":
            self.abort_first(plans)

        # Wait, then check records, the statistics and the registers
        enable = rng.choice([0, 0, 1, 0x7F, rng.randint(0, 0x7F)])
        if enable:
            sc.write(gc.REG_IRQ_ENABLE, enable)
            if enable & 1:
                sc.emit("WAIT_IRQ %d" % self.budget)
        sc.wait_idle(self.budget + 200000)
        for plan in plans:
            if plan.aborted:
                sc.check_gaps(plan.job, plan.params)
        sc.complete_all()
        if enable:
            sc.write(gc.REG_IRQ_ENABLE, 0)
        sc.check_registers()
        self.budget = 0
        self.count_jobs(entries)

    def count_jobs(self, entries):
        counts = self.counts
        for entry in entries:
            job = entry["job"]
            running = entry["effective"]
            plan = entry["plan"]
            counts["jobs"] += 1
            counts["camera %d" % job.camera] += 1
            counts["set %d" % job.param_set] += 1
            counts["source %s" % SOURCE_NAMES[job.source]] += 1
            counts["context hits"] += int(running.resolved == fx.PRIOR_CONTEXT)
            counts["context misses"] += running.miss
            counts["address chained"] += int(plan.prior_from is not None)
            counts["update bit"] += job.ctx_update
            counts["check"] += job.fb_en
            counts["check with a prior"] += int(job.fb_en and running.prior_en and not plan.illegal)
            counts["illegal"] += int(bool(plan.illegal))
            counts["aborted"] += int(plan.aborted)

    def abort_first(self, plans):
        rng = self.rng
        sc = self.sc
        plan = plans[0]
        p = plan.params
        cols, rows = fx.tile_counts(p.width, p.height)
        passes = 1 if p.stop_thresh else p.passes[0]
        least = cols * rows * passes * PASS_CYCLES_MIN
        axi = sc.axi
        mode = rng.random()
        if mode < 0.2 and axi[0] >= 20:
            line = "WAIT_RD_OUT 1 %d" % least
            where = "with a read outstanding"
        elif mode < 0.4 and cols * rows >= 2 and axi[1] >= 20:
            line = "WAIT_WR_OUT 1 %d" % (self.budget + 100000)
            where = "with a write outstanding"
        else:
            wait = rng.randint(0, max(0, int(0.8 * least) - 2000))
            line = "WAIT %d" % wait
            where = "%d cycles after the pushes" % wait

        # Replace the wait by a bus stall on most aborts; the wait is still drawn, so later draws stay put
        stall = self.draw_stall(plan, cols * rows, passes)
        if stall:
            where = self.start_stall(plan, stall)
        else:
            sc.emit(line)

        # An abort naming a queued job is ignored; it goes first, because the queued job may start soon after
        if len(plans) > 1 and rng.random() < 0.3:
            tag = plans[1].job.tag
            sc.comment("abort naming queued job %x is ignored" % tag)
            sc.write(gc.REG_ABORT, tag)
            sc.irq |= gc.IRQ_ABORT_IGNORED
            sc.log(fx.LOG_ABORT_IGNORED, 0, 0, tag)

        # End a stall just before the abort, with it or some cycles after it
        if stall and stall["order"] != "after":
            self.end_stall(stall)
            if stall["lead"]:
                sc.emit("WAIT %d" % stall["lead"])
        sc.comment("abort job %x %s" % (plan.job.tag, where))
        sc.write(gc.REG_ABORT, plan.job.tag)
        sc.pending[0]["aborted"] = True
        plan.aborted = True
        plan.clean_output = False
        if stall and stall["order"] == "after":
            sc.emit("WAIT %d" % stall["lag"])
            self.end_stall(stall)

    def draw_stall(self, plan, tiles, passes):
        """A write response hold or read data stall that ends around the abort, or None."""
        draw = self.stall_rng
        if draw.random() >= STALL_SHARE or plan.illegal:
            return None
        stall = {"channel": "read" if draw.random() < STALL_READ_SHARE else "write",
                 "cycles": draw.randint(STALL_MIN, STALL_MAX),
                 "order": draw.choice(["before", "at", "after"]),
                 "lead": 0, "lag": 0, "start": 0, "next_tile": None}
        if stall["order"] == "before":
            stall["lead"] = draw.randint(0, RELEASE_LEAD_MAX)
        elif stall["order"] == "after":
            # Release most late ones within a few cycles, so that the aborting job completes at once
            stall["lag"] = draw.randint(0, RELEASE_LAG_SHORT if draw.random() < 0.6 else RELEASE_LAG_MAX)

        # Start a read stall while the last tile's load is still ahead, so the job cannot complete in it
        if stall["channel"] == "read":
            stall["start"] = draw.randint(0, max(0, int(0.8 * (tiles - 2) * passes * PASS_CYCLES_MIN)))

        # Keep every held response inside the write timeout, whose log entries the model does not place
        p = plan.params
        if stall["channel"] == "write" and p.wtimeout:
            stall["cycles"] = min(stall["cycles"], p.wtimeout - stall["lag"] - TIMEOUT_MARGIN)

        # Time a hold of a multi-level job from the second tile's first L0 pass, which waits for the held drain
        if stall["channel"] == "write" and p.levels > 1 and tiles > 1 and not p.wtimeout:
            stall["next_tile"] = (1, 0) if fx.tile_counts(p.width, p.height)[0] > 1 else (0, 1)
        return stall

    def start_stall(self, plan, stall):
        """Stall a channel of the aborted job and wait out the stall; returns where the abort falls."""
        sc = self.sc
        job = plan.job
        axi = sc.axi
        order = {"before": "%s after its release" % cycles(stall["lead"]), "at": "at its release",
                 "after": "%s before its release" % cycles(stall["lag"])}[stall["order"]]
        if stall["channel"] == "write":
            # Hold the burst that writes the first record, and time the stall from the first write address.
            # This assumes that tile 0,0 writes its first row first, as the write error draws do.
            since = "the first L0 pass of tile %d,%d starts" % stall["next_tile"] if stall["next_tile"] else "it"
            sc.comment("hold the write responses of job %x from its first burst, for %d cycles after %s"
                       % (job.tag, stall["cycles"], since))
            sc.emit("WRHOLD_FILL %010x 1 16 %x" % (job.out, plan.params.flow_stride))
            sc.emit("WAIT_WR_OUT 1 %d" % (self.budget + 100000))
            if stall["next_tile"]:
                sc.emit("WAIT_PASS 0 1 %d" % (self.budget + 100000))
            self.counts["write holds"] += 1
        else:
            sc.comment("stall the read data of job %x %s after the pushes for %d cycles"
                       % (job.tag, cycles(stall["start"]), stall["cycles"]))
            if stall["start"]:
                sc.emit("WAIT %d" % stall["start"])
            sc.emit("AXI %d %d %d 0 %d %d %d" % (axi[0], axi[1], axi[2], axi[4], axi[5], axi[6]))
            self.counts["read stalls"] += 1
        sc.emit("WAIT %d" % stall["cycles"])
        return "after a %d-cycle %s stall, %s" % (stall["cycles"], stall["channel"], order)

    def end_stall(self, stall):
        sc = self.sc
        if stall["channel"] == "write":
            sc.emit("WRRELEASE")
        else:
            sc.emit("AXI %s" % " ".join(str(value) for value in sc.axi))

    def describe(self, plan):
        job = plan.job
        p = plan.params
        self.sc.comment("job %x camera %d set %d: source %s, update %d, check %d, mask %d, stats %d"
                        % (job.tag, job.camera, job.param_set, SOURCE_NAMES[job.source], job.ctx_update, job.fb_en,
                           job.mask_en, job.stats_en))
        self.sc.comment("  bases %x %x %x prior %x mask %x out %x stats %x%s"
                        % (job.prev, job.cur, job.next, job.prior, job.mask, job.out, job.stats,
                           ", prior chained to job %x" % plan.prior_from.job.tag if plan.prior_from else ""))
        self.sc.comment("  alpha %x lambda %x stop %d div %d reject %d sat %x %x conf %d %d stats %d wtimeout %x"
                        % (p.alpha_sq, p.lambda_sq, p.stop_thresh, p.div_thresh, p.reject_thresh, p.sat8, p.sat12,
                           p.conf_gshift, p.conf_rshift, p.stats_shift, p.wtimeout))

    def build(self, kind=None):
        rng = self.rng
        sc = self.sc
        sc.read(gc.REG_ID, gc.ID_VALUE)
        kinds = ["plain"] * 10 + ["queue"] * 4 + ["abort"] * 3 + ["rderr"] * 3 + ["wrerr"] * 2
        first = kind or rng.choice(kinds)
        phases = [first]
        while len(phases) < 3 and rng.random() < (0.6 if len(phases) == 1 else 0.25):
            phases.append(rng.choice(["plain", "plain", "queue", "abort", "rderr"]))
        for index, name in enumerate(phases):
            jobs = 1
            if name == "queue":
                jobs = rng.randint(2, 4)
            elif name == "abort":
                jobs = 2
            elif rng.random() < 0.5:
                jobs = 2
            sc.comment("phase %d: %s, %d job(s)" % (index, name, jobs))
            self.run_phase({"kind": "plain" if name == "queue" else name, "jobs": jobs})
        sc.emit_nowrite()
        sc.write_files()
        self.counts["scenarios"] += 1
        return phases


def parse_seeds(text):
    seeds = []
    for part in text.split(","):
        if "-" in part:
            low, high = part.split("-")
            seeds.extend(range(int(low), int(high) + 1))
        elif part:
            seeds.append(int(part))
    return seeds


SUMMARY = [("scenarios", ["scenarios"]),
           ("jobs", ["jobs", "illegal", "aborted"]),
           ("abort stalls", ["write holds", "read stalls"]),
           ("cameras", ["camera 0", "camera 1", "camera 2", "camera 3"]),
           ("parameter sets", ["set 0", "set 1", "set 2", "set 3"]),
           ("prior source", ["source none", "source address", "source context"]),
           ("resolved", ["context hits", "context misses", "address chained"]),
           ("contexts", ["update bit", "invalidations", "invalidations while busy"]),
           ("check", ["check", "check with a prior"]),
           ("set writes", ["set writes while busy", "refused set writes"])]


def write_case(args, seed):
    name = "%s_%s%d" % (args.prefix, args.size[0], seed)
    folder = os.path.join(args.build, name)
    os.makedirs(folder, exist_ok=True)
    for old in os.listdir(folder):
        if old.endswith(".txt"):
            os.remove(os.path.join(folder, old))
    start = time.time()
    kind = KINDS[seed % len(KINDS)] if args.rotate else args.kind
    case = RandomCase(seed, folder, name, args.size, args.work, args.avoid, args.levels)
    phases = case.build(kind)
    counts = case.counts
    text = "  wrote %s (%s) in %.1f s: %d job(s), %d with the check, %d invalidation(s), %d refused set write(s)" % (
        folder, ", ".join(phases), time.time() - start, counts["jobs"], counts["check"], counts["invalidations"],
        counts["refused set writes"])
    return text, counts


def print_summary(counts):
    print("gen_random: summary", flush=True)
    for title, keys in SUMMARY:
        print("  %-15s %s" % (title, ", ".join("%s %d" % (key, counts[key]) for key in keys)), flush=True)


def main():
    parser = argparse.ArgumentParser(description="Write random job scenarios")
    parser.add_argument("build", help="folder that receives one sub-folder per seed")
    parser.add_argument("--seeds", default="1-12", help="seed list, for example 1-12,40")
    parser.add_argument("--prefix", default="rnd", help="case name prefix")
    parser.add_argument("--size", choices=["small", "normal", "mixed"], default="mixed")
    parser.add_argument("--work", type=int, default=None, help="limit of tiles times passes and loads per phase")
    parser.add_argument("--kind", choices=KINDS, default=None)
    parser.add_argument("--rotate", action="store_true", help="take the first phase's kind from the seed in turn")
    parser.add_argument("--avoid", action="append", default=[], choices=["reject", "nostats_queue"],
                        help="leave out a feature with a known failure")
    parser.add_argument("--levels", type=int, choices=[1, 2, 3], default=1, help="most levels a parameter set draws")
    parser.add_argument("--jobs", type=int, default=os.cpu_count(), help="cases written at the same time")
    args = parser.parse_args()

    # Write the cases in parallel and report each as it finishes
    seeds = parse_seeds(args.seeds)
    print("gen_random: %d case(s) into %s" % (len(seeds), args.build), flush=True)
    total = collections.Counter()
    with multiprocessing.Pool(max(1, args.jobs)) as pool:
        for line, counts in pool.imap_unordered(functools.partial(write_case, args), seeds):
            print(line, flush=True)
            total.update(counts)
    print_summary(total)
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# Test case generator

import argparse
import dataclasses
import glob
import json
import multiprocessing
import os
import sys
import time

import numpy as np
from scipy import ndimage

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import dof_fixed as fx  # noqa: E402
import dof_float as fl  # noqa: E402
import gen_occlusion  # noqa: E402

CASE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
# Case files written by gen_extra.py and gen_registers.py, whose builders add options of their own
EXTRA_CASE_FILES = ("release3_one_level.json", "register_port.json")

REG_ID = 0x000
REG_STATUS = 0x004
REG_DONE_COUNT = 0x00C
REG_LAST_STATUS = 0x010
REG_IRQ_STATUS = 0x018
REG_IRQ_ENABLE = 0x01C
REG_ERRLOG_COUNT = 0x020
REG_ERRLOG_HEAD = 0x024
REG_ERRLOG_POP = 0x028
REG_ABORT = 0x02C
REG_QUEUE_FLUSH = 0x030
REG_CTX_INVALIDATE = 0x034
REG_JOB_PUSH = 0x07C
PARAM_SETS = 4
PARAM_BASE = (0x100, 0x180, 0x200, 0x280)
CAMERAS = 4
CONTEXT_BASE = (0x080, 0x0A0, 0x0C0, 0x0E0)
CONTEXT_OFFSETS = (0x00, 0x04, 0x08, 0x0C, 0x10, 0x14)
PARAM_OFFSETS = {"FRAME_SIZE": 0x00, "FORMAT": 0x04, "FRAME_STRIDE": 0x08, "MASK_STRIDE": 0x0C,
                 "FLOW_STRIDE": 0x10, "PASSES": 0x14, "SOLVER": 0x18, "ALPHA_SQ": 0x1C, "LAMBDA_SQ": 0x20,
                 "STOP_THRESH": 0x24, "DIV_THRESH": 0x28, "REJECT_THRESH": 0x2C, "GRAD": 0x30,
                 "SAT_CODE": 0x34, "CONF": 0x38, "STATS": 0x3C, "WTIMEOUT": 0x40, "FB_ALPHA": 0x44,
                 "FB_BETA": 0x48, "FB_CONF_CAP": 0x4C}
# Check registers, written only when a set's value changes, so jobs without the check keep their scenarios
CHECK_PARAM_OFFSETS = (0x44, 0x48, 0x4C)
ID_VALUE = 0x444F4602
RESP_OKAY = 0
RESP_EXOKAY = 1
RESP_SLVERR = 2

IRQ_DONE = 0x01
IRQ_ERROR = 0x02
IRQ_ABORTED = 0x04
IRQ_LOGGED = 0x08
IRQ_WTIMEOUT = 0x10
IRQ_ABORT_IGNORED = 0x20
IRQ_OVERFLOW = 0x40

# Tags of the jobs with the check, which measure_cases.py holds to other pass-time and traffic rules
CHECK_JOBS = "check_jobs.txt"

# Tile fields of a log entry for the statistics record's write burst
STATS_TILE = 31
BURST_RECORDS = 32

PASS_FUSED = 0
PASS_STORED = 1
PASS_MEASURE = 3


# Synthetic sequences

@dataclasses.dataclass
class Sequence:
    width: int
    height: int
    depth: int
    frames: list
    valid: np.ndarray
    flow_u: np.ndarray
    flow_v: np.ndarray
    early: np.ndarray = None
    layers: object = None


def make_texture(kind, shape, rng):
    H, W = shape
    if kind == "sines":
        yy, xx = np.mgrid[0:H, 0:W].astype(float)
        image = np.zeros(shape)
        for _ in range(6):
            freq = rng.uniform(0.03, 0.25)
            angle = rng.uniform(0, np.pi)
            phase = rng.uniform(0, 2 * np.pi)
            image += np.sin(freq * (np.cos(angle) * xx + np.sin(angle) * yy) + phase)
    else:
        image = np.zeros(shape)
        for sigma, weight in ((1.2, 0.35), (3.0, 0.45), (8.0, 0.8)):
            layer = ndimage.gaussian_filter(rng.standard_normal(shape), sigma)
            image += weight * layer / layer.std()
    image -= image.min()
    return image / max(image.max(), 1e-9)


def make_sequence(spec):
    """Three frames of a textured scene under a known similarity motion, and t-2 when asked."""
    if spec.get("kind") == "occlusion":
        return occlusion_sequence(spec)
    W = spec["width"]
    H = spec["height"]
    depth = spec.get("depth", 8)
    rng = np.random.default_rng(spec.get("seed", 1))
    full = 255.0 if depth == 8 else 4095.0
    motion = spec.get("motion", {})
    shift = motion.get("shift", [0.0, 0.0])
    theta = np.deg2rad(motion.get("rotate_deg", 0.0))
    scale = 1.0 + motion.get("divergence", 0.0)
    M = scale * np.array([[np.cos(theta), -np.sin(theta)], [np.sin(theta), np.cos(theta)]])
    Minv = np.linalg.inv(M)
    t = np.array([shift[0], shift[1]])
    centre = np.array([(W - 1) / 2.0, (H - 1) / 2.0])

    margin = 48 + int(np.ceil(np.abs(t).max() + (abs(theta) + abs(scale - 1)) * max(W, H)))
    texture_kind = spec.get("texture", "noise")
    lo, hi = spec.get("range", [0.08, 0.92])
    if texture_kind == "flat":
        base = np.full((H + 2 * margin, W + 2 * margin), spec.get("level", 0.5))
    elif texture_kind == "edge":
        base = np.full((H + 2 * margin, W + 2 * margin), lo)
        base[:, margin + spec.get("edge_col", W // 2):] = hi
    else:
        base = lo + (hi - lo) * make_texture(texture_kind, (H + 2 * margin, W + 2 * margin), rng)

    yy, xx = np.mgrid[0:H, 0:W].astype(float)
    pts = np.stack([xx - centre[0], yy - centre[1]], axis=-1)
    forward = pts @ M.T + centre + t
    backward = (pts - t) @ Minv.T + centre
    flow = (forward - backward) / 2.0

    frames = []
    gain = spec.get("gain_ramp", 0.0)
    noise = spec.get("noise", 0.0)
    for k, where in ((-1, forward), (0, np.stack([xx, yy], axis=-1)), (1, backward)):
        coords = [where[..., 1] + margin, where[..., 0] + margin]
        image = ndimage.map_coordinates(base, coords, order=3, mode="reflect")
        image = image * (1.0 + gain * k) * full
        if noise:
            image = image + rng.normal(0.0, noise * full, image.shape)
        if spec.get("half_saturated"):
            image[:, W // 2:] = full
        for x0, y0, x1, y1 in spec.get("flat_boxes", []):
            image[y0:y1, x0:x1] = spec.get("level", 0.5) * full
        frames.append(np.clip(np.round(image), 0, full).astype(np.int64))

    # Add frame t-2 last, so the random draws of the other frames stay as they were
    early = None
    if spec.get("early_frame"):
        before = (forward - centre) @ M.T + centre + t
        image = ndimage.map_coordinates(base, [before[..., 1] + margin, before[..., 0] + margin], order=3,
                                        mode="reflect")
        image = image * (1.0 - 2 * gain) * full
        if noise:
            image = image + rng.normal(0.0, noise * full, image.shape)
        early = np.clip(np.round(image), 0, full).astype(np.int64)

    valid = np.ones((H, W), dtype=bool)
    fraction = spec.get("mask_fraction", 0.0)
    if fraction:
        valid &= rng.random((H, W)) >= fraction
    for _ in range(spec.get("mask_holes", 0)):
        cy = rng.integers(0, H)
        cx = rng.integers(0, W)
        radius = rng.integers(2, 9)
        valid &= (yy - cy) ** 2 + (xx - cx) ** 2 > radius ** 2
    return Sequence(W, H, depth, frames, valid, flow[..., 0], flow[..., 1], early)


def occlusion_sequence(spec):
    """Frames t-2 to t+1 of a textured foreground moving over a textured background."""
    layers = gen_occlusion.make_layers(spec)
    valid = np.ones((layers.height, layers.width), dtype=bool)
    return Sequence(layers.width, layers.height, layers.depth, layers.frames[1:], valid, layers.flow_u,
                    layers.flow_v, layers.frames[0], layers)


def luma_bytes(seq, frame, rng, junk):
    if seq.depth == 8:
        return frame.astype(np.uint8)
    value = frame.astype(np.int64)
    if junk:
        value |= rng.integers(0, 16, value.shape) << 12
    out = np.zeros((seq.height, 2 * seq.width), dtype=np.uint8)
    out[:, 0::2] = value & 0xFF
    out[:, 1::2] = value >> 8
    return out


def mask_bytes(seq):
    nbytes = (seq.width + 7) // 8
    padded = np.zeros((seq.height, nbytes * 8), dtype=np.uint8)
    padded[:, :seq.width] = seq.valid
    return np.packbits(padded, axis=1, bitorder="little")


def synthetic_prior(seq, rng, zero_fraction=0.1):
    u = np.round(seq.flow_u * 32 + rng.normal(0, 4, seq.flow_u.shape)).astype(np.int64)
    v = np.round(seq.flow_v * 32 + rng.normal(0, 4, seq.flow_v.shape)).astype(np.int64)
    xi = rng.integers(-8, 9, u.shape)
    conf = rng.integers(1, 256, u.shape)
    conf[rng.random(u.shape) < zero_fraction] = 0
    flags = rng.integers(0, 256, u.shape)
    return fx.encode_records(u, v, xi, conf, flags)


def level_prior(seq, spec, rng):
    """A prior of one flow value with Gaussian noise, in record units."""
    shape = seq.flow_u.shape
    u = np.round(spec.get("u", 0) + rng.normal(0, spec.get("noise", 0), shape)).astype(np.int64)
    v = np.round(spec.get("v", 0) + rng.normal(0, spec.get("noise", 0), shape)).astype(np.int64)
    u = np.clip(u, -32768, 32767)
    v = np.clip(v, -32768, 32767)
    conf = np.full(shape, spec.get("conf", 200), dtype=np.int64)
    zero = np.zeros(shape, dtype=np.int64)
    return fx.encode_records(u, v, zero, conf, zero)


def motion_prior(seq, spec, rng):
    """The sequence's own motion as a prior, with noise, boxes of another flow and boxes of conf 0."""
    shape = seq.flow_u.shape
    noise = spec.get("noise", 0)
    u = np.round(seq.flow_u * 32 + rng.normal(0, noise, shape)).astype(np.int64)
    v = np.round(seq.flow_v * 32 + rng.normal(0, noise, shape)).astype(np.int64)
    conf = rng.integers(1, 256, shape)
    conf[rng.random(shape) < spec.get("zero_fraction", 0.0)] = 0

    # Add flow that varies along each axis, u with the row and v with the column, in pixels
    wave = spec.get("wave")
    if wave:
        yy, xx = np.mgrid[0:shape[0], 0:shape[1]]
        u += np.round(32 * (wave["base"][0] + wave["amp"][0] * np.sin(2 * np.pi * yy / wave["period"]))).astype(np.int64)
        v += np.round(32 * (wave["base"][1] + wave["amp"][1] * np.sin(2 * np.pi * xx / wave["period"]))).astype(np.int64)

    # Move the flow of each box by (du, dv) in record units, add noise of a given deviation to others
    # and clear the conf of the last ones
    for x0, y0, x1, y1, du, dv in spec.get("moved_boxes", []):
        u[y0:y1, x0:x1] += du
        v[y0:y1, x0:x1] += dv
    for x0, y0, x1, y1, sigma in spec.get("noisy_boxes", []):
        box = u[y0:y1, x0:x1].shape
        u[y0:y1, x0:x1] += np.round(rng.normal(0, sigma, box)).astype(np.int64)
        v[y0:y1, x0:x1] += np.round(rng.normal(0, sigma, box)).astype(np.int64)
    for x0, y0, x1, y1 in spec.get("zero_boxes", []):
        conf[y0:y1, x0:x1] = 0
    u = np.clip(u, -32768, 32767)
    v = np.clip(v, -32768, 32767)
    xi = rng.integers(-8, 9, shape)
    flags = rng.integers(0, 256, shape)
    return fx.encode_records(u, v, xi, conf, flags)


def align(value, step):
    return (value + step - 1) // step * step


def simple_layout(seq, region=0x100000, offsets=None, stride_pad=64):
    """Bases and strides of one sequence's planes in its own region, frame t-2 last."""
    offsets = offsets or {}
    bpp = 2 if seq.depth == 12 else 1
    frame_stride = seq.width * bpp + stride_pad + offsets.get("frame_stride", 0)
    mask_stride = (seq.width + 7) // 8 + 16 + offsets.get("mask_stride", 0)
    flow_stride = align(8 * seq.width, 16) + offsets.get("flow_stride", 0)
    frame_bytes = align(frame_stride * seq.height + 64, 0x1000)
    flow_bytes = align(flow_stride * seq.height + 64, 0x1000)
    mask_bytes_total = align(mask_stride * seq.height + 64, 0x1000)
    base = region
    layout = {"frame_stride": frame_stride, "mask_stride": mask_stride, "flow_stride": flow_stride}
    cursor = base
    planes = [("prev", frame_bytes), ("cur", frame_bytes), ("next", frame_bytes), ("mask", mask_bytes_total),
              ("prior", flow_bytes), ("out", flow_bytes), ("stats", 0x1000), ("out2", flow_bytes), ("stats2", 0x1000)]
    if seq.early is not None:
        planes.append(("early", frame_bytes))
    for name, size in planes:
        layout[name] = cursor + offsets.get(name, 0)
        cursor += size + 0x1000
    layout["end"] = cursor
    return layout


def place_sequence(memory, seq, layout, tag=1, junk=False, seed=0, prior=None, mask=False):
    rng = np.random.default_rng(seed + 101)
    for name, frame in zip(("prev", "cur", "next"), seq.frames):
        memory.write_rows(layout[name], layout["frame_stride"], luma_bytes(seq, frame, rng, junk))
    if seq.early is not None:
        memory.write_rows(layout["early"], layout["frame_stride"], luma_bytes(seq, seq.early, rng, junk))
    memory.write_rows(layout["mask"], layout["mask_stride"], mask_bytes(seq))
    if prior is not None:
        memory.write_rows(layout["prior"], layout["flow_stride"], prior.reshape(seq.height, -1))
    return fx.Job(prev=layout["prev"], cur=layout["cur"], next=layout["next"], prior=layout["prior"],
                  mask=layout["mask"], out=layout["out"], stats=layout["stats"], tag=tag,
                  prior_en=int(prior is not None), mask_en=int(mask), stats_en=1)


def apply_param_overrides(params, overrides):
    values = dataclasses.asdict(params)
    for key, value in overrides.items():
        values[key] = tuple(value) if key == "passes" else value
    return fx.Params(**values)


# Expected outcomes

# Tile keys given at the job level apply to every tile, and an entry under tiles ("tx,ty") replaces
# them for that tile. guard is the level and pass of the first firing, or null for none, and
# flag_records the least number of core records that carry each flag. on_threshold names one or
# more tests (stop, guard or reject) with the level and pass whose value equals the threshold times n_l.
EXPECT_KEYS = {"legal", "rejected_tiles", "diverged_tiles", "pass_limit_tiles", "read_error_readers", "tiles",
               "check_read_error_tiles"}
TILE_EXPECT_KEYS = {"passes", "pass_limit", "prior", "guard", "guard_cause", "flag_records", "on_threshold",
                    "check_outcomes", "flow_bands"}

# Width of the strip inside a tile's core edges in which flow_bands counts records
EDGE_STRIP = 16

# Outcomes of the forward-backward check by their names in an expect entry
CHECK_OUTCOMES = {"consistent": fx.CHECK_CONSISTENT, "occluded": fx.CHECK_OCCLUDED, "unchecked": fx.CHECK_UNCHECKED,
                  "read_error": fx.CHECK_READ_ERR}


def guard_point(info, params):
    """Level and pass after which the guard first fires, and what fired it."""
    if not params.guard:
        return None, None
    for level in sorted(info["levels"], reverse=True):
        level_info = info["levels"][level]
        for number, (_, sum3, sum7, saturated) in enumerate(level_info["passes"], 1):
            causes = []
            if sum7 > sum3 and sum7 > params.div_thresh * level_info["count"]:
                causes.append("sums")
            if saturated:
                causes.append("saturation")
            if causes:
                return [level, number], " and ".join(causes)
    return None, None


def omegas_after(info, point):
    level, number = point
    for other in sorted(info["levels"], reverse=True):
        runs = info["levels"][other]["passes"]
        if other == level:
            runs = runs[number:]
        elif other > level:
            continue
        for run in runs:
            yield run[0]


def pass_omegas(info, params):
    """Omega code of every pass of a tile by level: the set's omega, and 1 once the guard has fired."""
    omegas = {}
    fired = False
    for level in sorted(info["levels"], reverse=True):
        level_info = info["levels"][level]
        omegas[level] = []
        for _, sum3, sum7, saturated in level_info["passes"]:
            omegas[level].append(0 if fired else params.omega)
            if params.guard and ((sum7 > sum3 and sum7 > params.div_thresh * level_info["count"]) or saturated):
                fired = True
    return omegas


def threshold_outcome(info, params, spec):
    """Problems with a tile whose stop, guard or reject value must equal its threshold times n_l."""
    test = spec["test"]
    level = spec.get("level", params.levels - 1)
    level_info = info["levels"].get(level)
    if level_info is None:
        return ["has no L%d" % level]
    count = level_info["count"]
    if test == "reject":
        if "prior_residual" not in level_info:
            return ["has no prior measurement at L%d" % level]
        value, threshold, what = level_info["prior_residual"], params.reject_thresh, "prior residual"
    else:
        number = spec.get("pass", 1)
        if number > len(level_info["passes"]):
            return ["runs no L%d pass %d" % (level, number)]
        _, sum3, sum7, saturated = level_info["passes"][number - 1]
        value = sum7
        threshold = params.stop_thresh if test == "stop" else params.div_thresh
        what = "L%d pass %d sum7" % (level, number)

        # Only the sums may decide the guard, so the pass must not saturate and sum7 must exceed sum3
        if test == "guard" and (saturated or sum7 <= sum3):
            return ["has %s %d after sum3 %d%s, so the sums cannot fire the guard on the threshold"
                    % (what, sum7, sum3, " and saturates" if saturated else "")]
    if threshold == 0 or value != threshold * count:
        return ["has %s %d, not on the %s threshold %d times n_l %d" % (what, value, test, threshold, count)]
    print("    on the %s threshold: %s %d equals %d times n_l %d" % (test, what, value, threshold, count), flush=True)
    return []


def guard_text(point):
    return "in no pass" if point is None else "after L%d pass %d" % tuple(point)


# Scenario writer

def hex_line(data):
    return bytes(reversed(bytes(data))).hex()


class Scenario:
    def __init__(self, name, folder, seed, axi):
        self.name = name
        self.folder = folder
        self.seed = seed
        self.axi = axi
        self.head = []
        self.lines = []
        self.memory = fx.Memory()
        self.initial = None
        self.files = 0
        self.params = {}
        self.contexts = []
        self.context_checks = False
        self.pending = []
        self.busy_sets = {}
        self.done_count = 0
        self.errlog = []
        self.lost = 0
        self.irq = 0
        self.last_status = None
        self.cycle_budget = 0
        self.pass_lines = []
        self.pass_check = True
        self.measure_jobs = {}
        self.check_tags = []
        self.reset_state()

    def reset_state(self):
        self.params = {number: fx.Params() for number in range(PARAM_SETS)}
        self.contexts = fx.reset_contexts()
        self.pending = []
        self.done_count = 0
        self.errlog = []
        self.lost = 0
        self.irq = 0

    # Emit raw commands
    def emit(self, text):
        self.lines.append(text)

    def comment(self, text):
        self.lines.append("# " + text)

    def write(self, addr, data, resp=RESP_OKAY, strobe=0xF):
        if strobe != 0xF:
            self.emit("W %03x %08x %d %x" % (addr, data & 0xFFFFFFFF, resp, strobe))
        elif resp:
            self.emit("W %03x %08x %d" % (addr, data & 0xFFFFFFFF, resp))
        else:
            self.emit("W %03x %08x" % (addr, data & 0xFFFFFFFF))

    def read(self, addr, expected, mask=0xFFFFFFFF):
        self.emit("R %03x %08x %08x" % (addr, expected & mask, mask))

    def new_file(self, stem):
        self.files += 1
        return "%s_%d.txt" % (stem, self.files)

    def fail_words(self, job, addrs, resp=RESP_SLVERR, only=None, params=None):
        """Fail 16-byte words in every read the job makes of them, so the lost bytes do not depend on the split.

        The memory answers each word with the response for as many reads as the job makes of it, one for
        every padded row that reads the word's frame row and one for every tile whose check window holds it,
        and the job queued next reads it cleanly. With only, the word fails in the loader reads of that tile
        alone. The memory then lets the reads of the tiles before it in raster order pass, because the loader
        takes tiles in that order, and the tiles after it read the word cleanly.
        """
        params = params or self.params[job.param_set]
        earlier = [entry["job"].tag for entry in self.pending
                   if any(fx.bursts_at_beat(entry["params"], entry["job"], addr >> 4)
                          or entry["job"].fb_en and fx.check_beat_tiles(entry["params"], entry["job"], addr)
                          for addr in addrs)]
        if earlier:
            raise ValueError("case %s: jobs %s still to run read the failed words, so they would take their failed "
                             "reads" % (self.name, ", ".join("%x" % tag for tag in earlier)))
        only = tuple(only) if only is not None else None
        name = self.new_file("rderr_%04x" % job.tag)
        lines = []
        extra = {"read_error_beats": set(), "read_error_tiles": set(), "read_error_readers": [],
                 "check_error_beats": []}
        for addr in sorted({addr & ~0xF for addr in addrs}):
            loader = fx.bursts_at_beat(params, job, addr >> 4)
            checks = fx.check_beat_tiles(params, job, addr) if job.fb_en else []
            if not loader and not checks:
                raise ValueError("case %s: job %x never reads the word at %010x" % (self.name, job.tag, addr))
            for tile, _, _, _, _ in loader:
                if tile not in extra["read_error_readers"]:
                    extra["read_error_readers"].append(tile)
            if only is None:
                lines.append("RDERR_WORD %010x %d %d" % (addr, resp, len(loader) + len(checks)))
                if loader:
                    extra["read_error_beats"].add(addr >> 4)
                    extra["read_error_tiles"] |= {burst[0] for burst in loader}
                extra["check_error_beats"] += [(tile, addr) for tile in checks]
                self.comment("RDERR_WORD %010x: %d loader read(s) by tiles %s, check streams of tiles %s"
                             % (addr, len(loader), tile_names(burst[0] for burst in loader), tile_names(checks)))
                continue

            # Fail the reads of one tile, which must be ordered against every other read of the word
            if checks:
                raise ValueError("case %s: the check streams of tiles %s read the word at %010x in an order of "
                                 "their own, so it cannot fail in tile %d,%d alone"
                                 % ((self.name, tile_names(checks), addr) + only))
            own = [burst for burst in loader if burst[0] == only]
            if not own:
                raise ValueError("case %s: tile %d,%d does not read the word at %010x"
                                 % ((self.name,) + only + (addr,)))
            skip = [burst[0] for burst in loader].index(only)
            lines.append("RDERR_WORD %010x %d %d %d" % (addr, resp, len(own), skip))
            extra["read_error_beats"].add(addr >> 4)
            extra["read_error_tiles"].add(only)
            self.comment("RDERR_WORD %010x: %d loader read(s) by tiles %s, failing in the %d of tile %d,%d only"
                         % ((addr, len(loader), tile_names(burst[0] for burst in loader), len(own)) + only))
        with open(os.path.join(self.folder, name), "w") as handle:
            handle.write("\n".join(lines) + "\n")
        self.emit("MEM %s" % name)
        return extra

    # Track the error log and interrupts
    def log(self, code, tx, ty, tag):
        if len(self.errlog) == 16:
            self.lost += 1
            self.irq |= IRQ_OVERFLOW
        else:
            self.errlog.append((code, tx, ty, tag))
        self.irq |= IRQ_LOGGED

    def set_in_use(self, param_set):
        return any(job["set"] == param_set for job in self.pending)

    # Parameter sets and jobs
    def program_params(self, param_set, params, expect_refused=None):
        refused = self.set_in_use(param_set) if expect_refused is None else expect_refused
        held = self.params[param_set].to_regs()
        for off, value in params.to_regs().items():
            if off in CHECK_PARAM_OFFSETS and value == held[off]:
                continue
            self.write_param(param_set, off, value, refused)
        if not refused:
            self.params[param_set] = params

    def write_param(self, param_set, off, value, refused):
        self.write(PARAM_BASE[param_set] + off, value, RESP_SLVERR if refused else RESP_OKAY)
        if refused:
            self.log(fx.LOG_SET_IN_USE, param_set, 0, 0)

    def stage(self, job):
        for off, value in job.to_regs().items():
            self.write(off, value)

    def push(self, job, extra=None, strobe=0xF, timed=False):
        """Push a staged job; the queue state decides the outcome."""
        queued = [j for j in self.pending if not j.get("started")]
        if len(queued) >= 16:
            self.write(REG_JOB_PUSH, 1, RESP_SLVERR, strobe)
            self.log(fx.LOG_QUEUE_FULL, 0, 0, job.tag)
            return None
        if any(j["job"].tag == job.tag for j in self.pending):
            self.write(REG_JOB_PUSH, 1, RESP_SLVERR, strobe)
            self.log(fx.LOG_DUP_TAG, 0, 0, job.tag)
            return None
        if timed:
            # Time the push of a job to the idle block up to its completion interrupt
            self.emit("IRQ_AFTER_PUSH 1000")
        else:
            self.write(REG_JOB_PUSH, 1, RESP_OKAY, strobe)
        if job.fb_en and job.tag not in self.check_tags:
            self.check_tags.append(job.tag)
        entry = {"job": dataclasses.replace(job), "set": job.param_set,
                 "params": self.params[job.param_set], "started": False}
        entry.update(extra or {})
        self.pending.append(entry)
        if len(self.pending) == 1:
            self.start(entry)
        return entry

    def start(self, entry):
        """Resolve the prior of the job that leaves the queue, and log a context miss."""
        entry["started"] = True
        effective, _, entries = fx.start_job(entry["job"], entry["params"], self.contexts)
        entry["effective"] = effective
        for code, tx, ty, tag in entries:
            if code == fx.LOG_CONTEXT_MISS:
                self.log(code, tx, ty, tag)

    def freeze_memory(self):
        if self.initial is None:
            self.initial = self.memory.copy()

    # Complete jobs in queue order
    def complete_next(self, checks=True, invalidate=0, start_next=True):
        """Complete the running job; invalidate names the contexts cleared in its completion cycle."""
        self.freeze_memory()
        entry = self.pending.pop(0)
        entry = self.finish(entry, checks, invalidate)
        if self.pending and start_next:
            self.start(self.pending[0])
        return entry

    def finish(self, entry, checks, invalidate):
        job = entry.get("effective", entry["job"])
        params = entry["params"]
        if entry.get("aborted"):
            if entry.get("expect"):
                raise ValueError("case %s tag %x: the job is aborted, so the model cannot check its expect entry"
                                 % (self.name, job.tag))
            self.pass_check = False
            status = fx.STATUS_ABORTED | entry.get("extra_status", 0)
            if job.miss:
                status |= fx.STATUS_NO_PRIOR

            # Read errors of tiles whose reads completed before the abort are logged and reported
            if entry.get("errors_before_abort"):
                for tx, ty in sorted(entry.get("read_error_tiles") or (), key=lambda tile: (tile[1], tile[0])):
                    status |= fx.STATUS_READ_ERR
                    self.log(fx.LOG_READ_ERR, tx, ty, job.tag)
            self.irq |= IRQ_DONE | IRQ_ABORTED
            if status & (fx.STATUS_READ_ERR | fx.STATUS_WRITE_ERR | fx.STATUS_WTIMEOUT | fx.STATUS_ILLEGAL):
                self.irq |= IRQ_ERROR
            self.done_count += 1
            self.last_status = (job.tag, status, entry.get("status_mask", 0xFFFFFFFE))
            for code, tx, ty in entry.get("extra_log", []):
                self.log(code, tx, ty, job.tag)
            self.update_context(job, params, status, invalidate)
            if entry.get("written_tiles") is not None and checks:
                self.check_aborted(entry)
            return entry
        start = time.time()
        result = fx.run_job(self.memory, job, params, entry.get("read_error_beats", ()),
                            read_error_tiles=entry.get("read_error_tiles"),
                            check_error_beats=entry.get("check_error_beats", ()))
        print("    model %s tag %x: %dx%d, %d level(s), %.1f s" % (self.name, job.tag, params.width,
              params.height, params.levels, time.time() - start), flush=True)
        entry["result"] = result
        # Bit 0 is set on every completion, an illegal job's included
        status = result.status | entry.get("extra_status", 0) | fx.STATUS_DONE
        for code, tx, ty, tag in result.errlog:
            # The miss was logged when the job started
            if code != fx.LOG_CONTEXT_MISS:
                self.log(code, tx, ty, tag)
        for code, tx, ty in entry.get("extra_log", []):
            self.log(code, tx, ty, job.tag)
        self.done_count += 1
        self.irq |= IRQ_DONE
        if status & (fx.STATUS_READ_ERR | fx.STATUS_WRITE_ERR | fx.STATUS_WTIMEOUT | fx.STATUS_ILLEGAL):
            self.irq |= IRQ_ERROR
        if status & fx.STATUS_WTIMEOUT:
            self.irq |= IRQ_WTIMEOUT
        self.last_status = (job.tag, status, 0xFFFFFFFF)
        self.update_context(job, params, status, invalidate)
        self.check_expectation(entry)
        if result.legal:
            self.note_passes(entry)
            if entry.get("truth"):
                self.save_truth(entry)
            fx.write_outputs(self.memory, job, params, result)
            if checks:
                self.check_job(entry)
            if entry.get("dump"):
                self.dump_job(entry)
        return entry

    def update_context(self, job, params, status, invalidate=0):
        if invalidate:
            self.contexts = fx.context_cycle(self.contexts, (job, params, status), invalidate)
        else:
            self.contexts = fx.update_context(self.contexts, job, params, status)

    def invalidate(self, mask):
        self.write(REG_CTX_INVALIDATE, mask)
        self.contexts = fx.invalidate_contexts(self.contexts, mask)
        self.context_checks = True

    def check_contexts(self):
        for camera in range(CAMERAS):
            regs = self.contexts[camera].to_regs()
            for off in CONTEXT_OFFSETS:
                self.read(CONTEXT_BASE[camera] + off, regs[off])

    def note_passes(self, entry):
        """Expected tile, level, kind, warp and omega of every pass, tile by tile."""
        job = entry["job"]
        params = entry["params"]
        result = entry["result"]
        coarsest = params.levels - 1

        # Leave the omega of a read-error tile open when the guard is on, because the beats its failed
        # burst zeroes depend on the burst split, and with them the sums that fire the guard
        open_tiles = {tuple(tile) for tile in entry.get("conf_only_tiles", [])} if params.guard else set()

        for key in sorted(result.tiles, key=lambda tile: (tile[1], tile[0])):
            info = result.tiles[key]
            omegas = pass_omegas(info, params)
            head = "%x %d %d" % (job.tag, key[0], key[1])
            for level in range(coarsest, -1, -1):
                level_info = info["levels"][level]
                if [run[0] for run in level_info["passes"]] != omegas[level]:
                    raise ValueError("case %s tag %x tile %d,%d: the model ran L%d at omega codes %s, the guard rule "
                                     "gives %s" % (self.name, job.tag, key[0], key[1], level,
                                                   [run[0] for run in level_info["passes"]], omegas[level]))

                # A measurement pass has no omega of its own
                if "prior_residual" in level_info:
                    self.pass_lines.append("%s %d %d 0 -" % (head, level, PASS_MEASURE))
                for index, omega in enumerate(omegas[level]):
                    kind = PASS_STORED if index > 0 and level > 0 else PASS_FUSED
                    warp = int(kind == PASS_FUSED and level < coarsest)
                    self.pass_lines.append("%s %d %d %d %s" % (head, level, kind, warp,
                                                               "-" if key in open_tiles else omega))

    def check_expectation(self, entry):
        """Stop when the model does not reach the outcome the case was written for."""
        expect = entry.get("expect")
        if not expect:
            return
        job = entry["job"]
        result = entry["result"]
        problems = ["the case expects %s, which the generator cannot check" % key
                    for key in sorted(set(expect) - EXPECT_KEYS - TILE_EXPECT_KEYS)]

        # Compare the legality of the job
        legal = expect.get("legal", True)
        if result.legal != legal:
            problems.append("the model finds the job %s" % ("legal" if result.legal else "illegal"))
        if result.legal:
            problems += self.tile_outcomes(entry, expect)

        if problems:
            raise ValueError("case %s tag %x: %s" % (self.name, job.tag, "; ".join(problems)))
        print("    model %s tag %x: outcome as the case expects" % (self.name, job.tag), flush=True)

    def tile_outcomes(self, entry, expect):
        job = entry["job"]
        params = entry["params"]
        coarsest = params.levels - 1
        tiles = entry["result"].tiles
        problems = []

        # Compare the prior measurement and its outcome
        if "rejected_tiles" in expect:
            residuals = ["%d,%d %s" % (tx, ty, info["levels"][coarsest].get("prior_residual", "unmeasured"))
                         for (tx, ty), info in sorted(tiles.items())]
            print("    model %s tag %x: prior residual per tile %s" % (self.name, job.tag, ", ".join(residuals)),
                  flush=True)
            measured = sum(1 for info in tiles.values() if "prior_residual" in info["levels"][coarsest])
            if measured != len(tiles):
                problems.append("the prior is measured in %d of %d tiles" % (measured, len(tiles)))

        # Count the tiles of each tile flag
        for key, flag, text in (("rejected_tiles", fx.FLAG_PRIOR_REJ, "the prior is rejected"),
                                ("diverged_tiles", fx.FLAG_DIVERGED, "the guard fires"),
                                ("pass_limit_tiles", fx.FLAG_PASS_LIMIT, "PASS_LIMIT is set")):
            if key in expect:
                seen = sum(1 for info in tiles.values() if info["tile_flags"] & flag)
                if seen != expect[key]:
                    problems.append("%s in %d tile(s), the case expects %d" % (text, seen, expect[key]))

        # Compare the tiles whose check stream read a failed beat
        if "check_read_error_tiles" in expect:
            seen = ["%d,%d" % tile for tile, info in sorted(tiles.items(), key=lambda item: (item[0][1], item[0][0]))
                    if info.get("check_read_error")]
            if seen != expect["check_read_error_tiles"]:
                problems.append("the check stream fails in tiles %s, the case expects %s"
                                % (seen, expect["check_read_error_tiles"]))

        # Compare the readers of the failed read burst
        if "read_error_readers" in expect:
            readers = ["%d,%d" % tile for tile in entry.get("read_error_readers", [])]
            if readers != expect["read_error_readers"]:
                problems.append("the failed burst's address is read by tiles %s, the case expects %s"
                                % (readers, expect["read_error_readers"]))

        # Compare every tile with the job's expectation and its own
        named = expect.get("tiles", {})
        missing = sorted(set(named) - {"%d,%d" % tile for tile in tiles})
        if missing:
            problems.append("the job has no tile %s" % ", ".join(missing))
        for (tx, ty), info in sorted(tiles.items()):
            wanted = {key: expect[key] for key in TILE_EXPECT_KEYS if key in expect}
            wanted.update(named.get("%d,%d" % (tx, ty), {}))
            problems += ["tile %d,%d %s" % (tx, ty, text)
                         for text in self.tile_outcome(info, wanted, entry, tx, ty)]
        return problems

    def tile_outcome(self, info, wanted, entry, tx, ty):
        params = entry["params"]
        levels = info["levels"]
        coarsest = params.levels - 1
        problems = ["expects %s, which the generator cannot check" % key
                    for key in sorted(set(wanted) - TILE_EXPECT_KEYS)]

        # Compare the passes of every level
        for level, count in sorted(wanted.get("passes", {}).items()):
            if int(level) not in levels:
                problems.append("has no L%s" % level)
                continue
            seen = len(levels[int(level)]["passes"])
            if seen != count:
                problems.append("runs %d L%s pass(es), the case expects %d" % (seen, level, count))

        if "pass_limit" in wanted and bool(info["tile_flags"] & fx.FLAG_PASS_LIMIT) != wanted["pass_limit"]:
            problems.append("has PASS_LIMIT %s, the case expects %s"
                            % ("set" if info["tile_flags"] & fx.FLAG_PASS_LIMIT else "clear",
                               "set" if wanted["pass_limit"] else "clear"))

        # Compare the prior outcome
        if "prior" in wanted:
            if "prior_residual" not in levels[coarsest]:
                outcome = "unmeasured"
            elif info["tile_flags"] & fx.FLAG_PRIOR_REJ:
                outcome = "rejected"
            else:
                outcome = "kept"
            if outcome != wanted["prior"]:
                problems.append("has its prior %s, the case expects it %s" % (outcome, wanted["prior"]))

        # Find where the guard first fires
        if "guard" in wanted or "guard_cause" in wanted:
            point, cause = guard_point(info, params)
            if (point is not None) != bool(info["tile_flags"] & fx.FLAG_DIVERGED):
                problems.append("has DIVERGED %s, but its update sums say otherwise"
                                % ("set" if info["tile_flags"] & fx.FLAG_DIVERGED else "clear"))
            if point is not None and any(omega != 0 for omega in omegas_after(info, point)):
                problems.append("runs a pass after the guard fired at an omega other than 1")
            expected_point = wanted.get("guard", point)
            if point != expected_point:
                problems.append("fires the guard %s, the case expects %s"
                                % (guard_text(point), guard_text(expected_point)))
            if "guard_cause" in wanted and cause != wanted["guard_cause"]:
                problems.append("fires the guard by %s, the case expects %s"
                                % (cause or "nothing", wanted["guard_cause"]))

        on_threshold = wanted.get("on_threshold", [])
        for spec in on_threshold if isinstance(on_threshold, list) else [on_threshold]:
            problems += threshold_outcome(info, params, spec)

        # Count the check's outcomes in the tile's core
        y0, x0 = fx.CORE_H * ty, fx.CORE_W * tx
        outcomes = entry["result"].fields["check"][y0:y0 + fx.CORE_H, x0:x0 + fx.CORE_W]
        for name, least in sorted(wanted.get("check_outcomes", {}).items()):
            if name not in CHECK_OUTCOMES:
                problems.append("expects the check outcome %s, which the model has not" % name)
                continue
            seen = int((outcomes == CHECK_OUTCOMES[name]).sum())
            if seen < least:
                problems.append("has %d %s record(s), the case expects at least %d" % (seen, name, least))
        # Count records near the core edges whose flow component lies in a band, by outcome
        for field, low, high, names, least in wanted.get("flow_bands", []):
            values = entry["result"].fields[field][y0:y0 + fx.CORE_H, x0:x0 + fx.CORE_W]
            rows, cols = np.mgrid[0:values.shape[0], 0:values.shape[1]]
            near = np.minimum(np.minimum(rows, values.shape[0] - 1 - rows),
                              np.minimum(cols, values.shape[1] - 1 - cols)) < EDGE_STRIP
            codes = [CHECK_OUTCOMES[name] for name in names]
            seen = int((near & (values >= low) & (values <= high) & np.isin(outcomes, codes)).sum())
            print("    model %s tag %x tile %d,%d: %d record(s) near the core edges with %s from %d to %d, %s"
                  % (self.name, entry["job"].tag, tx, ty, seen, field, low, high, " or ".join(names)), flush=True)
            if seen < least:
                problems.append("has %d record(s) near its core edges with %s from %d to %d and outcome %s, the case "
                                "expects at least %d" % (seen, field, low, high, " or ".join(names), least))
        if wanted.get("check_outcomes"):
            print("    model %s tag %x tile %d,%d: check outcomes %s" % (
                self.name, entry["job"].tag, tx, ty, ", ".join("%s %d" % (name, int((outcomes == code).sum()))
                                                               for name, code in CHECK_OUTCOMES.items())), flush=True)

        # Count flagged records in the tile's core
        core = entry["result"].fields["flags"][y0:y0 + fx.CORE_H, x0:x0 + fx.CORE_W]
        for name, least in sorted(wanted.get("flag_records", {}).items()):
            seen = int(((core & getattr(fx, "FLAG_" + name)) != 0).sum())
            if seen < least:
                problems.append("has %d record(s) flagged %s, the case expects at least %d" % (seen, name, least))
        return problems

    def save_truth(self, entry):
        """Known motion and the float64 model's flow of a synthetic sequence."""
        job = entry["job"]
        seq = entry["sequence"]
        start = time.time()
        u, v, _ = fl.run_job(self.memory, job, entry["params"])
        fields = entry["result"].fields
        inner = (slice(8, -8), slice(8, -8))
        epe = np.hypot(fields["u"] / 32.0 - seq.flow_u, fields["v"] / 32.0 - seq.flow_v)[inner].mean()
        to_float = np.hypot(fields["u"] / 32.0 - u, fields["v"] / 32.0 - v)[inner].mean()
        print("    float model %s tag %x: %.1f s; fixed-point model endpoint error %.4f px, %.4f px from float"
              % (self.name, job.tag, time.time() - start, epe, to_float), flush=True)
        name = "truth_%04x.npz" % job.tag
        np.savez_compressed(os.path.join(self.folder, name), flow_u=seq.flow_u, flow_v=seq.flow_v,
                            float_u=u, float_v=v)
        self.measure_jobs.setdefault(job.tag, {})["truth"] = name

    def dump_job(self, entry):
        job = entry["job"]
        params = entry["params"]
        result = entry["result"]
        name = "dump_%04x.txt" % job.tag
        model = "model_%04x.npz" % job.tag
        np.savez_compressed(os.path.join(self.folder, model), records=result.records)
        self.emit("DUMP %s %010x %d %d %x" % (name, job.out, params.height, 8 * params.width, params.flow_stride))
        self.measure_jobs.setdefault(job.tag, {}).update({
            "dump": name, "model": model, "width": params.width, "height": params.height, "out": job.out,
            "flow_stride": params.flow_stride, "levels": params.levels,
            "read_error_tiles": sorted(list(t) for t in entry.get("read_error_tiles") or []),
            "depth": 12 if params.depth else 8, "frame_stride": params.frame_stride,
            "mask_stride": params.mask_stride, "prev": job.prev, "cur": job.cur, "next": job.next,
            "mask": job.mask, "prior": job.prior, "stats": job.stats, "mask_en": job.mask_en,
            "prior_en": job.prior_en, "stats_en": job.stats_en, "fb_en": job.fb_en})

    def complete_all(self):
        while self.pending:
            self.complete_next()

    def check_job(self, entry):
        job = entry["job"]
        params = entry["params"]
        result = entry["result"]
        name = self.new_file("check_%04x" % job.tag)
        lines = []
        H, W = params.height, params.width
        records = result.records
        strobe_full = np.full((H, W), 0xFF, dtype=np.int64)

        # Restrict uncertain records to their conf byte
        for (tx, ty) in entry.get("conf_only_tiles", []):
            y0, x0 = fx.CORE_H * ty, fx.CORE_W * tx
            strobe_full[y0:y0 + fx.CORE_H, x0:x0 + fx.CORE_W] = 0x40
        for y in entry.get("skip_rows", []):
            strobe_full[y, :] = 0
        for y, x_lo, x_hi in entry.get("skip_spans", []):
            strobe_full[y, x_lo:x_hi] = 0
        pairs = (W + 1) // 2
        for y in (range(H) if entry.get("check_records", True) else ()):
            row_base = job.out + y * params.flow_stride
            row = records[y].reshape(-1)
            strobes = strobe_full[y]
            for k in range(pairs):
                x = 2 * k
                lo = strobes[x]
                hi = strobes[x + 1] if x + 1 < W else 0
                strobe = int(lo) | (int(hi) << 8)
                if strobe == 0:
                    continue
                data = bytearray(16)
                count = 16 if x + 1 < W else 8
                data[:count] = row[8 * x:8 * x + count].tobytes()
                lines.append("%010x %s %04x" % (row_base + 8 * x, hex_line(data), strobe))
        if result.stats is not None and not entry.get("stats_unwritten"):
            raw = np.array(result.stats, dtype="<u4").view(np.uint8)
            for k in range(8):
                strobe = 0xFFFF
                if entry.get("stats_hist_unknown") and k < 4:
                    strobe = 0
                if strobe:
                    lines.append("%010x %s %04x" % (job.stats + 16 * k, hex_line(raw[16 * k:16 * k + 16]), strobe))
        with open(os.path.join(self.folder, name), "w") as handle:
            handle.write("\n".join(lines) + "\n")
        self.emit("CHECK %s" % name)

        # Leave out the bands around an output region that a later job writes on purpose
        if entry.get("guard", True):
            span_end = job.out + H * params.flow_stride
            self.emit("NOWRITE %010x %010x" % (job.out - 0x100, job.out))
            self.emit("NOWRITE %010x %010x" % (span_end, span_end + 0x400))
        tiles = result.tiles
        summary = {}
        for info in tiles.values():
            summary[info["tile_flags"]] = summary.get(info["tile_flags"], 0) + 1
        self.comment("job %x: %d records, tile flags %s" % (job.tag, int(result.written.sum()),
                     ", ".join("%02x x%d" % kv for kv in sorted(summary.items()))))
        for (tx, ty), info in sorted(tiles.items()):
            runs = ["L%d %d" % (level, len(info["levels"][level]["passes"])) for level in sorted(info["levels"], reverse=True)]
            omegas = ["L%d %s" % (level, " ".join(str(run[0]) for run in info["levels"][level]["passes"]))
                      for level in sorted(info["levels"], reverse=True)]
            self.comment("tile %d,%d flags %02x, passes %s, omega codes %s" % (tx, ty, info["tile_flags"], ", ".join(runs),
                         ", ".join(omegas)))

    def check_aborted(self, entry):
        """Compare the tiles an aborted job wrote with the model and require every other tile unwritten."""
        job = entry.get("effective", entry["job"])
        params = entry["params"]
        start = time.time()
        result = fx.run_job(self.memory, job, params)
        print("    model %s tag %x: aborted job, %.1f s" % (self.name, job.tag, time.time() - start), flush=True)
        H, W = params.height, params.width
        stride = params.flow_stride
        written = {tuple(tile) for tile in entry["written_tiles"]}
        cols, rows = fx.tile_counts(W, H)
        lines = []
        spans = []
        for ty in range(rows):
            for tx in range(cols):
                y0, x0 = fx.CORE_H * ty, fx.CORE_W * tx
                y1, x1 = min(H, y0 + fx.CORE_H), min(W, x0 + fx.CORE_W)
                for y in range(y0, y1):
                    row = job.out + y * stride
                    if (tx, ty) not in written:
                        spans.append((row + 8 * x0, row + 8 * x1))
                        continue
                    data = result.records[y, x0:x1].reshape(-1).tobytes()
                    for x in range(x0, x1, 2):
                        count = 16 if x + 1 < x1 else 8
                        beat = bytearray(16)
                        beat[:count] = data[8 * (x - x0):8 * (x - x0) + count]
                        lines.append("%010x %s %04x" % (row + 8 * x, hex_line(beat), 0xFFFF if count == 16 else 0x00FF))
        name = self.new_file("check_%04x" % job.tag)
        with open(os.path.join(self.folder, name), "w") as handle:
            handle.write("\n".join(lines) + "\n")
        self.emit("CHECK %s" % name)

        # Merge the unwritten rows into as few ranges as possible
        merged = []
        for low, high in sorted(spans):
            if merged and merged[-1][1] == low:
                merged[-1][1] = high
            else:
                merged.append([low, high])
        merged.insert(0, [job.out - 0x100, job.out])
        merged.append([job.out + H * stride, job.out + H * stride + 0x400])
        if job.stats_en:
            merged.append([job.stats, job.stats + 128])
        for low, high in merged:
            self.emit("NOWRITE %010x %010x" % (low, high))
        self.comment("job %x aborted: tiles %s written and compared, %d unwritten ranges" % (
            job.tag, sorted(written), len(merged)))

    # Register checks after completion
    def check_registers(self, pop=True, count_mask=0xFFFFFFFF):
        if self.last_status is not None:
            tag, status, mask = self.last_status
            self.read(REG_LAST_STATUS, (tag << 16) | status, mask)
        self.read(REG_DONE_COUNT, self.done_count)
        if count_mask:
            self.read(REG_ERRLOG_COUNT, len(self.errlog) | (self.lost << 16), count_mask)
        self.read(REG_IRQ_STATUS, self.irq, 0x7F)
        self.write(REG_IRQ_STATUS, 0x7F)
        self.irq = 0
        if pop:
            self.pop_log()
        if self.context_checks:
            self.check_contexts()

    def read_log_head(self, code, tx, ty, tag):
        # A tile of None is not known in advance, so only the code and tag are compared
        if tx is None:
            self.read(REG_ERRLOG_HEAD, code | (tag << 16), 0xFFFF000F)
        else:
            self.read(REG_ERRLOG_HEAD, code | (tx << 4) | (ty << 9) | (tag << 16))

    def pop_log(self):
        for code, tx, ty, tag in self.errlog:
            self.read_log_head(code, tx, ty, tag)
            self.write(REG_ERRLOG_POP, 0)
        self.errlog = []
        self.read(REG_ERRLOG_HEAD, 0)
        self.read(REG_ERRLOG_COUNT, self.lost << 16)

    def wait_idle(self, cycles=None):
        self.emit("WAIT_IDLE %d" % (cycles or self.cycle_budget or 4000000))

    def write_files(self, measure=None):
        self.freeze_memory()
        if self.pass_check and self.pass_lines:
            with open(os.path.join(self.folder, "passes.txt"), "w") as handle:
                handle.write("\n".join(self.pass_lines) + "\n")
        if self.check_tags:
            with open(os.path.join(self.folder, CHECK_JOBS), "w") as handle:
                handle.write("".join("%x\n" % tag for tag in self.check_tags))
        if measure:
            with open(os.path.join(self.folder, "measure.json"), "w") as handle:
                json.dump({"case": self.name, "jobs": {str(tag): info for tag, info in self.measure_jobs.items()},
                           "items": measure}, handle, indent=1)
        with open(os.path.join(self.folder, "memory.txt"), "w") as handle:
            for addr, data in self.initial.lines():
                handle.write("%010x %s\n" % (addr, hex_line(data)))
        with open(os.path.join(self.folder, "scenario.txt"), "w") as handle:
            handle.write("# %s\n" % self.name)
            handle.write("SEED %d\n" % self.seed)
            handle.write("AXI %s\n" % " ".join(str(v) for v in self.axi))
            handle.write("MEM memory.txt\n")
            if self.pass_check and self.pass_lines:
                handle.write("PASSES passes.txt\n")
            handle.write("\n".join(self.lines) + "\n")
            handle.write("END\n")


# Case building blocks

def merge_errors(extra, more):
    """Add one injected error's outcome to those of a job's other errors."""
    for key, value in more.items():
        if key == "extra_status":
            extra[key] = extra.get(key, 0) | value
        elif isinstance(value, set):
            extra[key] = extra.get(key, set()) | value
        elif isinstance(value, list):
            extra[key] = extra.get(key, []) + value
        else:
            extra[key] = value


def tile_names(tiles):
    return " ".join("%d,%d" % tile for tile in sorted(set(tiles))) or "none"


def job_cycles(params):
    cols, rows = fx.tile_counts(params.width, params.height)
    per_tile = 40000
    for level in range(params.levels):
        per_tile += params.passes[level] * 30000 // (4 ** level)
    return cols * rows * per_tile


class Builder:
    """Places sequences and runs the case's steps on a Scenario."""

    def __init__(self, case, folder):
        self.case = case
        self.folder = folder
        self.sc = Scenario(case["name"], folder, case.get("seed", 1), case.get("axi", [16, 16, 70, 70, 70, 70, 70]))
        self.sequences = {}
        self.layouts = {}
        self.next_region = 0x0100000
        self.rng = np.random.default_rng(case.get("seed", 1))

    def region(self, name):
        if name in self.layouts:
            return self.layouts[name]
        spec = self.case["sequences"][name]
        seq = make_sequence(spec)
        base = spec.get("region", self.next_region)
        layout = simple_layout(seq, base, spec.get("offsets"), spec.get("stride_pad", 64))
        self.next_region = align(max(self.next_region, layout["end"]), 0x100000)
        prior = None
        if spec.get("prior") == "synthetic":
            prior = synthetic_prior(seq, self.rng)
        elif isinstance(spec.get("prior"), dict) and spec["prior"].get("kind") == "motion":
            # A prior with a seed of its own is the same in every case, so runs of several cases compare
            rng = np.random.default_rng(spec["prior"]["seed"]) if "seed" in spec["prior"] else self.rng
            prior = motion_prior(seq, spec["prior"], rng)
        elif isinstance(spec.get("prior"), dict):
            prior = level_prior(seq, spec["prior"], self.rng)
        place_sequence(self.sc.memory, seq, layout, junk=spec.get("junk_high_bits", False),
                       seed=spec.get("seed", 1), prior=prior)

        # Prefill outputs so a missing record is seen
        if spec.get("prefill", True):
            fill = np.full((seq.height, layout["flow_stride"]), 0xEE, dtype=np.uint8)
            for out, stats in (("out", "stats"), ("out2", "stats2")):
                self.sc.memory.write_rows(layout[out], layout["flow_stride"], fill)
                self.sc.memory.write(layout[stats], np.full(128, 0xEE, dtype=np.uint8))
        self.sequences[name] = seq
        self.layouts[name] = layout
        return layout

    def params_for(self, spec):
        name = spec["seq"]
        seq = self.sequences[name]
        layout = self.layouts[name]
        params = fx.Params(width=seq.width, height=seq.height, depth=1 if seq.depth == 12 else 0,
                           levels=spec.get("levels", 1), frame_stride=layout["frame_stride"],
                           mask_stride=layout["mask_stride"], flow_stride=layout["flow_stride"])
        return apply_param_overrides(params, spec.get("params", {}))

    def job_for(self, spec):
        layout = self.layouts[spec["seq"]]
        buffer = spec.get("buffer", "out")
        prior = spec.get("prior", False)
        prior_base = layout["prior"] if prior in (False, "synthetic") else layout[prior]

        # Take frames t-2, t-1 and t for the first job of a chained pair
        frames = (layout["prev"], layout["cur"], layout["next"])
        if spec.get("frames") == "early":
            frames = (layout["early"], layout["prev"], layout["cur"])
        job = fx.Job(prev=frames[0], cur=frames[1], next=frames[2], prior=prior_base,
                     mask=layout["mask"], out=layout[buffer], stats=layout[buffer.replace("out", "stats")],
                     tag=spec["tag"], param_set=spec.get("set", 0), prior_en=int(bool(prior)),
                     mask_en=int(bool(spec.get("mask", False))), stats_en=int(spec.get("stats", True)),
                     fb_en=int(bool(spec.get("check", False))))
        shifted = {key: getattr(job, key) + value for key, value in spec.get("base_offsets", {}).items()}
        shifted.update({key: value for key, value in spec.get("bases", {}).items()})

        # Name the camera, ask for its context as the prior and let the job update it
        if "camera" in spec:
            shifted["camera"] = spec["camera"]
        if spec.get("source") == "context":
            shifted["ctx_prior"] = 1
        if spec.get("update"):
            shifted["ctx_update"] = 1
        return dataclasses.replace(job, **shifted)

    def run(self):
        case = self.case
        sc = self.sc
        for name in case["sequences"]:
            self.region(name)
        budget = 0
        for step in case["steps"]:
            if step.get("op") == "params":
                budget = max(budget, job_cycles(self.params_for(step)))
        scale = case.get("budget_scale", 3)
        sc.cycle_budget = max(400000, scale * budget * max(1, len([s for s in case["steps"] if s.get("op") == "job"])))
        for step in case["steps"]:
            getattr(self, "op_" + step["op"])(step)
        sc.write_files(case.get("measure"))
        return sc

    # Steps
    def op_comment(self, step):
        self.sc.comment(step["text"])

    def op_raw(self, step):
        for line in step["lines"]:
            self.sc.emit(line)

    def op_params(self, step):
        params = self.params_for(step)
        self.sc.program_params(step.get("set", 0), params, step.get("refused"))

    def op_param_write(self, step):
        off = PARAM_OFFSETS[step["reg"]]
        param_set = step["set"]
        refused = self.sc.set_in_use(param_set) if "refused" not in step else step["refused"]
        self.sc.write_param(param_set, off, step["value"], refused)
        if not refused:
            regs = self.sc.params[param_set].to_regs()
            regs[off] = step["value"]
            self.sc.params[param_set] = fx.Params.from_regs(regs)

    def op_job(self, step):
        job = self.job_for(step)
        self.sc.stage(job)
        extra = {}
        unknown = step.get("error_tile_unknown", False)
        tile = (None, None) if unknown else (0, 0)
        if "rderr" in step:
            specs = step["rderr"] if isinstance(step["rderr"], list) else [step["rderr"]]

            # A failed burst zeroes beats of its own tile only, so the model cannot take both kinds in one job
            if len({bool(spec.get("word")) for spec in specs} | ({True} if step.get("check_rderr") else set())) > 1:
                raise ValueError("case %s: job %x fails both whole bursts and single words" % (self.sc.name, job.tag))

            # Keep a word failed in one tile alone the job's only failed word, because the model zeroes every
            # failed word in each read-error tile
            if any(("only" in spec or "words" in spec) and not spec.get("word") for spec in specs):
                raise ValueError("case %s: job %x gives only or words to a whole burst" % (self.sc.name, job.tag))
            if any("words" in spec and "plane" in spec for spec in specs):
                raise ValueError("case %s: job %x gives words to a plane's single word" % (self.sc.name, job.tag))
            if len(specs) > 1 and any("only" in spec for spec in specs):
                raise ValueError("case %s: job %x fails a word in one tile alone among other failed words"
                                 % (self.sc.name, job.tag))
            for spec in specs:
                merge_errors(extra, self.late_read_error(job, spec) if "plane" in spec else self.read_error(job, spec))
        for spec in step.get("wrerr_cover", []):
            merge_errors(extra, self.write_error_cover(job, spec))
        for spec in step.get("rd_exokay", []):
            merge_errors(extra, self.exokay_read(job, spec))
        for spec in step.get("wr_exokay", []):
            merge_errors(extra, self.exokay_write(job, spec))
        for spec in step.get("rderr_unread", []):
            self.unread_prior_error(job, spec)
        for spec in step.get("check_rderr", []):
            merge_errors(extra, self.check_read_error(job, spec))
        if "wrerr" in step:
            self.sc.emit("WRERR %d %d" % (step["wrerr"], RESP_SLVERR))
            merge_errors(extra, {"extra_status": fx.STATUS_WRITE_ERR, "extra_log": [(fx.LOG_WRITE_ERR,) + tile]})
            if unknown:
                # The failed burst's records stay unwritten; the dump comparison finds its tile
                extra["check_records"] = False
            else:
                extra["skip_rows"] = list(range(0, 1))
        if "wrhold" in step:
            self.sc.emit("WRHOLD %d" % step["wrhold"])
            merge_errors(extra, {"extra_status": fx.STATUS_WTIMEOUT, "extra_log": [(fx.LOG_WTIMEOUT,) + tile]})
        if "wrhold_tile" in step:
            merge_errors(extra, self.hold_tile(job, step["wrhold_tile"]))
        if "written_tiles" in step:
            extra["written_tiles"] = step["written_tiles"]
        if step.get("truth"):
            extra.update({"truth": True, "sequence": self.sequences[step["seq"]]})
        if step.get("dump") or step.get("truth"):
            extra["dump"] = True
        if step.get("illegal"):
            extra["illegal"] = True
        if "expect" in step:
            extra["expect"] = step["expect"]
        if step.get("errors_before_abort"):
            extra["errors_before_abort"] = True
        if step.get("guard") is False:
            extra["guard"] = False
        if "span" in step:
            self.sc.emit("CYCLES_BEGIN %s" % step["span"])
        if step.get("hold_stats"):
            self.sc.emit("WRHOLD_FILL %010x 1 128 80" % job.stats)
            self.sc.comment("the response of the statistics record's write burst is held")
        if "camera" in step or "source" in step or step.get("update"):
            self.sc.context_checks = True
        entry = self.sc.push(job, extra, step.get("push_strobe", 0xF), step.get("timed_push", False))
        if entry is not None and "abort" in step:
            entry["aborted"] = True

    def read_error(self, job, spec):
        """Fail the first burst that starts at a frame-t row start, or the words from that start."""
        params = self.sc.params[job.param_set]
        bpp = 2 if params.depth else 1
        row = spec["row"]
        x_start = max(0, fx.CORE_W * spec.get("tile_col", 0) - fx.HALO)
        addr = (job.cur + row * params.frame_stride + x_start * bpp) & ~0xF
        if spec.get("word"):
            addrs = [addr + 16 * index for index in range(spec.get("words", 1))]
            return self.sc.fail_words(job, addrs, spec.get("resp", RESP_SLVERR), spec.get("only"))
        self.sc.emit("RDERR_ADDR %010x" % addr)
        spot = self.failing_burst(job, params, addr, 0, True)
        first, readers = spot["tile"], spot["readers"]
        self.sc.comment("RDERR_ADDR row %d: bursts of tiles %s start there, tile %s fails" % (row, readers, first))
        return {"read_error_beats": spot["beats"], "read_error_tiles": {first}, "read_error_readers": readers,
                "conf_only_tiles": [first], "stats_hist_unknown": True}

    def failing_burst(self, job, params, addr, reader, start_only):
        """Find the burst the memory fails, and stop when the records checked depend on what it zeroes."""
        spot = fx.failing_read_burst(params, job, addr >> 4, reader, start_only)
        if spot is None:
            raise ValueError("case %s: fewer than %d read bursts take the beat at %010x" % (self.sc.name, reader + 1, addr))

        # A tile that reads the beat twice loses data that depends on the order of its own bursts
        if not spot["exact"] and (params.stop_thresh or params.guard):
            raise ValueError("case %s: tile %d,%d reads the beat at %010x in more than one burst, so its early "
                             "stop or guard depends on the burst order"
                             % ((self.sc.name,) + spot["tile"] + (addr,)))
        return spot

    def hold_tile(self, job, tile):
        """Hold the response of the write burst that completes a tile's records."""
        params = self.sc.params[job.param_set]
        tx, ty = tile
        y0, x0 = fx.CORE_H * ty, fx.CORE_W * tx
        rows = min(params.height, y0 + fx.CORE_H) - y0
        row_bytes = 8 * (min(params.width, x0 + fx.CORE_W) - x0)
        base = job.out + y0 * params.flow_stride + 8 * x0
        self.sc.emit("WRHOLD_FILL %010x %d %d %x" % (base, rows, row_bytes, params.flow_stride))
        self.sc.comment("the response of the burst that completes the records of tile %d,%d is held" % (tx, ty))

        # A held response times out only when WTIMEOUT is set
        if params.wtimeout == 0:
            return {}
        return {"extra_status": fx.STATUS_DONE | fx.STATUS_WTIMEOUT, "status_mask": 0xFFFFFFFF,
                "extra_log": [(fx.LOG_WTIMEOUT, tx, ty)]}

    def late_read_error(self, job, spec):
        """Fail the read burst that takes one beat of a tile's plane, by default its last beat."""
        params = self.sc.params[job.param_set]
        plane = spec["plane"]
        tx, ty = spec["tile"]
        planes = {name: (base, stride, span) for name, base, stride, span in fx.read_planes(params, job)}
        if plane not in planes:
            raise ValueError("case %s: job %x does not read the %s plane" % (self.sc.name, job.tag, plane))
        base, stride, span = planes[plane]

        _, y_last, _, x_last = fx.tile_window(tx, ty, params.width, params.height)
        y_last = spec.get("row", y_last)
        x_last = spec.get("col", x_last)
        addr = (base + y_last * stride + span(x_last, x_last)[1] - 1) & ~0xF
        resp = spec.get("resp", RESP_SLVERR)
        if spec.get("word"):
            if "reader" in spec:
                raise ValueError("case %s: a failed word fails in each read of the tiles it fails in, so it takes "
                                 "no reader, and only names a single such tile" % self.sc.name)
            extra = self.sc.fail_words(job, [addr], resp, spec.get("only"))
            if (tx, ty) not in extra["read_error_readers"]:
                raise ValueError("case %s: tile %d,%d does not read the %s word at %010x"
                                 % (self.sc.name, tx, ty, plane, addr))
            return extra
        reader = spec.get("reader", 0)
        if reader:
            self.sc.emit("RDERR_COVER %010x %d %d" % (addr, resp, reader))
        else:
            self.sc.emit("RDERR_COVER %010x" % addr + ("" if resp == RESP_SLVERR else " %d" % resp))

        # Count the bursts of every row, plane and tile that take that beat, tiles in raster order
        spot = self.failing_burst(job, params, addr, reader, False)
        first, readers = spot["tile"], spot["readers"]
        if first != (tx, ty):
            raise ValueError("case %s: burst %d at the beat belongs to tile %s, not tile %d,%d"
                             % (self.sc.name, reader, first, tx, ty))
        self.sc.comment("RDERR_COVER %s row %d column %d of tile %d,%d: read by tiles %s, tile %s fails"
                        % (plane, y_last, x_last, tx, ty, readers, first))
        return {"read_error_beats": spot["beats"], "read_error_tiles": {first}, "read_error_readers": readers,
                "conf_only_tiles": [first], "stats_hist_unknown": True}

    def write_error_cover(self, job, spec):
        """Fail the write burst that starts a tile's record row, or the statistics record's burst."""
        params = self.sc.params[job.param_set]
        resp = spec.get("resp", RESP_SLVERR)
        if spec.get("stats"):
            self.sc.emit("WRERR_COVER %010x %d" % (job.stats, resp))
            self.sc.comment("the statistics record's write burst fails")
            return {"extra_status": fx.STATUS_WRITE_ERR, "extra_log": [(fx.LOG_WRITE_ERR, STATS_TILE, STATS_TILE)],
                    "stats_unwritten": True}

        # The burst holds at most 32 records of this row, because a burst belongs to one tile
        tx, ty = spec["tile"]
        cols, _ = fx.tile_counts(params.width, params.height)
        if cols == 1 and params.flow_stride == 8 * params.width:
            raise ValueError("case %s: the rows of one tile column are contiguous, so the failed burst "
                             "may reach into the next row" % self.sc.name)
        y = fx.CORE_H * ty + spec.get("row", 0)
        x_lo = fx.CORE_W * tx
        x_hi = min(params.width, x_lo + BURST_RECORDS)
        addr = job.out + y * params.flow_stride + 8 * x_lo
        self.sc.emit("WRERR_COVER %010x %d" % (addr, resp))
        self.sc.comment("the write burst of record row %d from column %d (tile %d,%d) fails" % (y, x_lo, tx, ty))
        return {"extra_status": fx.STATUS_WRITE_ERR, "extra_log": [(fx.LOG_WRITE_ERR, tx, ty)],
                "skip_spans": [(y, x_lo, x_hi)]}

    def exokay_read(self, job, spec):
        """Answer EXOKAY to the read burst that takes the last beat of a tile's frame-t window."""
        params = self.sc.params[job.param_set]
        bpp = 2 if params.depth else 1
        tx, ty = spec["tile"]
        y_last = min(params.height - 1, fx.CORE_H * ty - fx.HALO + fx.PAD_H - 1)
        x_last = min(params.width - 1, fx.CORE_W * tx - fx.HALO + fx.PAD_W - 1)
        addr = (job.cur + y_last * params.frame_stride + bpp * (x_last + 1) - 1) & ~0xF
        self.sc.emit("RDERR_COVER %010x %d" % (addr, RESP_EXOKAY))
        self.sc.comment("the frame-t burst with the last beat of tile %d,%d answers EXOKAY, which is no error"
                        % (tx, ty))

        # EXOKAY carries the stored data, so every record and statistics word is compared
        return {}

    def exokay_write(self, job, spec):
        """Answer EXOKAY to the write burst that starts a tile's record row."""
        params = self.sc.params[job.param_set]
        tx, ty = spec["tile"]
        y = fx.CORE_H * ty + spec.get("row", 0)
        x_lo = fx.CORE_W * tx
        addr = job.out + y * params.flow_stride + 8 * x_lo
        self.sc.emit("WRERR_COVER %010x %d" % (addr, RESP_EXOKAY))
        self.sc.comment("the write burst of record row %d from column %d (tile %d,%d) answers EXOKAY, which is no error"
                        % (y, x_lo, tx, ty))

        # The memory stores the data of a burst answered EXOKAY, so its records are compared
        return {}

    def unread_prior_error(self, job, spec):
        """Fail the beat of a prior row that the loader never reads, which must leave the job clean."""
        params = self.sc.params[job.param_set]
        row = spec["row"]
        col = spec.get("col", 0)
        step = 1 << (params.levels - 1)

        # Collect the prior rows every tile reads, one for each padded row that is a multiple of 2^c
        _, rows = fx.tile_counts(params.width, params.height)
        read_rows = {min(params.height - 1, max(0, fx.CORE_H * ty - fx.HALO + r))
                     for ty in range(rows) for r in range(0, fx.PAD_H, step)}
        if row in read_rows:
            raise ValueError("case %s: prior row %d is read at %d level(s)" % (self.sc.name, row, params.levels))
        addr = (job.prior + row * params.flow_stride + 8 * col) & ~0xF
        self.sc.emit("RDERR_COVER %010x" % addr)
        self.sc.comment("prior row %d is never read at %d levels, so its failing beat at %010x is never taken"
                        % (row, params.levels, addr))

    def check_read_error(self, job, spec):
        """Fail a prior beat that only one tile's check stream reads, never the loader."""
        params = self.sc.params[job.param_set]
        tx, ty = spec["tile"]
        x, y = spec["col"], spec["row"]
        addr = (job.prior + y * params.flow_stride + 8 * x) & ~0xF
        readers = fx.check_beat_tiles(params, job, addr)
        if readers != [(tx, ty)]:
            raise ValueError("case %s: the check streams of tiles %s read the beat at %010x, not tile %d,%d alone"
                             % (self.sc.name, readers, addr, tx, ty))
        loader = [burst for burst in fx.bursts_at_beat(params, job, addr >> 4) if burst[1] == "prior"]
        if loader:
            raise ValueError("case %s: the loader reads the beat at %010x for tiles %s"
                             % (self.sc.name, addr, sorted({burst[0] for burst in loader})))
        extra = self.sc.fail_words(job, [addr])
        self.sc.comment("prior row %d columns %d and %d: read by the check stream of tile %d,%d only"
                        % (y, x & ~1, (x & ~1) + 1, tx, ty))
        return extra

    def op_timeout_seen(self, step):
        """Log the running job's timeout now, check the registers while it runs, then clear IRQ_STATUS."""
        sc = self.sc
        entry = sc.pending[0]
        tag = entry["job"].tag
        for code, tx, ty in entry.pop("extra_log", []):
            sc.log(code, tx, ty, tag)
        sc.irq |= IRQ_WTIMEOUT
        self.op_pending_registers({})
        code, tx, ty, log_tag = sc.errlog[0]
        sc.read_log_head(code, tx, ty, log_tag)
        sc.write(REG_IRQ_STATUS, 0x7F)
        sc.irq = 0

    def op_pending_registers(self, step):
        """Registers that must not move while the running job waits."""
        sc = self.sc
        sc.read(REG_DONE_COUNT, sc.done_count)
        sc.read(REG_IRQ_STATUS, sc.irq, 0x7F)
        sc.read(REG_ERRLOG_COUNT, len(sc.errlog) | (sc.lost << 16))

    def op_timeout_log(self, step):
        """Check the oldest timeout entry, then empty a log of unknown length."""
        sc = self.sc
        code, tx, ty, tag = sc.errlog[0]
        sc.read_log_head(code, tx, ty, tag)
        for _ in range(17):
            sc.write(REG_ERRLOG_POP, 0)
        sc.read(REG_ERRLOG_COUNT, 0, 0x1F)
        sc.errlog = []

    def op_wait_idle(self, step):
        self.sc.wait_idle(step.get("cycles"))
        self.sc.complete_all()
        if step.get("registers", True):
            self.sc.check_registers(pop=step.get("pop", True), count_mask=step.get("count_mask", 0xFFFFFFFF))

    def op_complete_one(self, step):
        self.sc.complete_next(checks=step.get("checks", True))

    def op_registers(self, step):
        self.sc.check_registers(count_mask=step.get("count_mask", 0xFFFFFFFF))

    def op_irq_enable(self, step):
        self.sc.write(REG_IRQ_ENABLE, step["value"])

    def op_wait_irq(self, step):
        self.sc.emit("WAIT_IRQ %d" % step.get("cycles", self.sc.cycle_budget))

    def op_abort(self, step):
        tag = step["tag"]
        running = self.sc.pending[0] if self.sc.pending else None
        self.sc.write(REG_ABORT, tag)

        # Only an abort that acts cuts passes short, so an ignored one keeps the pass check
        if running is not None and running["job"].tag == tag and step.get("acts", True):
            self.sc.pass_check = False
            running["aborted"] = True
        else:
            self.sc.irq |= IRQ_ABORT_IGNORED
            self.sc.log(fx.LOG_ABORT_IGNORED, 0, 0, tag)

    def op_abort_at_pass_start(self, step):
        """Abort the running job in the cycle its pass count at the level would start, then wait for irq.

        The line times the abort from two earlier passes of the same level, so the level must run at least
        count passes. IRQ_ENABLE must be set for the abort and IRQ_STATUS clear.
        """
        sc = self.sc
        tag = step["tag"]
        level = step["level"]
        count = step["count"]
        running = sc.pending[0] if sc.pending else None
        if running is None or running["job"].tag != tag:
            raise ValueError("case %s: ABORT_AT_PASS_START names job %x, which is not running" % (sc.name, tag))
        params = running["params"]
        if level >= params.levels or not 3 <= count <= params.passes[level]:
            raise ValueError("case %s tag %x: L%d runs %d passes, so pass %d cannot be timed from two before it"
                             % (sc.name, tag, level, params.passes[level] if level < params.levels else 0,
                                count))

        # The line cannot see whether the aimed-at pass would have run, so early stop must be off
        if params.stop_thresh:
            raise ValueError("case %s tag %x: early stop may end L%d before pass %d" % (sc.name, tag, level, count))
        sc.emit("ABORT_AT_PASS_START %d %d %x %d" % (level, count, tag, step.get("cycles", sc.cycle_budget)))
        sc.pass_check = False
        running["aborted"] = True

    def op_flush(self, step):
        self.sc.write(REG_QUEUE_FLUSH, 1)
        self.sc.pending = self.sc.pending[:1]

    def op_status(self, step):
        running = self.sc.pending[0]["job"].tag if self.sc.pending else 0
        queued = max(0, len(self.sc.pending) - 1)
        busy = 1 if self.sc.pending else 0
        log_nonempty = 1 if self.sc.errlog else 0
        value = busy | (log_nonempty << 2) | (queued << 4) | (running << 16)
        mask = step.get("mask", 0xFFFF01F5)
        if "aborting" in step:
            value |= int(step["aborting"]) << 1
            mask |= 0x2
        self.sc.read(REG_STATUS, value, mask)

    def op_read(self, step):
        self.sc.read(step["addr"], step["value"], step.get("mask", 0xFFFFFFFF))

        # Require the read's address to be accepted in the first cycle after the reset
        if step.get("first_after_reset"):
            self.sc.emit("FIRST_ACCESS")

    def op_reset(self, step):
        self.sc.pass_check = False
        self.sc.emit("RESET %d" % step.get("cycles", 8))
        self.sc.pending = []
        self.sc.reset_state()
        self.sc.last_status = None

    def op_push_reset_job(self, step):
        """Push the all-zero staging job, which starts at once and is illegal."""
        job = fx.Job()
        self.sc.write(REG_JOB_PUSH, 1)
        entry = {"job": job, "set": 0, "params": self.sc.params[0], "started": False}
        self.sc.pending.append(entry)
        self.sc.start(entry)

    def op_invalidate(self, step):
        self.sc.invalidate(step["mask"])

    def op_contexts(self, step):
        self.sc.context_checks = True
        self.sc.check_contexts()

    def op_calibrate_release(self, step):
        """Release the running job's held response and time its completion interrupt."""
        self.sc.emit("IRQ_AFTER_RELEASE %d" % step.get("cycles", 100000))
        self.sc.complete_next()

    def op_timed_invalidate(self, step):
        """Release the running job's held response and invalidate in a cycle relative to its completion.

        An offset of 0 meets the completion, 1 is the next job's start cycle and 2 its resolution cycle.
        """
        sc = self.sc
        mask = step["mask"]
        offset = step["offset"]
        if len(sc.pending) < 2:
            raise ValueError("case %s: a timed invalidation needs a job queued behind the running one" % sc.name)
        sc.emit("RELEASE_INVALIDATE %x %d %d" % (mask, offset, step.get("cycles", 100000)))
        sc.context_checks = True
        if offset < 0:
            sc.contexts = fx.invalidate_contexts(sc.contexts, mask)
            sc.complete_next()
        elif offset == 0:
            sc.complete_next(invalidate=mask)
        elif offset == 1:
            sc.complete_next(start_next=False)
            sc.contexts = fx.invalidate_contexts(sc.contexts, mask)
            sc.start(sc.pending[0])
        else:
            sc.complete_next()
            sc.contexts = fx.invalidate_contexts(sc.contexts, mask)

    def op_cycles(self, step):
        self.sc.emit(step["line"])

    def op_progress_watch(self, step):
        """Run one job once per phase while PROGRESS_WATCH reads PROGRESS, and compare the last run's records.

        The line pushes the staged job itself and clears IRQ_STATUS bit 0 between phases, so the last
        completion stays set. Every run writes the same records, and the passes of every run are listed.
        """
        sc = self.sc
        job = self.job_for(step)
        params = sc.params[job.param_set]
        if sc.pending:
            raise ValueError("case %s: PROGRESS_WATCH needs the block idle and the queue empty" % sc.name)
        sc.stage(job)
        phases = step["phases"]
        sc.emit("PROGRESS_WATCH %d %d %d" % (phases, params.levels, step.get("cycles", sc.cycle_budget)))
        for phase in range(phases):
            entry = {"job": dataclasses.replace(job), "set": job.param_set, "params": params, "started": False}
            entry.update({"expect": step["expect"]} if "expect" in step else {})
            sc.pending.append(entry)
            sc.start(entry)
            sc.complete_next(checks=phase == phases - 1)


# Case files

def load_cases():
    cases = []
    for path in sorted(glob.glob(os.path.join(CASE_DIR, "*.json"))):
        if os.path.basename(path) in EXTRA_CASE_FILES:
            continue
        with open(path) as handle:
            for case in json.load(handle):
                case.setdefault("release", 1)
                cases.append(case)
    return cases


def main():
    parser = argparse.ArgumentParser(description="Write Dandiya-OFE test case folders")
    parser.add_argument("build", help="folder that receives one sub-folder per case")
    parser.add_argument("names", nargs="*", help="cases to write (default: every runnable case)")
    parser.add_argument("--release", type=int, default=1, help="highest release whose cases are runnable")
    parser.add_argument("--slow", action="store_true", help="include cases marked slow")
    parser.add_argument("--list", action="store_true", help="list the cases and exit")
    parser.add_argument("--jobs", type=int, default=1, help="cases written at the same time")
    args = parser.parse_intermixed_args()

    cases = load_cases()
    if args.list:
        for case in cases:
            runnable = case["release"] <= args.release
            print("%-28s release %d %s%s" % (case["name"], case["release"], "runnable" if runnable else "not yet runnable",
                                            " slow" if case.get("slow") else ""))
        return 0
    if not names_known(args.names, cases):
        return 1
    selected = []
    for case in cases:
        if args.names:
            if case["name"] in args.names:
                selected.append(case)
        elif case["release"] <= args.release and (args.slow or not case.get("slow")):
            selected.append(case)
    for case in cases:
        if case not in selected and not args.names:
            reason = "not yet runnable" if case["release"] > args.release else "slow"
            print("skip %s (%s)" % (case["name"], reason))
    work = [(case, os.path.join(args.build, case["name"])) for case in selected]
    if args.jobs > 1 and len(work) > 1:
        with multiprocessing.Pool(args.jobs) as pool:
            pool.starmap(write_case, work, chunksize=1)
    else:
        for case, folder in work:
            write_case(case, folder)
    return 0


def names_known(names, cases):
    """Report the asked-for names that no case has, and whether there were none."""
    unknown = sorted(set(names) - {case["name"] for case in cases})
    if unknown:
        print("error: no such case: %s" % " ".join(unknown), file=sys.stderr)
    return not unknown


def main_for_case_files(description, case_files, builder):
    """Command line of a generator with case files and a builder of its own."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("build", help="folder that receives one sub-folder per case")
    parser.add_argument("names", nargs="*", help="cases to write (default: every case of the files)")
    args = parser.parse_args()

    cases = []
    for name in case_files:
        with open(os.path.join(CASE_DIR, name)) as handle:
            cases.extend(json.load(handle))
    if not names_known(args.names, cases):
        return 1
    selected = [case for case in cases if not args.names or case["name"] in args.names]
    if not selected:
        print("%s: no case matches %s" % (os.path.splitext(parser.prog)[0], " ".join(args.names)))
        return 1
    for case in selected:
        write_case(case, os.path.join(args.build, case["name"]), builder)
    return 0


def write_case(case, folder, builder=None):
    """Write one case folder, removing the files of an earlier run first."""
    os.makedirs(folder, exist_ok=True)
    for pattern in ("*.txt", "*.npz", "*.json"):
        for old in glob.glob(os.path.join(folder, pattern)):
            os.remove(old)
    print("case %s" % case["name"], flush=True)
    start = time.time()
    (builder or Builder)(case, folder).run()
    print("  wrote %s in %.1f s" % (folder, time.time() - start), flush=True)


if __name__ == "__main__":
    sys.exit(main())

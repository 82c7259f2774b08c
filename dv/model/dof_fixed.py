# Dandiya-OFE bit-exact model

import dataclasses
import sys

import numpy as np

I64 = np.int64

CORE_W = 224
CORE_H = 160
HALO = 16
PAD_W = 256
PAD_H = 192
WARP_REACH = {0: 16, 1: 8, 2: 4}

FLAG_WZERO = 0x01
FLAG_WARP_INVALID = 0x02
FLAG_INPUT_BAD = 0x04
FLAG_FLOW_SAT = 0x08
FLAG_READ_ERR = 0x10
FLAG_UNSETTLED = 0x20
FLAG_PRIOR_REJ = 0x40
FLAG_OCCLUDED = 0x80

# Tile events
# A tile's info keeps the guard and the pass limit apart in tile_flags, at the bit positions of
# release 1.0's record flags, because the record merges both into UNSETTLED.
FLAG_DIVERGED = 0x20
FLAG_PASS_LIMIT = 0x80

STATUS_DONE = 0x01
STATUS_READ_ERR = 0x02
STATUS_WRITE_ERR = 0x04
STATUS_WTIMEOUT = 0x08
STATUS_ABORTED = 0x10
STATUS_ILLEGAL = 0x20
STATUS_NO_PRIOR = 0x40

LOG_READ_ERR = 1
LOG_WRITE_ERR = 2
LOG_WTIMEOUT = 3
LOG_QUEUE_FULL = 4
LOG_SET_IN_USE = 5
LOG_DUP_TAG = 6
LOG_ILLEGAL = 7
LOG_ABORT_IGNORED = 8
LOG_CHECK_READ_ERR = 9
LOG_CONTEXT_MISS = 10

# Prior sources, coded as in statistics word 25
PRIOR_NONE = 0
PRIOR_ADDRESS = 1
PRIOR_CONTEXT = 2

CAMERAS = 4
PARAM_SETS = 4
PARAM_BASE = (0x100, 0x180, 0x200, 0x280)
CONTEXT_BASE = (0x080, 0x0A0, 0x0C0, 0x0E0)
REG_CTX_INVALIDATE = 0x034
REGION_TOP = 1 << 40

# Outcomes of the forward-backward check
CHECK_CONSISTENT = 0
CHECK_OCCLUDED = 1
CHECK_UNCHECKED = 2
CHECK_READ_ERR = 3
LARGE_FLOW = 512

SUM_MAX = (1 << 32) - 1
GAUSS = np.array([1, 4, 6, 4, 1], dtype=I64)


# Integer helpers

def sat(a, bits):
    lo = -(1 << (bits - 1))
    hi = (1 << (bits - 1)) - 1
    return np.clip(np.asarray(a, dtype=I64), lo, hi)


def usat(a, bits):
    return np.clip(np.asarray(a, dtype=I64), 0, (1 << bits) - 1)


def rnd(a, s):
    a = np.asarray(a, dtype=I64)
    if s == 0:
        return a
    return (a + (1 << (s - 1))) >> s


def floor_log2(d):
    d = np.asarray(d, dtype=I64)
    e = np.zeros(d.shape, dtype=I64)
    v = d.copy()
    for step in (32, 16, 8, 4, 2, 1):
        big = v >= (I64(1) << step)
        e = np.where(big, e + step, e)
        v = np.where(big, v >> step, v)
    return e


def signed(value, bits):
    value = np.asarray(value, dtype=I64) & ((1 << bits) - 1)
    return np.where(value >= (1 << (bits - 1)), value - (1 << bits), value)


# Constant tables

def seed_table():
    table = np.zeros(64, dtype=I64)
    for i in range(64):
        d = 32768 + 512 * i + 256
        table[i] = ((1 << 31) + d // 2) // d
    return table


def rcp_table():
    table = np.zeros(257, dtype=I64)
    for w in range(128, 257):
        table[w] = ((1 << 24) + w // 2) // w
    return table


SEED = seed_table()
RCP = rcp_table()


# Parameter set and job descriptor

@dataclasses.dataclass
class Params:
    width: int = 0
    height: int = 0
    depth: int = 0
    levels: int = 3
    frame_stride: int = 0
    mask_stride: int = 0
    flow_stride: int = 0
    passes: tuple = (2, 2, 4)
    omega: int = 3
    guard: int = 0
    alpha_sq: int = 0x10000
    lambda_sq: int = 0x10000
    stop_thresh: int = 0
    div_thresh: int = 0
    reject_thresh: int = 0
    k0: int = 2
    k1: int = 1
    ss: int = 3
    st: int = 3
    sat8: int = 0
    sat12: int = 0
    conf_gshift: int = 8
    conf_rshift: int = 0
    stats_shift: int = 5
    wtimeout: int = 0
    fb_alpha: int = 0x028F
    fb_beta: int = 0x0008
    fb_conf_cap: int = 0

    def to_regs(self):
        return {
            0x00: (self.width & 0x1FFF) | ((self.height & 0x1FFF) << 16),
            0x04: (self.depth & 1) | ((self.levels & 3) << 4),
            0x08: self.frame_stride & 0xFFFFFF,
            0x0C: self.mask_stride & 0xFFFFFF,
            0x10: self.flow_stride & 0xFFFFFF,
            0x14: (self.passes[0] & 15) | ((self.passes[1] & 15) << 4) | ((self.passes[2] & 15) << 8),
            0x18: (self.omega & 3) | ((self.guard & 1) << 4),
            0x1C: self.alpha_sq & 0xFFFFFF,
            0x20: self.lambda_sq & 0xFFFFFF,
            0x24: self.stop_thresh & 0xFFFF,
            0x28: self.div_thresh & 0xFFFF,
            0x2C: self.reject_thresh & 0xFFFF,
            0x30: (self.k0 & 0xFF) | ((self.k1 & 0xFF) << 8) | ((self.ss & 15) << 16) | ((self.st & 15) << 20),
            0x34: (self.sat8 & 0xFF) | ((self.sat12 & 0xFFF) << 16),
            0x38: (self.conf_gshift & 15) | ((self.conf_rshift & 15) << 8),
            0x3C: self.stats_shift & 15,
            0x40: self.wtimeout & 0xFFFFFFFF,
            0x44: self.fb_alpha & 0xFFFF,
            0x48: self.fb_beta & 0xFFFF,
            0x4C: self.fb_conf_cap & 0xFF,
        }

    @classmethod
    def from_regs(cls, regs):
        def field(off, default):
            return regs.get(off, default)
        size = field(0x00, 0)
        fmt = field(0x04, 0x30)
        passes = field(0x14, 0x422)
        solver = field(0x18, 0x3)
        grad = field(0x30, 0x00330102)
        satc = field(0x34, 0)
        conf = field(0x38, 0x8)
        return cls(
            width=size & 0x1FFF,
            height=(size >> 16) & 0x1FFF,
            depth=fmt & 1,
            levels=(fmt >> 4) & 3,
            frame_stride=field(0x08, 0) & 0xFFFFFF,
            mask_stride=field(0x0C, 0) & 0xFFFFFF,
            flow_stride=field(0x10, 0) & 0xFFFFFF,
            passes=(passes & 15, (passes >> 4) & 15, (passes >> 8) & 15),
            omega=solver & 3,
            guard=(solver >> 4) & 1,
            alpha_sq=field(0x1C, 0x10000) & 0xFFFFFF,
            lambda_sq=field(0x20, 0x10000) & 0xFFFFFF,
            stop_thresh=field(0x24, 0) & 0xFFFF,
            div_thresh=field(0x28, 0) & 0xFFFF,
            reject_thresh=field(0x2C, 0) & 0xFFFF,
            k0=int(signed(grad & 0xFF, 8)),
            k1=int(signed((grad >> 8) & 0xFF, 8)),
            ss=(grad >> 16) & 15,
            st=(grad >> 20) & 15,
            sat8=satc & 0xFF,
            sat12=(satc >> 16) & 0xFFF,
            conf_gshift=conf & 15,
            conf_rshift=(conf >> 8) & 15,
            stats_shift=field(0x3C, 0x5) & 15,
            wtimeout=field(0x40, 0),
            fb_alpha=field(0x44, 0x028F) & 0xFFFF,
            fb_beta=field(0x48, 0x0008) & 0xFFFF,
            fb_conf_cap=field(0x4C, 0) & 0xFF,
        )


@dataclasses.dataclass
class Job:
    prev: int = 0
    cur: int = 0
    next: int = 0
    prior: int = 0
    mask: int = 0
    out: int = 0
    stats: int = 0
    tag: int = 0
    param_set: int = 0
    prior_en: int = 0
    mask_en: int = 0
    stats_en: int = 0
    fb_en: int = 0
    camera: int = 0
    ctx_prior: int = 0
    ctx_update: int = 0

    # Outcome of the resolution, on the job as it runs only
    resolved: int = None
    miss: int = 0
    ctx_tag: int = 0

    @property
    def source(self):
        if self.ctx_prior:
            return PRIOR_CONTEXT
        return PRIOR_ADDRESS if self.prior_en else PRIOR_NONE

    def ctrl(self):
        return ((self.tag & 0xFFFF) | ((self.param_set & 1) << 16) | ((self.prior_en & 1) << 17)
                | ((self.mask_en & 1) << 18) | ((self.stats_en & 1) << 19) | ((self.fb_en & 1) << 20)
                | (((self.param_set >> 1) & 1) << 21) | ((self.ctx_prior & 1) << 22)
                | ((self.ctx_update & 1) << 23) | ((self.camera & 3) << 24))

    @classmethod
    def from_ctrl(cls, ctrl, **addresses):
        return cls(tag=ctrl & 0xFFFF, param_set=((ctrl >> 16) & 1) | (((ctrl >> 21) & 1) << 1),
                   prior_en=(ctrl >> 17) & 1, mask_en=(ctrl >> 18) & 1, stats_en=(ctrl >> 19) & 1,
                   fb_en=(ctrl >> 20) & 1, ctx_prior=(ctrl >> 22) & 1, ctx_update=(ctrl >> 23) & 1,
                   camera=(ctrl >> 24) & 3, **addresses)

    def to_regs(self):
        regs = {}
        for off, addr in ((0x40, self.prev), (0x48, self.cur), (0x50, self.next), (0x58, self.prior),
                          (0x60, self.mask), (0x68, self.out), (0x70, self.stats)):
            regs[off] = addr & 0xFFFFFFFF
            regs[off + 4] = (addr >> 32) & 0xFF
        regs[0x78] = self.ctrl()
        return regs


def region_end(base, flow_stride, width, height):
    """First byte after a flow buffer, without wrapping."""
    return base + flow_stride * (height - 1) + 8 * width


def geometry_legal(p):
    """The frame size and flow stride rules of a parameter set."""
    return 32 <= p.width <= 4096 and 32 <= p.height <= 4096 and p.flow_stride % 16 == 0 and p.flow_stride >= 8 * p.width


def is_legal(params, job):
    """Legality of a job at its start; a job not yet resolved is resolved against reset contexts."""
    p = params
    if job.resolved is None:
        job = resolve_prior(job, params, reset_contexts())
    bpp = 2 if p.depth else 1
    if not geometry_legal(p):
        return False
    if p.levels not in (1, 2, 3):
        return False
    if any(p.passes[l] == 0 for l in range(p.levels)):
        return False
    if p.frame_stride < p.width * bpp:
        return False
    if job.mask_en and p.mask_stride < (p.width + 7) // 8:
        return False
    if job.out % 16 or (job.stats_en and job.stats % 16) or (job.prior_en and job.prior % 16):
        return False
    if p.alpha_sq == 0:
        return False
    if p.ss > 12 or p.st > 12:
        return False

    # Take the check's rule from the requested source, so a context miss stays legal
    if job.fb_en and job.resolved == PRIOR_NONE and not job.miss:
        return False

    # Keep both regions below the top and apart, touching allowed
    out_end = region_end(job.out, p.flow_stride, p.width, p.height)
    if out_end > REGION_TOP:
        return False
    if job.prior_en:
        prior_end = region_end(job.prior, p.flow_stride, p.width, p.height)
        if prior_end > REGION_TOP:
            return False
        if job.prior < out_end and job.out < prior_end:
            return False
    return True


# Camera contexts

@dataclasses.dataclass
class Context:
    valid: bool = False
    tag: int = 0
    updates: int = 0
    base: int = 0
    width: int = 0
    height: int = 0
    flow_stride: int = 0

    def to_regs(self):
        """Register values at offsets inside the context's block."""
        return {
            0x00: int(bool(self.valid)) | ((self.tag & 0xFFFF) << 16),
            0x04: self.updates & 0xFFFF,
            0x08: self.base & 0xFFFFFFFF,
            0x0C: (self.base >> 32) & 0xFF,
            0x10: (self.width & 0x1FFF) | ((self.height & 0x1FFF) << 16),
            0x14: self.flow_stride & 0xFFFFFF,
        }


def reset_contexts():
    return [Context() for _ in range(CAMERAS)]


def resolve_prior(job, params, contexts):
    """The job as it runs after its resolution cycle, from the contexts it sees."""
    if job.resolved is not None:
        return job
    source = job.source
    if source != PRIOR_CONTEXT:
        return dataclasses.replace(job, prior_en=int(source == PRIOR_ADDRESS), resolved=source)
    ctx = contexts[job.camera & 3]
    hit = (ctx.valid and ctx.width == params.width and ctx.height == params.height
           and ctx.flow_stride == params.flow_stride)
    if hit:
        return dataclasses.replace(job, prior_en=1, prior=ctx.base, resolved=PRIOR_CONTEXT, ctx_tag=ctx.tag)
    return dataclasses.replace(job, prior_en=0, resolved=PRIOR_NONE, miss=1)


def start_job(job, params, contexts):
    """Resolve and check a job: its running form, its legality and the log entries of its start."""
    running = resolve_prior(job, params, contexts)
    legal = is_legal(params, running)
    log = []
    if running.miss:
        log.append((LOG_CONTEXT_MISS, running.camera & 3, 0, running.tag))
    if not legal:
        log.append((LOG_ILLEGAL, 0, 0, running.tag))
    return running, legal, log


def completion_status(job, status):
    return status | (STATUS_NO_PRIOR if job.miss else 0)


def aborted_status(job):
    """LAST_STATUS bits of a job aborted before its legality decision."""
    return completion_status(job, STATUS_DONE | STATUS_ABORTED)


def update_context(contexts, job, params, status):
    """Contexts after a job completes with the given LAST_STATUS bits."""
    contexts = [dataclasses.replace(ctx) for ctx in contexts]
    if not job.ctx_update:
        return contexts
    camera = job.camera & 3
    broken = status & (STATUS_WRITE_ERR | STATUS_WTIMEOUT | STATUS_ABORTED | STATUS_ILLEGAL)
    contexts[camera] = Context(valid=not broken, tag=job.tag & 0xFFFF,
                               updates=(contexts[camera].updates + 1) & 0xFFFF, base=job.out,
                               width=params.width, height=params.height, flow_stride=params.flow_stride)
    return contexts


def invalidate_contexts(contexts, mask):
    contexts = [dataclasses.replace(ctx) for ctx in contexts]
    for camera in range(CAMERAS):
        if mask >> camera & 1:
            contexts[camera].valid = False
    return contexts


def context_cycle(contexts, completion=None, invalidate=0):
    """Contexts after one cycle; an invalidation wins over a completion's valid bit."""
    if completion is not None:
        contexts = update_context(contexts, *completion)
    return invalidate_contexts(contexts, invalidate)


def context_word(job):
    """Statistics word 25 of a resolved job."""
    tag = job.ctx_tag if job.resolved == PRIOR_CONTEXT else 0
    return ((job.camera & 3) | ((job.resolved or 0) << 4) | ((job.miss & 1) << 8) | ((tag & 0xFFFF) << 16))


# Sparse byte memory

class Memory:
    PAGE = 4096

    def __init__(self):
        self.pages = {}

    def copy(self):
        other = Memory()
        other.pages = {k: v.copy() for k, v in self.pages.items()}
        return other

    def _page(self, index, create):
        page = self.pages.get(index)
        if page is None and create:
            page = np.zeros(self.PAGE, dtype=np.uint8)
            self.pages[index] = page
        return page

    def write(self, addr, data):
        data = np.frombuffer(bytes(data), dtype=np.uint8) if not isinstance(data, np.ndarray) else data.astype(np.uint8).ravel()
        pos = 0
        while pos < len(data):
            index, offset = divmod(addr + pos, self.PAGE)
            count = min(self.PAGE - offset, len(data) - pos)
            self._page(index, True)[offset:offset + count] = data[pos:pos + count]
            pos += count

    def read(self, addr, count):
        out = np.zeros(count, dtype=np.uint8)
        pos = 0
        while pos < count:
            index, offset = divmod(addr + pos, self.PAGE)
            n = min(self.PAGE - offset, count - pos)
            page = self._page(index, False)
            if page is not None:
                out[pos:pos + n] = page[offset:offset + n]
            pos += n
        return out

    def read_rows(self, base, stride, rows, nbytes):
        out = np.zeros((rows, nbytes), dtype=np.uint8)
        for y in range(rows):
            out[y] = self.read(base + y * stride, nbytes)
        return out

    def write_rows(self, base, stride, data):
        data = np.asarray(data, dtype=np.uint8)
        for y in range(data.shape[0]):
            self.write(base + y * stride, data[y])

    def zero_beats(self, beats):
        for beat in beats:
            index, offset = divmod(beat * 16, self.PAGE)
            page = self._page(index, False)
            if page is not None:
                page[offset:offset + 16] = 0

    def lines(self):
        for index in sorted(self.pages):
            page = self.pages[index]
            for offset in range(0, self.PAGE, 16):
                chunk = page[offset:offset + 16]
                if chunk.any():
                    yield index * self.PAGE + offset, bytes(chunk)


def load_memory_file(path, memory=None):
    """Load a MEM file of 16-byte lines into a Memory."""
    memory = memory or Memory()
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) < 2 or fields[0].startswith("#"):
                continue
            memory.write(int(fields[0], 16), int(fields[1], 16).to_bytes(16, "little"))
    return memory


# Plane decoding

def decode_luma(raw, depth, width):
    raw = np.asarray(raw, dtype=I64)
    if depth == 0:
        byte = raw[:, :width]
        return byte << 4, byte
    value = (raw[:, 0:2 * width:2] | (raw[:, 1:2 * width:2] << 8)) & 0xFFF
    return value, value


def luma_saturated(code_value, params):
    if params.depth == 0:
        if params.sat8 == 0:
            return np.zeros(code_value.shape, dtype=bool)
        return code_value >= params.sat8
    if params.sat12 == 0:
        return np.zeros(code_value.shape, dtype=bool)
    return code_value >= params.sat12


def decode_mask(raw, width):
    raw = np.asarray(raw, dtype=I64)
    cols = np.arange(width)
    return ((raw[:, cols >> 3] >> (cols & 7)) & 1).astype(bool)


def decode_records(raw, width):
    raw = np.asarray(raw, dtype=I64).reshape(raw.shape[0], width, 8)
    u = signed(raw[..., 0] | (raw[..., 1] << 8), 16)
    v = signed(raw[..., 2] | (raw[..., 3] << 8), 16)
    xi = signed(raw[..., 4] | (raw[..., 5] << 8), 16)
    conf = raw[..., 6]
    flags = raw[..., 7]
    return u, v, xi, conf, flags


def encode_records(u, v, xi, conf, flags):
    out = np.zeros(u.shape + (8,), dtype=np.uint8)
    for k, (field, size) in enumerate(((u, 2), (v, 2), (xi, 2))):
        word = np.asarray(field, dtype=I64) & 0xFFFF
        out[..., 2 * k] = word & 0xFF
        out[..., 2 * k + 1] = word >> 8
    out[..., 6] = np.asarray(conf, dtype=I64) & 0xFF
    out[..., 7] = np.asarray(flags, dtype=I64) & 0xFF
    return out


# Tile geometry

@dataclasses.dataclass
class TileGeometry:
    tx: int
    ty: int
    level: int
    pad_h: int
    pad_w: int
    halo: int
    origin_y: int
    origin_x: int
    frame_h: int
    frame_w: int

    @property
    def in_frame(self):
        ys = self.origin_y + np.arange(self.pad_h)
        xs = self.origin_x + np.arange(self.pad_w)
        return ((ys >= 0) & (ys < self.frame_h))[:, None] & ((xs >= 0) & (xs < self.frame_w))[None, :]

    @property
    def core(self):
        mask = np.zeros((self.pad_h, self.pad_w), dtype=bool)
        core_h = CORE_H >> self.level
        core_w = CORE_W >> self.level
        mask[self.halo:self.halo + core_h, self.halo:self.halo + core_w] = True
        return mask

    @property
    def core_in_frame(self):
        return self.core & self.in_frame

    @property
    def count(self):
        return int(self.core_in_frame.sum())


def tile_geometry(tx, ty, level, width, height):
    scale = 1 << level
    return TileGeometry(
        tx=tx, ty=ty, level=level,
        pad_h=PAD_H >> level, pad_w=PAD_W >> level, halo=HALO >> level,
        origin_y=(CORE_H * ty - HALO) // scale, origin_x=(CORE_W * tx - HALO) // scale,
        frame_h=-(-height // scale), frame_w=-(-width // scale))


def tile_counts(width, height):
    return -(-width // CORE_W), -(-height // CORE_H)


def tile_window(tx, ty, width, height):
    """In-frame rows and columns of a tile's padded window, as y_lo, y_hi, x_lo, x_hi."""
    y_lo = max(0, CORE_H * ty - HALO)
    y_hi = min(height - 1, CORE_H * ty - HALO + PAD_H - 1)
    x_lo = max(0, CORE_W * tx - HALO)
    x_hi = min(width - 1, CORE_W * tx - HALO + PAD_W - 1)
    return y_lo, y_hi, x_lo, x_hi


# Read bursts of the loader

BURST_BEATS = 16
PAGE_BEATS = 256


def split_beats(first, last):
    """Cut beats first to last into bursts of at most 16 beats that never cross 4 KB."""
    bursts = []
    while first <= last:
        count = min(BURST_BEATS, last - first + 1, PAGE_BEATS - first % PAGE_BEATS)
        bursts.append((first, count))
        first += count
    return bursts


def read_planes(params, job):
    """Base, stride and byte span of a tile column's row, for every plane the job reads."""
    bpp = 2 if params.depth else 1
    planes = [("prev", job.prev, params.frame_stride, lambda lo, hi: (bpp * lo, bpp * (hi + 1))),
              ("cur", job.cur, params.frame_stride, lambda lo, hi: (bpp * lo, bpp * (hi + 1))),
              ("next", job.next, params.frame_stride, lambda lo, hi: (bpp * lo, bpp * (hi + 1)))]
    if job.mask_en:
        planes.append(("mask", job.mask, params.mask_stride, lambda lo, hi: (lo >> 3, (hi >> 3) + 1)))
    if job.prior_en:
        planes.append(("prior", job.prior, params.flow_stride, lambda lo, hi: (8 * lo, 8 * (hi + 1))))
    return planes


def bursts_at_beat(params, job, beat):
    """Every read burst of the job that covers a beat, as (tile, plane, padded row, first beat, count).

    Tiles come in raster order. The order of one tile's bursts is not fixed.
    """
    cols, rows = tile_counts(params.width, params.height)
    step = 1 << (params.levels - 1)
    found = []
    for ty in range(rows):
        for tx in range(cols):
            y_lo, y_hi, x_lo, x_hi = tile_window(tx, ty, params.width, params.height)
            top = CORE_H * ty - HALO
            for plane, base, stride, span in read_planes(params, job):
                first_byte, end_byte = span(x_lo, x_hi)

                # Find the frame rows whose span can hold the beat
                y_first = max(y_lo, (16 * beat - base - end_byte) // stride)
                y_last = min(y_hi, (16 * beat + 15 - base - first_byte) // stride)
                for y in range(y_first, y_last + 1):
                    row = base + y * stride
                    row_first = (row + first_byte) >> 4
                    row_last = (row + end_byte - 1) >> 4
                    if not row_first <= beat <= row_last:
                        continue
                    burst = [b for b in split_beats(row_first, row_last) if b[0] <= beat < b[0] + b[1]][0]

                    # Count one burst for every padded row that reads this frame row
                    for r in range(PAD_H):
                        if min(max(top + r, 0), params.height - 1) != y:
                            continue
                        if plane == "prior" and r % step:
                            continue
                        found.append(((tx, ty), plane, r, burst[0], burst[1]))
    return found


def failing_read_burst(params, job, beat, skip=0, start_only=False):
    """The read burst that fails when the memory fails the skip-th burst to cover (or start at) a beat.

    Returns the tile, the beats of its burst, the tiles that read the beat, and whether the beats
    the tile loses are exact: its burst is its only one at the beat and no other burst of the tile
    reads those beats. None when fewer bursts take the beat.
    """
    bursts = [b for b in bursts_at_beat(params, job, beat) if not start_only or b[3] == beat]
    if skip >= len(bursts):
        return None
    tile = bursts[skip][0]
    own = [b for b in bursts if b[0] == tile]
    beats = set()
    for _, _, _, first, count in own:
        beats.update(range(first, first + count))

    # Check that no other burst of the tile takes a lost beat
    exact = len(own) == 1
    if exact:
        for other in sorted(beats):
            if len([b for b in bursts_at_beat(params, job, other) if b[0] == tile]) > 1:
                exact = False
                break
    readers = []
    for b in bursts:
        if b[0] not in readers:
            readers.append(b[0])
    return {"tile": tile, "beats": beats, "readers": readers, "exact": exact, "bursts": own}


# Pyramid

def pyramid_level(S, bad):
    """Build the next coarser level of one frame and its flags."""
    S = np.asarray(S, dtype=I64)
    bad = np.asarray(bad).astype(bool)
    H, W = S.shape
    rows = np.arange(H // 2) * 2
    cols = np.arange(W // 2) * 2
    s_all = np.zeros((H // 2, W // 2), dtype=I64)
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
            s_ok += np.where(ok, weight * tap, 0)
            w_ok += np.where(ok, weight, 0)
    enough = w_ok >= 128
    filled = (s_ok * RCP[np.clip(w_ok, 0, 256)] + (1 << 23)) >> 24
    coarse = np.where(enough, filled, rnd(s_all, 8))
    return coarse, ~enough


# Prior sampling

def sample_prior(u, v, xi, conf, level):
    """Coarsest-level initial state from the L0 padded prior records."""
    step = 1 << level
    su = np.asarray(u, dtype=I64)[::step, ::step]
    sv = np.asarray(v, dtype=I64)[::step, ::step]
    sx = np.asarray(xi, dtype=I64)[::step, ::step]
    sc = np.asarray(conf, dtype=I64)[::step, ::step]
    U = sat((su * 8) >> level, 16)
    V = sat((sv * 8) >> level, 16)
    keep = sc != 0
    return np.stack([np.where(keep, U, 0), np.where(keep, V, 0), np.where(keep, sx, 0)], axis=-1)


# Upsampling

def upsample(F):
    """Propagation flow of a level from the final state of the level above."""
    F = np.asarray(F, dtype=I64)
    Hc, Wc, _ = F.shape
    r = np.arange(2 * Hc)
    c = np.arange(2 * Wc)
    a = r >> 1
    b = c >> 1
    a2 = np.minimum(a + (r & 1), Hc - 1)
    b2 = np.minimum(b + (c & 1), Wc - 1)
    S = F[np.ix_(a, b)] + F[np.ix_(a, b2)] + F[np.ix_(a2, b)] + F[np.ix_(a2, b2)]
    Up = sat(rnd(2 * S[..., 0], 2), 16)
    Vp = sat(rnd(2 * S[..., 1], 2), 16)
    Xp = rnd(S[..., 2], 2)
    return Up, Vp, Xp


# Warp

def warp(S, bad, Up, Vp, sign, geom):
    """Bilinear compensation of one frame; sign -1 for t-1, +1 for t+1."""
    S = np.asarray(S, dtype=I64)
    bad = np.asarray(bad).astype(bool)
    H, W = S.shape
    reach = WARP_REACH[geom.level]
    r = np.arange(H, dtype=I64)[:, None]
    c = np.arange(W, dtype=I64)[None, :]
    py = 256 * r + sign * np.asarray(Vp, dtype=I64)
    px = 256 * c + sign * np.asarray(Up, dtype=I64)
    y0 = py >> 8
    fy = py & 255
    x0 = px >> 8
    fx = px & 255

    # Check every used tap
    invalid = np.zeros((H, W), dtype=bool)
    outside = np.zeros((H, W), dtype=bool)
    taps = {}
    for dy in (0, 1):
        for dx in (0, 1):
            ty = y0 + dy
            tx = x0 + dx
            used = np.ones((H, W), dtype=bool)
            if dy:
                used &= fy != 0
            if dx:
                used &= fx != 0
            out = (np.abs(ty - r) > reach) | (np.abs(tx - c) > reach)
            out |= (ty < 0) | (ty >= H) | (tx < 0) | (tx >= W)
            fy_abs = geom.origin_y + ty
            fx_abs = geom.origin_x + tx
            out |= (fy_abs < 0) | (fy_abs >= geom.frame_h) | (fx_abs < 0) | (fx_abs >= geom.frame_w)
            cy = np.clip(ty, 0, H - 1)
            cx = np.clip(tx, 0, W - 1)
            outside |= used & out
            out |= bad[cy, cx]
            invalid |= used & out
            taps[(dy, dx)] = S[cy, cx]
    value = ((taps[(0, 0)] * (256 - fx) + taps[(0, 1)] * fx) * (256 - fy)
             + (taps[(1, 0)] * (256 - fx) + taps[(1, 1)] * fx) * fy + (1 << 15)) >> 16
    return np.where(invalid, 0, value), invalid, outside


# Reciprocal

def reciprocal(D):
    """Mantissa reciprocal S1 and exponent e of D."""
    D = np.asarray(D, dtype=I64)
    e = floor_log2(D)
    M = np.where(e <= 15, D << np.maximum(15 - e, 0), D >> np.maximum(e - 15, 0))
    S0 = SEED[(M >> 9) & 63]
    T = (M * S0) >> 15
    E = (1 << 17) - T
    S1 = np.minimum(65535, (S0 * E) >> 16)
    return S1, e


# Gradients

def _clamped(A, dr, dc):
    H, W = A.shape
    ri = np.clip(np.arange(H) + dr, 0, H - 1)
    ci = np.clip(np.arange(W) + dc, 0, W - 1)
    return A[np.ix_(ri, ci)]


def gradients(P, C, N, bad, params, up=None, vp=None):
    """Gradient words of a padded tile.

    bad holds the invalid flags of the three planes under keys 'P', 'C', 'N'.
    up and vp are the propagation flow, or None at the coarsest level.
    """
    P = np.asarray(P, dtype=I64)
    C = np.asarray(C, dtype=I64)
    N = np.asarray(N, dtype=I64)
    k = {-1: params.k1, 0: params.k0, 1: params.k1}
    A = P + 2 * C + N
    dx = _clamped(A, 0, 1) - _clamped(A, 0, -1)
    dy = _clamped(A, 1, 0) - _clamped(A, -1, 0)
    dt = N - P
    sx = sum(k[i] * _clamped(dx, i, 0) for i in (-1, 0, 1))
    sy = sum(k[j] * _clamped(dy, 0, j) for j in (-1, 0, 1))
    st = sum(k[i] * k[j] * _clamped(dt, i, j) for i in (-1, 0, 1) for j in (-1, 0, 1))
    Ix = sat(rnd(sx, params.ss), 15)
    Iy = sat(rnd(sy, params.ss), 15)
    It = sat(rnd(st, params.st), 15)
    if up is None:
        Itp = It
    else:
        Itp = sat(It - rnd(Ix * np.asarray(up, dtype=I64) + Iy * np.asarray(vp, dtype=I64), 8), 15)

    # Zero the weight on any invalid footprint sample
    inv = np.asarray(bad["P"]).astype(bool) | np.asarray(bad["C"]).astype(bool) | np.asarray(bad["N"]).astype(bool)
    any_inv = np.zeros_like(inv)
    for i in (-1, 0, 1):
        for j in (-1, 0, 1):
            any_inv |= _clamped(inv, i, j)
    w = (~any_inv).astype(I64)

    D = params.alpha_sq + Ix * Ix + Iy * Iy + params.lambda_sq
    S1, e = reciprocal(D)
    return {"Ix": Ix, "Iy": Iy, "It": It, "Itp": Itp, "S1": S1, "e": e, "w": w}


def prior_residual(grad, state, core_mask):
    res = np.abs(grad["Ix"] * state[..., 0] + grad["Iy"] * state[..., 1]
                 + ((grad["It"] + state[..., 2]) << 8)) >> 8
    keep = np.asarray(core_mask).astype(bool) & (np.asarray(grad["w"]) == 1)
    return min(SUM_MAX, int(res[keep].sum()))


# SOR update

def sor_iteration(O, grad, lam_sq, omega_code):
    """One Gauss-Seidel iteration over a padded tile.

    O is (H, W, 3) with U, V, X. Returns (Z, sat_pix) where sat_pix marks
    pixels whose final over-relaxation clamp fired.
    """
    O = np.asarray(O, dtype=I64)
    H, W, _ = O.shape
    m = int(omega_code) & 3
    lam = int(lam_sq)
    Ix = np.asarray(grad["Ix"], dtype=I64)
    Iy = np.asarray(grad["Iy"], dtype=I64)
    Itp = np.asarray(grad["Itp"], dtype=I64)
    S1 = np.asarray(grad["S1"], dtype=I64)
    e = np.asarray(grad["e"], dtype=I64)
    w = np.asarray(grad["w"]).astype(bool)
    round_bit = I64(1) << (e + 1)
    Ofm = np.ascontiguousarray(np.moveaxis(O, 2, 0))
    cols = np.arange(W)
    cl = np.maximum(cols - 1, 0)
    cr = np.minimum(cols + 1, W - 1)

    Z = np.empty_like(Ofm)
    sat_pix = np.zeros((H, W), dtype=bool)
    Fs = np.empty((3, W), dtype=I64)
    for r in range(H):
        up_row = Ofm[:, 0] if r == 0 else Z[:, r - 1]
        low_row = Ofm[:, H - 1] if r == H - 1 else Ofm[:, r + 1]
        avg = (up_row[:, cl] + up_row[:, cr] + low_row[:, cl] + low_row[:, cr] + 2) >> 2
        ix = Ix[r]
        iy = Iy[r]
        n = ix * avg[0] + iy * avg[1] + ((Itp[r] + avg[2]) << 8)
        q = (n * S1[r] + round_bit[r]) >> (e[r] + 2)
        q = np.where(w[r], np.clip(q, -(1 << 23), (1 << 23) - 1), 0)
        Fs[0] = avg[0] - ((ix * q + (1 << 13)) >> 14)
        Fs[1] = avg[1] - ((iy * q + (1 << 13)) >> 14)
        Fs[2] = avg[2] - ((lam * q + (1 << 21)) >> 22)
        np.clip(Fs, -32768, 32767, out=Fs)
        Fo = Ofm[:, r]
        d = Fs - Fo
        raw = Fo + d + ((d * m) >> 2)
        Fn = np.clip(raw, -32768, 32767)
        sat_pix[r] = np.any(Fn != raw, axis=0)
        Z[:, r] = Fn
    return np.moveaxis(Z, 0, 2).copy(), sat_pix


def sor_pass(O, grad, lam_sq, omega_code, core_mask):
    """Eight iterations. Returns (Z, sum3, sum7, sat_any, sat_pix)."""
    state = np.asarray(O, dtype=I64)
    core = np.asarray(core_mask).astype(bool)
    sums = {}
    sat_any = False
    sat_pix = None
    for k in range(8):
        new, sat_pix = sor_iteration(state, grad, lam_sq, omega_code)
        sat_any = sat_any or bool(sat_pix.any())
        if k in (3, 7):
            delta = np.abs(new[..., 0] - state[..., 0]) + np.abs(new[..., 1] - state[..., 1])
            sums[k] = min(SUM_MAX, int(delta[core].sum()))
        state = new
    return state, sums[3], sums[7], sat_any, sat_pix


# Record forming

def form_records(state, grad, params, pix_flags, tile_flags, read_err):
    """Record fields (u, v, xi, conf, flags, res) of a padded L0 tile."""
    U = state[..., 0]
    V = state[..., 1]
    X = state[..., 2]
    Ix = grad["Ix"]
    Iy = grad["Iy"]
    res = np.abs(Ix * U + Iy * V + ((grad["Itp"] + X) << 8))
    gs = np.minimum(255, (Ix * Ix + Iy * Iy) >> params.conf_gshift)
    rs = np.minimum(255, res >> (8 + params.conf_rshift))
    conf = np.where(grad["w"] == 1, (gs * (256 - rs)) >> 8, 0)
    if read_err:
        conf = np.zeros_like(conf)
    u = rnd(U, 3)
    v = rnd(V, 3)
    flags = (np.asarray(pix_flags, dtype=I64) | tile_flags) & 0xFF
    return {"u": u, "v": v, "xi": X.copy(), "conf": conf, "flags": flags, "res": res}


def record_tile_flags(tile_flags):
    """Tile flags of the records from a tile's events."""
    flags = tile_flags & (FLAG_READ_ERR | FLAG_PRIOR_REJ)
    if tile_flags & (FLAG_DIVERGED | FLAG_PASS_LIMIT):
        flags |= FLAG_UNSETTLED
    return flags


# Forward-backward check

def check_taps(xs, ys, u, v):
    """Backward position p of each pixel and its four prior taps as (row, column, weight)."""
    px = 32 * np.asarray(xs, dtype=I64) - np.asarray(u, dtype=I64)
    py = 32 * np.asarray(ys, dtype=I64) - np.asarray(v, dtype=I64)
    x0 = px >> 5
    y0 = py >> 5
    fx = px & 31
    fy = py & 31
    taps = [(y0, x0, (32 - fx) * (32 - fy)), (y0, x0 + 1, fx * (32 - fy)),
            (y0 + 1, x0, (32 - fx) * fy), (y0 + 1, x0 + 1, fx * fy)]
    return px, py, taps


def forward_backward_check(xs, ys, u, v, conf, flags, prior, params, rejected=False, failed=None):
    """Check records against the prior in memory.

    xs and ys are the frame positions of the records, prior is (u, v, conf) of the whole prior
    buffer and failed marks its records from failed check beats. rejected is set for a tile whose
    prior was rejected and for a job without a prior. Returns conf, flags and the outcome code of
    every record.
    """
    u = np.asarray(u, dtype=I64)
    v = np.asarray(v, dtype=I64)
    prior_u, prior_v, prior_conf = (np.asarray(a, dtype=I64) for a in prior)
    height, width = prior_u.shape
    px, py, taps = check_taps(xs, ys, u, v)

    # Read a tap's u of -32768 as -32767, because the ring codes failed and conf-0 taps with it
    prior_u = np.where(prior_u == -32768, -32767, prior_u)

    # Find the pixels that use taps
    large = (np.abs(u) > LARGE_FLOW) | (np.abs(v) > LARGE_FLOW)
    outside = (px < 0) | (py < 0) | (px > 32 * (width - 1)) | (py > 32 * (height - 1))
    sampled = ~large & ~outside

    # Sample the prior
    sum_u = np.zeros(u.shape, dtype=I64)
    sum_v = np.zeros(u.shape, dtype=I64)
    tap_zero = np.zeros(u.shape, dtype=bool)
    tap_failed = np.zeros(u.shape, dtype=bool)
    for row, col, weight in taps:
        used = sampled & (weight != 0)
        cy = np.clip(row, 0, height - 1)
        cx = np.clip(col, 0, width - 1)
        sum_u += np.where(used, weight * prior_u[cy, cx], 0)
        sum_v += np.where(used, weight * prior_v[cy, cx], 0)
        tap_zero |= used & (prior_conf[cy, cx] == 0)
        if failed is not None:
            tap_failed |= used & failed[cy, cx]
    pu = rnd(sum_u, 10)
    pv = rnd(sum_v, 10)

    # Test the difference against the tolerance
    du = sat(pu - u, 16)
    dv = sat(pv - v, 16)
    d2 = du * du + dv * dv
    s = u * u + v * v + pu * pu + pv * pv
    t = (params.fb_alpha * s) >> 16
    inconsistent = d2 > t + 64 * params.fb_beta

    # Take the first outcome that applies, writing the rows from the last to the first
    outcome = np.full(u.shape, CHECK_CONSISTENT, dtype=I64)
    outcome = np.where(inconsistent, CHECK_OCCLUDED, outcome)
    outcome = np.where(tap_zero, CHECK_UNCHECKED, outcome)
    outcome = np.where(outside, CHECK_OCCLUDED, outcome)
    outcome = np.where(large, CHECK_UNCHECKED, outcome)
    outcome = np.where(tap_failed, CHECK_READ_ERR, outcome)
    if rejected:
        outcome = np.full(u.shape, CHECK_UNCHECKED, dtype=I64)

    conf = np.asarray(conf, dtype=I64)
    flags = np.asarray(flags, dtype=I64)
    occluded = outcome == CHECK_OCCLUDED
    read_err = outcome == CHECK_READ_ERR
    conf = np.where(occluded, np.minimum(conf, params.fb_conf_cap), conf)
    conf = np.where(read_err, 0, conf)
    flags = flags | np.where(occluded, FLAG_OCCLUDED, 0) | np.where(read_err, FLAG_READ_ERR, 0)
    return conf, flags, outcome


def check_stream_beats(params, job, tx, ty):
    """Byte addresses of a tile's check-stream beats in stream order, none for a job without a prior."""
    if not job.prior_en:
        return []
    y_lo, y_hi, x_lo, x_hi = tile_window(tx, ty, params.width, params.height)
    addrs = []
    for y in range(y_lo, y_hi + 1):
        row = job.prior + y * params.flow_stride
        first = (row + 8 * x_lo) >> 4
        last = (row + 8 * (x_hi + 1) - 1) >> 4
        addrs.extend(16 * beat for beat in range(first, last + 1))
    return addrs


def check_stream_bursts(params, job, tx, ty):
    """A tile's check-stream bursts as (first byte address, beats), split as the loader's rows are."""
    if not job.prior_en:
        return []
    y_lo, y_hi, x_lo, x_hi = tile_window(tx, ty, params.width, params.height)
    bursts = []
    for y in range(y_lo, y_hi + 1):
        row = job.prior + y * params.flow_stride
        for first, count in split_beats((row + 8 * x_lo) >> 4, (row + 8 * (x_hi + 1) - 1) >> 4):
            bursts.append((16 * first, count))
    return bursts


def check_beat_tiles(params, job, addr):
    """Tiles whose check streams read the beat at a byte address, in raster order."""
    beat = addr >> 4
    offset = 16 * beat - job.prior
    if offset < 0 or not job.prior_en:
        return []
    y = offset // params.flow_stride
    row = job.prior + y * params.flow_stride
    cols, rows = tile_counts(params.width, params.height)
    found = []
    for ty in range(rows):
        for tx in range(cols):
            y_lo, y_hi, x_lo, x_hi = tile_window(tx, ty, params.width, params.height)
            if y_lo <= y <= y_hi and (row + 8 * x_lo) >> 4 <= beat <= (row + 8 * (x_hi + 1) - 1) >> 4:
                found.append((tx, ty))
    return found


def check_beat_records(params, job, addr):
    """Frame positions (x, y) of the prior records that the beat at a byte address holds."""
    offset = (addr & ~15) - job.prior
    if offset < 0:
        return []
    y, byte = divmod(offset, params.flow_stride)
    if y >= params.height:
        return []
    return [(x, y) for x in (byte // 8, byte // 8 + 1) if x < params.width]


def failed_check_records(params, job, tx, ty, check_error_beats):
    """Failed prior records of a tile's check stream, and whether any of its beats failed."""
    beats = {addr >> 4 for tile, addr in check_error_beats if tuple(tile) == (tx, ty)}
    if not beats:
        return None, False
    beats &= {addr >> 4 for addr in check_stream_beats(params, job, tx, ty)}
    failed = np.zeros((params.height, params.width), dtype=bool)
    for beat in beats:
        for x, y in check_beat_records(params, job, 16 * beat):
            failed[y, x] = True
    return failed, bool(beats)


# Job planes and read errors

def tile_read_beats(params, job, tx, ty):
    """Beat numbers (address >> 4) of every 16-byte beat that a tile's loader reads touch."""
    p = params
    bpp = 2 if p.depth else 1
    y_lo, y_hi, x_lo, x_hi = tile_window(tx, ty, p.width, p.height)
    frame_rows = range(y_lo, y_hi + 1)
    spans = []
    for base in (job.prev, job.cur, job.next):
        spans.append((base, p.frame_stride, x_lo * bpp, (x_hi + 1) * bpp, frame_rows))
    if job.mask_en:
        spans.append((job.mask, p.mask_stride, x_lo >> 3, (x_hi >> 3) + 1, frame_rows))

    # Read the prior on the padded rows that the coarsest level samples only
    if job.prior_en:
        top = CORE_H * ty - HALO
        step = 1 << (p.levels - 1)
        prior_rows = sorted({min(max(top + r, 0), p.height - 1) for r in range(0, PAD_H, step)})
        spans.append((job.prior, p.flow_stride, 8 * x_lo, 8 * (x_hi + 1), prior_rows))

    beats = set()
    for base, stride, b_lo, b_hi, rows in spans:
        for y in rows:
            row = base + y * stride
            beats.update(range((row + b_lo) >> 4, ((row + b_hi - 1) >> 4) + 1))
    return beats


def loader_error_tiles(params, job, failed_addrs):
    """Tiles in raster order whose loader reads touch a failed 16-byte word."""
    words = {addr >> 4 for addr in failed_addrs}
    cols, rows = tile_counts(params.width, params.height)
    return [(tx, ty) for ty in range(rows) for tx in range(cols) if tile_read_beats(params, job, tx, ty) & words]


def check_error_pairs(params, job, failed_addrs):
    """Failed words of every tile's check stream as ((tx, ty), byte address) pairs."""
    if not (job.fb_en and job.prior_en):
        return set()
    pairs = set()
    for addr in {addr & ~15 for addr in failed_addrs}:
        for tile in check_beat_tiles(params, job, addr):
            pairs.add((tile, addr))
    return pairs


class JobPlanes:
    """Whole-frame planes of a job, with per-tile read-error variants."""

    def __init__(self, memory, job, params, read_error_beats=()):
        self.memory = memory
        self.job = job
        self.params = params
        self.error_beats = set(read_error_beats)
        self.clean = self._decode(memory)
        self.faulty = None
        if self.error_beats:
            broken = memory.copy()
            broken.zero_beats(self.error_beats)
            self.faulty = self._decode(broken)

    def _decode(self, memory):
        p = self.params
        j = self.job
        bpp = 2 if p.depth else 1
        planes = {}
        for name, base in (("P", j.prev), ("C", j.cur), ("N", j.next)):
            raw = memory.read_rows(base, p.frame_stride, p.height, p.width * bpp)
            sample, code = decode_luma(raw, p.depth, p.width)
            planes[name] = sample
            planes[name + "_sat"] = luma_saturated(code, p)
        if j.mask_en:
            raw = memory.read_rows(j.mask, p.mask_stride, p.height, (p.width + 7) // 8)
            planes["valid"] = decode_mask(raw, p.width)
        else:
            planes["valid"] = np.ones((p.height, p.width), dtype=bool)
        if j.prior_en:
            raw = memory.read_rows(j.prior, p.flow_stride, p.height, 8 * p.width)
            u, v, xi, conf, _ = decode_records(raw, p.width)
            planes["prior"] = (u, v, xi, conf)
        return planes

    def window(self, tx, ty):
        return tile_window(tx, ty, self.params.width, self.params.height)

    def tile_beats(self, tx, ty):
        return tile_read_beats(self.params, self.job, tx, ty)

    def tile_read_error(self, tx, ty):
        if not self.error_beats:
            return False
        return bool(self.tile_beats(tx, ty) & self.error_beats)

    def tile(self, tx, ty, read_err):
        p = self.params
        planes = self.faulty if read_err else self.clean
        rows = np.clip(CORE_H * ty - HALO + np.arange(PAD_H), 0, p.height - 1)
        cols = np.clip(CORE_W * tx - HALO + np.arange(PAD_W), 0, p.width - 1)
        index = np.ix_(rows, cols)
        valid = planes["valid"][index]
        tile = {"valid": valid}
        for name in ("P", "C", "N"):
            tile[name] = planes[name][index]
            tile["bad_" + name] = (~valid) | planes[name + "_sat"][index]
        if "prior" in planes:
            tile["prior"] = tuple(a[index] for a in planes["prior"])
        return tile


# Tile processing

def process_tile(tile, tx, ty, params, job, read_err, trace=None):
    p = params
    K = p.levels
    coarsest = K - 1

    # Build the pyramid of samples and flags
    frames = [{name: tile[name] for name in ("P", "C", "N")}]
    flags = [{name: tile["bad_" + name] for name in ("P", "C", "N")}]
    for level in range(1, K):
        frames.append({})
        flags.append({})
        for name in ("P", "C", "N"):
            frames[level][name], flags[level][name] = pyramid_level(frames[level - 1][name], flags[level - 1][name])

    tile_flags = 0
    guard_fired = False
    state = None
    sat_pix = None
    grad = None
    invalid_p = invalid_n = None
    outside_pn = None
    info = {"levels": {}}

    for level in range(coarsest, -1, -1):
        geom = tile_geometry(tx, ty, level, p.width, p.height)
        core = geom.core_in_frame
        count = geom.count
        S = frames[level]
        B = flags[level]

        # Warp and initial state
        if level == coarsest:
            Pw, invalid_p = S["P"], B["P"]
            Nw, invalid_n = S["N"], B["N"]
            outside_pn = np.zeros(S["C"].shape, dtype=bool)
            up = vp = None
            if job.prior_en:
                init = sample_prior(*tile["prior"], level)
            else:
                init = np.zeros(S["C"].shape + (3,), dtype=I64)
        else:
            up, vp, xp = upsample(state)
            Pw, invalid_p, outside_p = warp(S["P"], B["P"], up, vp, -1, geom)
            Nw, invalid_n, outside_n = warp(S["N"], B["N"], up, vp, +1, geom)
            outside_pn = outside_p | outside_n
            init = np.stack([up, vp, xp], axis=-1)
        grad = gradients(Pw, S["C"], Nw, {"P": invalid_p, "C": B["C"], "N": invalid_n}, p, up, vp)

        # Measure and reject the prior
        level_info = {"count": count, "passes": []}
        if level == coarsest and job.prior_en and p.reject_thresh != 0:
            residual = prior_residual(grad, init, core)
            level_info["prior_residual"] = residual
            if residual > p.reject_thresh * count:
                init = np.zeros_like(init)
                tile_flags |= FLAG_PRIOR_REJ

        # Run the passes
        state = init
        stopped = False
        for index in range(p.passes[level]):
            omega = 0 if guard_fired else p.omega
            state, sum3, sum7, sat_any, sat_pix = sor_pass(state, grad, p.lambda_sq, omega, core)
            level_info["passes"].append((omega, sum3, sum7, sat_any))
            if p.guard and ((sum7 > sum3 and sum7 > p.div_thresh * count) or sat_any):
                guard_fired = True
                tile_flags |= FLAG_DIVERGED
            if p.stop_thresh != 0 and sum7 <= p.stop_thresh * count:
                stopped = True
                break
        if p.stop_thresh != 0 and not stopped:
            tile_flags |= FLAG_PASS_LIMIT
        info["levels"][level] = level_info
        if trace is not None:
            trace[level] = {"grad": grad, "state": state, "init": init, "P": Pw, "N": Nw,
                            "invalid_p": invalid_p, "invalid_n": invalid_n}

    # Form the records
    pix_flags = np.zeros(state.shape[:2], dtype=I64)
    pix_flags |= np.where(grad["w"] == 0, FLAG_WZERO, 0)
    pix_flags |= np.where(outside_pn, FLAG_WARP_INVALID, 0)
    pix_flags |= np.where(tile["bad_P"] | tile["bad_C"] | tile["bad_N"], FLAG_INPUT_BAD, 0)
    pix_flags |= np.where(sat_pix, FLAG_FLOW_SAT, 0)
    if read_err:
        tile_flags |= FLAG_READ_ERR
    records = form_records(state, grad, p, pix_flags, record_tile_flags(tile_flags), read_err)
    info["tile_flags"] = tile_flags
    return records, info


# Whole job

@dataclasses.dataclass
class JobResult:
    legal: bool
    records: np.ndarray = None
    fields: dict = None
    written: np.ndarray = None
    stats: list = None
    status: int = 0
    errlog: list = dataclasses.field(default_factory=list)
    tiles: dict = dataclasses.field(default_factory=dict)
    job: Job = None


def statistics_record(fields, written, job, params, tiles):
    u = fields["u"][written]
    v = fields["v"][written]
    conf = fields["conf"][written]
    res = fields["res"][written]
    words = [0] * 32
    bins = np.minimum(15, (np.abs(u) + np.abs(v)) >> params.stats_shift)
    hist = np.bincount(bins, minlength=16)
    for b in range(16):
        words[b] = min(SUM_MAX, int(hist[b]))
    words[16] = int((conf == 0).sum())

    # Sum the residual over the conf of record forming, before the check
    formed = fields["formed_conf"][written]
    total = int((res[formed != 0] >> 8).sum()) & ((1 << 64) - 1)
    words[17] = total & SUM_MAX
    words[18] = total >> 32
    read_errs = sum(1 for t in tiles.values() if t["tile_flags"] & FLAG_READ_ERR)
    diverged = sum(1 for t in tiles.values() if t["tile_flags"] & FLAG_DIVERGED)
    rejected = sum(1 for t in tiles.values() if t["tile_flags"] & FLAG_PRIOR_REJ)
    pass_limit = sum(1 for t in tiles.values() if t["tile_flags"] & FLAG_PASS_LIMIT)
    words[19] = (job.tag & 0xFFFF) | (min(255, read_errs) << 16)
    words[20] = diverged
    words[21] = rejected
    if job.fb_en:
        outcome = fields["check"][written]
        words[22] = int((outcome == CHECK_OCCLUDED).sum())
        words[23] = int(((outcome == CHECK_UNCHECKED) | (outcome == CHECK_READ_ERR)).sum())
    words[24] = pass_limit
    words[25] = context_word(job)
    return words


def run_job(memory, job, params, read_error_beats=(), read_error_tiles=None, progress=None, trace=None,
            check_error_beats=(), contexts=None, failed_addrs=()):
    """Run one job against a memory image.

    A job not yet resolved is resolved against contexts (reset contexts when None).
    read_error_beats is a set of 16-byte beat numbers (address >> 4) whose loader reads fail;
    every tile whose reads touch one of them is affected, unless read_error_tiles names the only
    tiles whose own reads of them fail. check_error_beats holds ((tx, ty), byte address) pairs of
    the check-stream beats that fail in that tile's stream only. failed_addrs holds byte addresses
    whose 16-byte words fail in every read of every stream, and cannot be mixed with the others.
    """
    job, legal, start_log = start_job(job, params, reset_contexts() if contexts is None else contexts)
    if not legal:
        return JobResult(legal=False, status=completion_status(job, STATUS_ILLEGAL), errlog=start_log, job=job)
    p = params

    # Turn failed words into the loader's beats and the check streams' pairs
    failed_addrs = list(failed_addrs)
    if failed_addrs:
        if read_error_beats or read_error_tiles is not None or check_error_beats:
            raise ValueError("failed_addrs cannot be mixed with burst-level read errors")
        read_error_beats = {addr >> 4 for addr in failed_addrs}
        check_error_beats = check_error_pairs(p, job, failed_addrs)
    planes = JobPlanes(memory, job, p, read_error_beats)
    H, W = p.height, p.width
    fields = {name: np.zeros((H, W), dtype=I64) for name in ("u", "v", "xi", "conf", "flags", "res")}
    formed_conf = np.zeros((H, W), dtype=I64)
    check = np.full((H, W), -1, dtype=I64)
    written = np.zeros((H, W), dtype=bool)
    result = JobResult(legal=True, job=job, errlog=list(start_log))
    cols, rows = tile_counts(W, H)
    status = STATUS_DONE
    if job.fb_en and job.prior_en:
        prior_u, prior_v, _, prior_conf = planes.clean["prior"]
    for ty in range(rows):
        for tx in range(cols):
            read_err = planes.tile_read_error(tx, ty)
            if read_error_tiles is not None and (tx, ty) not in read_error_tiles:
                read_err = False
            tile = planes.tile(tx, ty, read_err)
            tile_trace = {} if trace is not None else None
            rec, info = process_tile(tile, tx, ty, p, job, read_err, tile_trace)
            if trace is not None:
                trace[(tx, ty)] = tile_trace
            result.tiles[(tx, ty)] = info
            info["check_read_error"] = False
            if read_err:
                status |= STATUS_READ_ERR
                result.errlog.append((LOG_READ_ERR, tx, ty, job.tag))

            # Crop the in-frame core
            y0 = CORE_H * ty
            x0 = CORE_W * tx
            y1 = min(H, y0 + CORE_H)
            x1 = min(W, x0 + CORE_W)
            core = (slice(y0, y1), slice(x0, x1))
            for name in fields:
                fields[name][core] = rec[name][HALO:HALO + y1 - y0, HALO:HALO + x1 - x0]
            formed_conf[core] = fields["conf"][core]
            written[core] = True

            # Leave every pixel unchecked without a prior
            if job.fb_en and not job.prior_en:
                check[core] = CHECK_UNCHECKED
                info["check_counts"] = [0, 0, (y1 - y0) * (x1 - x0), 0]

            # Check the core against the prior
            if job.fb_en and job.prior_en:
                failed, check_read_err = failed_check_records(p, job, tx, ty, check_error_beats)
                ys, xs = np.mgrid[y0:y1, x0:x1]
                rejected = bool(info["tile_flags"] & FLAG_PRIOR_REJ)
                conf, flags, outcome = forward_backward_check(
                    xs, ys, fields["u"][core], fields["v"][core], fields["conf"][core], fields["flags"][core],
                    (prior_u, prior_v, prior_conf), p, rejected, failed)
                fields["conf"][core] = conf
                fields["flags"][core] = flags
                check[core] = outcome
                info["check_read_error"] = check_read_err
                info["check_counts"] = np.bincount(outcome.ravel(), minlength=4).tolist()
                if check_read_err:
                    status |= STATUS_READ_ERR
                    result.errlog.append((LOG_CHECK_READ_ERR, tx, ty, job.tag))
            if progress:
                progress(tx, ty, cols, rows)
    fields["formed_conf"] = formed_conf
    fields["check"] = check
    result.fields = fields
    result.written = written
    result.records = encode_records(fields["u"], fields["v"], fields["xi"], fields["conf"], fields["flags"])
    result.status = completion_status(job, status)
    if job.stats_en:
        result.stats = statistics_record(fields, written, job, p, result.tiles)
    return result


def write_outputs(memory, job, params, result):
    """Apply a job's writes to a memory image."""
    if not result.legal:
        return
    memory.write_rows(job.out, params.flow_stride, result.records.reshape(params.height, -1))
    if result.stats is not None:
        data = np.array(result.stats, dtype="<u4").view(np.uint8)
        memory.write(job.stats, data)


def print_progress(tx, ty, cols, rows):
    sys.stdout.write("  tile %d,%d of %dx%d\n" % (tx, ty, cols, rows))
    sys.stdout.flush()


# Job sequence without timing

class Engine:
    """Parameter sets, contexts and memory of an engine that runs one job after another."""

    def __init__(self, memory=None):
        self.memory = memory if memory is not None else Memory()
        self.reset()

    def reset(self):
        self.params = [Params() for _ in range(PARAM_SETS)]
        self.contexts = reset_contexts()

    def invalidate(self, mask):
        self.contexts = invalidate_contexts(self.contexts, mask)

    def run(self, job, failed_addrs=(), outcome=0, write=True, **errors):
        """Run a pushed job to completion and update its camera's context.

        outcome holds the LAST_STATUS bits of events the model cannot see (STATUS_WRITE_ERR,
        STATUS_WTIMEOUT or STATUS_ABORTED). An aborted job writes nothing here, and its records
        in the result are those of the job run to its end.
        """
        params = self.params[job.param_set & 3]
        result = run_job(self.memory, job, params, contexts=self.contexts, failed_addrs=failed_addrs, **errors)
        if result.legal:
            result.status |= outcome
            if write and not outcome & STATUS_ABORTED:
                write_outputs(self.memory, result.job, params, result)
        self.contexts = update_context(self.contexts, result.job, params, result.status)
        return result

    def abort_before_decision(self, job):
        """A job aborted from its resolution cycle to the cycle before its legality decision.

        Returns the job as resolved, its LAST_STATUS bits and its log entries.
        """
        params = self.params[job.param_set & 3]
        running = resolve_prior(job, params, self.contexts)
        status = aborted_status(running)
        log = [(LOG_CONTEXT_MISS, running.camera & 3, 0, running.tag)] if running.miss else []
        self.contexts = update_context(self.contexts, running, params, status)
        return running, status, log

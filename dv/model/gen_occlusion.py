# Occlusion sequences

import dataclasses

import numpy as np
from scipy import ndimage

# Frame times of a chained pair: t-2, t-1, t and t+1
TIMES = (-2, -1, 0, 1)


@dataclasses.dataclass
class Layers:
    width: int
    height: int
    depth: int
    frames: list
    foreground: np.ndarray
    visible_before: np.ndarray
    visible_after: np.ndarray
    boundary_distance: np.ndarray
    flow_u: np.ndarray
    flow_v: np.ndarray

    @property
    def disoccluded(self):
        """Pixels of frame t that frame t-1 does not show."""
        return ~self.visible_before

    @property
    def visible_all(self):
        """Pixels of frame t that frames t-1 and t+1 both show."""
        return self.visible_before & self.visible_after


def texture(shape, rng):
    image = np.zeros(shape)
    for sigma, weight in ((1.2, 0.35), (3.0, 0.45), (8.0, 0.8)):
        layer = ndimage.gaussian_filter(rng.standard_normal(shape), sigma)
        image += weight * layer / layer.std()
    image -= image.min()
    return image / max(image.max(), 1e-9)


def blob(size, rng, smooth):
    """A filled, irregular shape in a square of the given size, as 0 and 1."""
    yy, xx = np.mgrid[0:size, 0:size].astype(float)
    centre = (size - 1) / 2.0
    radius = np.hypot(yy - centre, xx - centre) / (0.42 * size)
    wobble = ndimage.gaussian_filter(rng.standard_normal((size, size)), smooth)
    wobble *= 0.25 / max(np.abs(wobble).max(), 1e-9)
    return (radius + wobble < 1.0).astype(float)


def sample(image, rows, cols, order):
    return ndimage.map_coordinates(image, [rows, cols], order=order, mode="constant", cval=0.0)


def make_layers(spec):
    """Four frames of a textured blob moving over a textured background at another velocity.

    The foreground is placed so that it covers frame t's position (fg_at) and moves by fg_shift
    per frame, the background by bg_shift. A pixel belongs to the foreground where the blob's
    sampled coverage is at least one half, and the same test decides what each frame shows.
    """
    W = spec["width"]
    H = spec["height"]
    depth = spec.get("depth", 8)
    full = 255.0 if depth == 8 else 4095.0
    rng = np.random.default_rng(spec.get("seed", 1))
    fg_shift = np.array(spec.get("fg_shift", [4.0, 2.5]), dtype=float)
    bg_shift = np.array(spec.get("bg_shift", [-0.5, 0.25]), dtype=float)
    size = spec.get("fg_size", 3 * min(W, H) // 5)
    fg_at = np.array(spec.get("fg_at", [(W - size) / 2.0, (H - size) / 2.0]), dtype=float)
    lo, hi = spec.get("range", [0.08, 0.92])

    # Draw the textures and the shape
    margin = 48 + int(np.ceil(4 * np.abs(bg_shift).max()))
    background = lo + (hi - lo) * texture((H + 2 * margin, W + 2 * margin), rng)
    foreground = lo + (hi - lo) * texture((size + 8, size + 8), rng)
    shape = np.zeros((size + 8, size + 8))
    shape[4:4 + size, 4:4 + size] = blob(size, rng, spec.get("smooth", 6.0))
    yy, xx = np.mgrid[0:H, 0:W].astype(float)

    def coverage(k, x, y):
        return sample(shape, y - fg_at[1] - k * fg_shift[1] + 4, x - fg_at[0] - k * fg_shift[0] + 4, 1)

    # Compose each frame from the two layers
    frames = []
    for k in TIMES:
        alpha = coverage(k, xx, yy)
        back = ndimage.map_coordinates(background, [yy - k * bg_shift[1] + margin, xx - k * bg_shift[0] + margin],
                                       order=3, mode="reflect")
        front = sample(foreground, yy - fg_at[1] - k * fg_shift[1] + 4, xx - fg_at[0] - k * fg_shift[0] + 4, 3)
        image = (alpha * front + (1.0 - alpha) * back) * full
        frames.append(np.clip(np.round(image), 0, full).astype(np.int64))

    # Find where frame t's points lie in t-1 and t+1, and whether those frames show them
    front_t = coverage(0, xx, yy) >= 0.5
    visible = []
    for k in (-1, 1):
        fx = np.where(front_t, xx + k * fg_shift[0], xx + k * bg_shift[0])
        fy = np.where(front_t, yy + k * fg_shift[1], yy + k * bg_shift[1])
        inside = (fx >= 0) & (fx <= W - 1) & (fy >= 0) & (fy <= H - 1)
        covered = coverage(k, fx, fy) >= 0.5
        visible.append(inside & (front_t | ~covered))

    # Measure each pixel's distance to the other layer in frame t
    distance = np.where(front_t, ndimage.distance_transform_edt(front_t), ndimage.distance_transform_edt(~front_t))
    flow_u = np.where(front_t, fg_shift[0], bg_shift[0])
    flow_v = np.where(front_t, fg_shift[1], bg_shift[1])
    return Layers(W, H, depth, frames, front_t, visible[0], visible[1], distance, flow_u, flow_v)

"""Bit-exact reference model of the Dittander-OFA flow algorithm (doc/algorithm.rst)."""

from dataclasses import dataclass, field

import numpy as np

FLOW_FRAC = 6
H_CLAMP_PX = 127
BINOMIAL = (1, 4, 6, 4, 1)
NORM_BITS = 15
RECIP_BITS = 45
OUT_X_BITS = 13
OUT_Y_BITS = 11
TILE_GRID = 8
PRIOR_BITS = 16

# round-half-up of 16*log2(1 + f/16)
LOG_TABLE = (0, 1, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 15)


@dataclass
class Config:
    width: int
    height: int
    levels: int = 4
    window_sel: int = 3
    iterations: int = 1
    input_12bit: bool = True
    median_en: bool = False
    conf_threshold: int = 0
    v_range: int = 31
    max_width: int = 1920
    max_levels: int = 4
    prior_enable: bool = False

    @property
    def window(self):
        return window_size(self.window_sel)

    def check(self):
        """Raise ValueError where the build or the frame is outside the specification's ranges."""
        limits = (
            ("max_width", self.max_width, 320, 3840),
            ("max_levels", self.max_levels, 2, 5),
            ("v_range", self.v_range, 7, 31),
            ("width", self.width, 16, self.max_width),
            ("height", self.height, 1, 4095),
            ("levels", self.levels, 1, self.max_levels),
            ("window_sel", self.window_sel, 0, 3),
            ("iterations", self.iterations, 1, 3),
            ("conf_threshold", self.conf_threshold, 0, 255),
        )
        for name, value, low, high in limits:
            if not low <= value <= high:
                raise ValueError(f"{name} {value} outside [{low}, {high}]")
        if self.prior_enable:
            coarsest = level_sizes(self.width, self.height, self.levels)[-1][0]
            if coarsest > prior_max_width(self.max_width, self.max_levels):
                raise ValueError(f"prior map of {coarsest} words per row over "
                                 f"{prior_max_width(self.max_width, self.max_levels)}")


@dataclass
class LevelResult:
    flow_x: np.ndarray
    flow_y: np.ndarray
    guess_x: np.ndarray
    guess_y: np.ndarray
    valid: np.ndarray
    conf: np.ndarray


@dataclass
class FrameResult:
    pyramid: list
    levels: list = field(default_factory=list)
    raw_words: np.ndarray = None
    words: np.ndarray = None
    valid_count: int = 0
    tile_x: np.ndarray = None
    tile_y: np.ndarray = None
    reference_ok: bool = False
    prior_used: bool = False
    prior_x: np.ndarray = None
    prior_y: np.ndarray = None

    @property
    def prior_words(self):
        """The prior map that the frame writes, or None without prior_enable."""
        if self.prior_x is None:
            return None
        return pack_prior(self.prior_x, self.prior_y)


def check_range(name, value, low, high):
    value = np.asarray(value)
    if value.size and (value.min() < low or value.max() > high):
        raise OverflowError(f"{name} outside [{low}, {high}]: [{value.min()}, {value.max()}]")


def window_size(window_sel):
    return 5 + 2 * int(window_sel)


def level_sizes(width, height, levels):
    sizes = [(int(width), int(height))]
    for _ in range(1, levels):
        w, h = sizes[-1]
        sizes.append(((w + 1) // 2, (h + 1) // 2))
    return sizes


def flow_clamps(level, v_range):
    return (H_CLAMP_PX << FLOW_FRAC) >> level, (v_range << FLOW_FRAC) >> level


def prior_max_width(max_width, max_levels):
    return -(-int(max_width) // (1 << (int(max_levels) - 1)))


def normalize(tdata, bits):
    tdata = np.asarray(tdata, dtype=np.int64)
    if bits == 12:
        return tdata & 0xFFF
    if bits == 8:
        return (tdata & 0xFF) << 4
    raise ValueError("bits must be 8 or 12")


def msb(value):
    """Index of the leading one (floor log2) of non-negative integers; msb(0) = 0."""
    value = np.asarray(value, dtype=np.int64)
    result = np.zeros(value.shape, dtype=np.int64)
    for step in (32, 16, 8, 4, 2, 1):
        high = (value >> (result + step)) != 0
        result = result + step * high
    return result


# pyramid

def decimate(image):
    image = np.asarray(image, dtype=np.int64)
    height, width = image.shape
    out_w, out_h = (width + 1) // 2, (height + 1) // 2
    cols = np.arange(out_w) * 2
    rows = np.arange(out_h) * 2
    horizontal = np.zeros((height, out_w), dtype=np.int64)
    for tap, weight in zip(range(-2, 3), BINOMIAL):
        horizontal += weight * image[:, np.clip(cols + tap, 0, width - 1)]
    total = np.zeros((out_h, out_w), dtype=np.int64)
    for tap, weight in zip(range(-2, 3), BINOMIAL):
        total += weight * horizontal[np.clip(rows + tap, 0, height - 1), :]
    return (total + 128) >> 8


def pyramid(frame, levels, bits=12):
    """Level images of a raw frame (tdata values, height x width), level 0 first."""
    images = [normalize(frame, bits)]
    for _ in range(1, levels):
        images.append(decimate(images[-1]))
    return images


# gradients and tensor

def gradients(image):
    image = np.asarray(image, dtype=np.int64)
    height, width = image.shape
    x = np.arange(width)
    y = np.arange(height)
    ix = image[:, np.minimum(x + 1, width - 1)] - image[:, np.maximum(x - 1, 0)]
    iy = image[np.minimum(y + 1, height - 1), :] - image[np.maximum(y - 1, 0), :]
    return ix, iy


def window_sum(values, window):
    """Sum over a window x window neighbourhood with clamped (replicated) coordinates."""
    half = (window - 1) // 2
    padded = np.pad(np.asarray(values, dtype=np.int64), half, mode="edge")
    acc = np.cumsum(padded, axis=0)
    acc = np.concatenate([np.zeros((1, acc.shape[1]), dtype=np.int64), acc], axis=0)
    rows = acc[window:, :] - acc[:-window, :]
    acc = np.cumsum(rows, axis=1)
    acc = np.concatenate([np.zeros((acc.shape[0], 1), dtype=np.int64), acc], axis=1)
    return acc[:, window:] - acc[:, :-window]


def tensor(ix, iy, window):
    ix = np.asarray(ix, dtype=np.int64)
    iy = np.asarray(iy, dtype=np.int64)
    gxx = window_sum(ix * ix, window)
    gxy = window_sum(ix * iy, window)
    gyy = window_sum(iy * iy, window)
    check_range("Gxx", gxx, 0, (1 << 31) - 1)
    check_range("Gyy", gyy, 0, (1 << 31) - 1)
    check_range("Gxy", gxy, -(1 << 31), (1 << 31) - 1)
    return gxx, gxy, gyy


def det(gxx, gxy, gyy):
    gxx = np.asarray(gxx, dtype=np.int64)
    gxy = np.asarray(gxy, dtype=np.int64)
    gyy = np.asarray(gyy, dtype=np.int64)
    value = gxx * gyy - gxy * gxy
    check_range("det", value, 0, (1 << 63) - 1)
    return value


def trace(gxx, gyy):
    value = np.asarray(gxx, dtype=np.int64) + np.asarray(gyy, dtype=np.int64)
    check_range("trace", value, 0, (1 << 32) - 1)
    return value


def log_compress(value):
    """16*msb + LOG_TABLE[4 bits below the leading one], for value > 0."""
    value = np.asarray(value, dtype=np.int64)
    top = msb(value)
    shift_down = np.maximum(top - 4, 0)
    shift_up = np.maximum(4 - top, 0)
    fraction = ((value >> shift_down) << shift_up) & 15
    return 16 * top + np.asarray(LOG_TABLE, dtype=np.int64)[fraction]


def confidence(det_value, trace_value):
    det_value = np.asarray(det_value, dtype=np.int64)
    trace_value = np.asarray(trace_value, dtype=np.int64)
    usable = (det_value > 0) & (trace_value > 0)
    safe_det = np.where(usable, det_value, 1)
    safe_trace = np.where(usable, trace_value, 1)
    conf = 1 + ((log_compress(safe_det) - log_compress(safe_trace) + 512) >> 2)
    conf = np.clip(conf, 1, 255)
    return np.where(usable, conf, 0)


# solver

@dataclass
class GSide:
    a: np.ndarray
    b: np.ndarray
    c: np.ndarray
    shift_g: np.ndarray
    det_n: np.ndarray
    shift_d: np.ndarray
    recip: np.ndarray
    singular: np.ndarray


def solve_g_side(gxx, gxy, gyy):
    gxx = np.asarray(gxx, dtype=np.int64)
    gxy = np.asarray(gxy, dtype=np.int64)
    gyy = np.asarray(gyy, dtype=np.int64)
    shift_g = np.maximum(msb(np.maximum(gxx, gyy)) - (NORM_BITS - 1), 0)
    a = gxx >> shift_g
    c = gyy >> shift_g
    b = gxy >> shift_g
    check_range("a", a, 0, (1 << NORM_BITS) - 1)
    check_range("c", c, 0, (1 << NORM_BITS) - 1)
    check_range("b", b, -(1 << NORM_BITS), (1 << NORM_BITS) - 1)
    det_n = a * c - b * b
    check_range("det_n", det_n, -(1 << 31), (1 << 31) - 1)
    singular = det_n <= 0
    positive = np.where(singular, 1, det_n)
    shift_d = 30 - msb(positive)
    normalized = positive << shift_d
    check_range("dn", normalized, 1 << 30, (1 << 31) - 1)
    recip = (np.int64(1) << RECIP_BITS) // normalized
    check_range("R", recip, 1 << 14, 1 << 15)
    shift_d = np.where(singular, 0, shift_d)
    recip = np.where(singular, 0, recip)
    return GSide(a, b, c, shift_g, det_n, shift_d, recip, singular)


def shift_round(product, exponent):
    """product * 2^exponent, rounded half up where exponent < 0."""
    product = np.asarray(product, dtype=np.int64)
    exponent = np.asarray(exponent, dtype=np.int64)
    right = np.maximum(-exponent, 1)
    rounded = (product + (np.int64(1) << (right - 1))) >> right
    left = np.maximum(exponent, 0)
    return np.where(exponent < 0, rounded, product << left)


def solve_b_side(g_side, bx, by, d, level, v_range):
    """Flow after one iteration, (dx, dy) in 1/64 px; singular pixels keep d."""
    bx = np.asarray(bx, dtype=np.int64)
    by = np.asarray(by, dtype=np.int64)
    dx, dy = (np.asarray(v, dtype=np.int64) for v in d)
    check_range("bx", bx, -(1 << 31), (1 << 31) - 1)
    check_range("by", by, -(1 << 31), (1 << 31) - 1)
    shift_b = np.maximum(msb(np.maximum(np.abs(bx), np.abs(by))) - (NORM_BITS - 1), 0)
    bxn = bx >> shift_b
    byn = by >> shift_b
    check_range("bxn", bxn, -(1 << NORM_BITS), (1 << NORM_BITS) - 1)
    check_range("byn", byn, -(1 << NORM_BITS), (1 << NORM_BITS) - 1)
    nu = g_side.c * bxn - g_side.b * byn
    nv = g_side.a * byn - g_side.b * bxn
    check_range("nu", nu, -(1 << 31), (1 << 31) - 1)
    check_range("nv", nv, -(1 << 31), (1 << 31) - 1)
    exponent = shift_b - g_side.shift_g + g_side.shift_d + FLOW_FRAC - RECIP_BITS
    du = shift_round(nu * g_side.recip, exponent)
    dv = shift_round(nv * g_side.recip, exponent)
    clamp_x, clamp_y = flow_clamps(level, v_range)
    new_x = np.clip(dx + du, -clamp_x, clamp_x)
    new_y = np.clip(dy + dv, -clamp_y, clamp_y)
    return np.where(g_side.singular, dx, new_x), np.where(g_side.singular, dy, new_y)


# warp

def bilinear(image, xi, yi, fx, fy):
    """Jw at integer sample (xi, yi) and fraction (fx, fy) in 1/64, coordinates clamped."""
    height, width = image.shape
    flat = image.ravel()
    x0 = np.clip(xi, 0, width - 1)
    x1 = np.clip(xi + 1, 0, width - 1)
    row0 = np.clip(yi, 0, height - 1) * width
    row1 = np.clip(yi + 1, 0, height - 1) * width
    gx = 64 - fx
    gy = 64 - fy
    total = (gx * gy * flat[row0 + x0] + fx * gy * flat[row0 + x1]
             + gx * fy * flat[row1 + x0] + fx * fy * flat[row1 + x1])
    return (total + 2048) >> 12


def warp_b(image, ix, iy, search, x, y, d, window):
    """b vector (bx, by) of pixels (x, y) at flow d = (dx, dy) in 1/64 px."""
    image = np.asarray(image, dtype=np.int64)
    search = np.asarray(search, dtype=np.int64)
    height, width = image.shape
    x = np.asarray(x, dtype=np.int64)
    y = np.asarray(y, dtype=np.int64)
    dx, dy = (np.broadcast_to(np.asarray(v, dtype=np.int64), x.shape) for v in d)
    half = (window - 1) // 2
    bx = np.zeros(x.shape, dtype=np.int64)
    by = np.zeros(x.shape, dtype=np.int64)
    for offset_y in range(-half, half + 1):
        tap_y = y + offset_y
        row = np.clip(tap_y, 0, height - 1)
        py = 64 * tap_y + dy
        yi = py >> FLOW_FRAC
        fy = py & 63
        for offset_x in range(-half, half + 1):
            tap_x = x + offset_x
            col = np.clip(tap_x, 0, width - 1)
            px = 64 * tap_x + dx
            warped = bilinear(search, px >> FLOW_FRAC, yi, px & 63, fy)
            temporal = image[row, col] - warped
            bx += ix[row, col] * temporal
            by += iy[row, col] * temporal
    check_range("bx", bx, -(1 << 31), (1 << 31) - 1)
    check_range("by", by, -(1 << 31), (1 << 31) - 1)
    return bx, by


def warp_b_level(image, ix, iy, search, d, window):
    """warp_b for every pixel of a level, using sliced templates for speed."""
    image = np.asarray(image, dtype=np.int64)
    height, width = image.shape
    half = (window - 1) // 2
    dx = np.asarray(d[0], dtype=np.int64)
    dy = np.asarray(d[1], dtype=np.int64)
    y, x = np.mgrid[0:height, 0:width]
    image_pad = np.pad(image, half, mode="edge")
    ix_pad = np.pad(np.asarray(ix, dtype=np.int64), half, mode="edge")
    iy_pad = np.pad(np.asarray(iy, dtype=np.int64), half, mode="edge")
    fx = dx & 63
    fy = dy & 63
    base_x = x + (dx >> FLOW_FRAC)
    base_y = y + (dy >> FLOW_FRAC)
    flat = np.asarray(search, dtype=np.int64).ravel()
    weights = ((64 - fx) * (64 - fy), fx * (64 - fy), (64 - fx) * fy, fx * fy)
    bx = np.zeros((height, width), dtype=np.int64)
    by = np.zeros((height, width), dtype=np.int64)
    for offset_y in range(-half, half + 1):
        row0 = np.clip(base_y + offset_y, 0, height - 1) * width
        row1 = np.clip(base_y + offset_y + 1, 0, height - 1) * width
        for offset_x in range(-half, half + 1):
            col0 = np.clip(base_x + offset_x, 0, width - 1)
            col1 = np.clip(base_x + offset_x + 1, 0, width - 1)
            total = (weights[0] * flat[row0 + col0] + weights[1] * flat[row0 + col1]
                     + weights[2] * flat[row1 + col0] + weights[3] * flat[row1 + col1])
            warped = (total + 2048) >> 12
            rows = slice(half + offset_y, half + offset_y + height)
            cols = slice(half + offset_x, half + offset_x + width)
            temporal = image_pad[rows, cols] - warped
            bx += ix_pad[rows, cols] * temporal
            by += iy_pad[rows, cols] * temporal
    check_range("bx", bx, -(1 << 31), (1 << 31) - 1)
    check_range("by", by, -(1 << 31), (1 << 31) - 1)
    return bx, by


# pyramid levels

def upsample_guess(flow_x, flow_y, width, height):
    """2x bilinear guess at the next finer level, width x height, in its 1/64 px."""
    coarse_h, coarse_w = flow_x.shape
    x = np.arange(width)
    y = np.arange(height)
    x0 = x >> 1
    x1 = np.minimum((x + 1) >> 1, coarse_w - 1)
    y0 = y >> 1
    y1 = np.minimum((y + 1) >> 1, coarse_h - 1)
    result = []
    for flow in (np.asarray(flow_x, dtype=np.int64), np.asarray(flow_y, dtype=np.int64)):
        total = (flow[np.ix_(y0, x0)] + flow[np.ix_(y0, x1)]
                 + flow[np.ix_(y1, x0)] + flow[np.ix_(y1, x1)])
        result.append((total + 1) >> 1)
    return result[0], result[1]


def validity(g_side, conf, conf_threshold, reference_ok=True):
    """A threshold of 0 acts as 1, because a rank-1 G can have det = 0 but det_n > 0."""
    threshold = max(int(conf_threshold), 1)
    return (~g_side.singular) & (np.asarray(conf) >= threshold) & bool(reference_ok)


def flow_level(image, search, guess, cfg, level, reference_ok=True):
    """Flow of one level after K iterations, starting from guess (1/64 px)."""
    window = cfg.window
    ix, iy = gradients(image)
    gxx, gxy, gyy = tensor(ix, iy, window)
    conf = confidence(det(gxx, gxy, gyy), trace(gxx, gyy))
    g_side = solve_g_side(gxx, gxy, gyy)
    valid = validity(g_side, conf, cfg.conf_threshold, reference_ok)
    guess_x = np.asarray(guess[0], dtype=np.int64)
    guess_y = np.asarray(guess[1], dtype=np.int64)
    dx, dy = guess_x, guess_y
    if valid.any():
        for _ in range(cfg.iterations):
            bx, by = warp_b_level(image, ix, iy, search, (dx, dy), window)
            new_x, new_y = solve_b_side(g_side, bx, by, (dx, dy), level, cfg.v_range)
            dx = np.where(valid, new_x, dx)
            dy = np.where(valid, new_y, dy)
    return LevelResult(dx, dy, guess_x, guess_y, valid, conf)


# output words

def output_flow(d):
    """Motion from the previous frame to this one in 1/32 px, rounded half up."""
    return (-np.asarray(d, dtype=np.int64) + 1) >> 1


def pack_words(out_x, out_y, conf):
    out_x = np.asarray(out_x, dtype=np.int64)
    out_y = np.asarray(out_y, dtype=np.int64)
    check_range("out_x", out_x, -(1 << (OUT_X_BITS - 1)), (1 << (OUT_X_BITS - 1)) - 1)
    check_range("out_y", out_y, -(1 << (OUT_Y_BITS - 1)), (1 << (OUT_Y_BITS - 1)) - 1)
    word = ((np.asarray(conf, dtype=np.int64) & 0xFF) << 24
            | (out_y & ((1 << OUT_Y_BITS) - 1)) << OUT_X_BITS
            | (out_x & ((1 << OUT_X_BITS) - 1)))
    return word.astype(np.uint32)


def unpack_words(words):
    words = np.asarray(words, dtype=np.int64)
    out_x = words & ((1 << OUT_X_BITS) - 1)
    out_x = out_x - ((out_x >> (OUT_X_BITS - 1)) << OUT_X_BITS)
    out_y = (words >> OUT_X_BITS) & ((1 << OUT_Y_BITS) - 1)
    out_y = out_y - ((out_y >> (OUT_Y_BITS - 1)) << OUT_Y_BITS)
    conf = (words >> 24) & 0xFF
    return out_x, out_y, conf


def median3x3(words):
    """Lower median per component over the valid in-frame 3x3 neighbours of valid words."""
    out_x, out_y, conf = unpack_words(words)
    height, width = conf.shape
    valid = conf != 0
    sentinel = 1 << 20
    stacks = []
    for component in (out_x, out_y):
        padded = np.pad(np.where(valid, component, sentinel), 1, constant_values=sentinel)
        stack = np.stack([padded[1 + oy:1 + oy + height, 1 + ox:1 + ox + width]
                          for oy in (-1, 0, 1) for ox in (-1, 0, 1)])
        stacks.append(np.sort(stack, axis=0))
    valid_pad = np.pad(valid, 1, constant_values=False)
    count = sum(valid_pad[1 + oy:1 + oy + height, 1 + ox:1 + ox + width].astype(np.int64)
                for oy in (-1, 0, 1) for ox in (-1, 0, 1))
    index = np.maximum(count - 1, 0) >> 1
    med_x = np.take_along_axis(stacks[0], index[None], axis=0)[0]
    med_y = np.take_along_axis(stacks[1], index[None], axis=0)[0]
    filtered = pack_words(np.where(valid, med_x, out_x), np.where(valid, med_y, out_y), conf)
    return filtered


def tile_index(size):
    return (TILE_GRID * np.arange(size)) // size


def stats(words, grid_height=None):
    """Valid count and 8x8 tile means (x, y) of the valid words, 1/32 px, round half up.

    Tile rows follow grid_height, the configured height, which a truncated frame keeps.
    """
    out_x, out_y, conf = unpack_words(words)
    height, width = conf.shape
    valid = conf != 0
    tile_col = tile_index(width)
    tile_row = tile_index(grid_height or height)[:height]
    tile = tile_row[:, None] * TILE_GRID + tile_col[None, :]
    count = np.bincount(tile[valid], minlength=TILE_GRID * TILE_GRID).astype(np.int64)
    means = []
    for component in (out_x, out_y):
        total = np.zeros(TILE_GRID * TILE_GRID, dtype=np.int64)
        np.add.at(total, tile[valid], component[valid])
        mean = (2 * total + count) // np.maximum(2 * count, 1)
        means.append(np.where(count > 0, mean, 0).reshape(TILE_GRID, TILE_GRID))
    return int(valid.sum()), means[0], means[1]


# prior map

def pack_prior(prior_x, prior_y):
    prior_x = np.asarray(prior_x, dtype=np.int64)
    prior_y = np.asarray(prior_y, dtype=np.int64)
    limit = 1 << (PRIOR_BITS - 1)
    check_range("prior x", prior_x, -limit, limit - 1)
    check_range("prior y", prior_y, -limit, limit - 1)
    mask = (1 << PRIOR_BITS) - 1
    return ((prior_y & mask) << PRIOR_BITS | (prior_x & mask)).astype(np.uint32)


def unpack_prior(words):
    words = np.asarray(words, dtype=np.int64)
    mask = (1 << PRIOR_BITS) - 1
    prior_x = words & mask
    prior_y = (words >> PRIOR_BITS) & mask
    sign = 1 << (PRIOR_BITS - 1)
    return (prior_x ^ sign) - sign, (prior_y ^ sign) - sign


def prior_map(level_result):
    """Final coarsest-level flow of the valid pixels, zero elsewhere."""
    return (np.where(level_result.valid, level_result.flow_x, 0),
            np.where(level_result.valid, level_result.flow_y, 0))


def uses_prior(cfg, reference_ok, previous):
    """Whether a frame starts its coarsest level from the map of the frame before.

    previous is the result of the frame before, which the caller sets to None wherever the
    reference is lost. Geometry and layout equality are part of reference_ok.
    """
    return bool(cfg.prior_enable and reference_ok and previous is not None
                and previous.prior_x is not None and previous.reference_ok)


# frames

def flow_frame(frame, search_pyramid, cfg, prior=None):
    """Run one frame; search_pyramid is the previous frame's pyramid or None, and prior is
    the result of the frame before when this frame uses its prior map."""
    cfg.check()
    bits = 12 if cfg.input_12bit else 8
    images = pyramid(frame, cfg.levels, bits)
    sizes = level_sizes(cfg.width, cfg.height, cfg.levels)
    reference_ok = search_pyramid is not None
    if prior is not None and not uses_prior(cfg, reference_ok, prior):
        raise ValueError("the frame does not qualify for the prior map")
    result = FrameResult(pyramid=images, levels=[None] * cfg.levels, reference_ok=reference_ok,
                         prior_used=prior is not None)
    guess = None
    for level in reversed(range(cfg.levels)):
        width, height = sizes[level]
        if guess is None and prior is not None:
            # a truncated frame reads only the rows of the map that it has itself, and a
            # word that the engine did not write is clamped to the level's range
            clamp_x, clamp_y = flow_clamps(level, cfg.v_range)
            guess = (np.clip(prior.prior_x[:height, :width], -clamp_x, clamp_x),
                     np.clip(prior.prior_y[:height, :width], -clamp_y, clamp_y))
        elif guess is None:
            guess = (np.zeros((height, width), dtype=np.int64),) * 2
        # a truncated frame reads only the rows of the reference that it has itself
        search = search_pyramid[level][:height, :width] if reference_ok else images[level]
        level_result = flow_level(images[level], search, guess, cfg, level, reference_ok)
        result.levels[level] = level_result
        if level == cfg.levels - 1 and cfg.prior_enable:
            result.prior_x, result.prior_y = prior_map(level_result)
        if level > 0:
            guess = upsample_guess(level_result.flow_x, level_result.flow_y, *sizes[level - 1])
    finest = result.levels[0]
    conf = np.where(finest.valid, finest.conf, 0)
    result.raw_words = pack_words(output_flow(finest.flow_x), output_flow(finest.flow_y), conf)
    result.words = median3x3(result.raw_words) if cfg.median_en else result.raw_words
    result.valid_count, result.tile_x, result.tile_y = stats(result.words)
    return result


def flow_sequence(frames, cfg, reference=None, previous=None):
    """Run frames in order; the first one uses reference (a pyramid) or has none, and
    previous (a frame result) for its prior map."""
    results = []
    for frame in frames:
        prior = previous if uses_prior(cfg, reference is not None, previous) else None
        result = flow_frame(frame, reference, cfg, prior)
        results.append(result)
        reference = result.pyramid
        previous = result
    return results

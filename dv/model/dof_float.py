"""Float64 model of the flow algorithm, with the fixed-point rounding left out."""

import numpy as np
from scipy import ndimage

import dof_model as fixed

BINOMIAL = np.array(fixed.BINOMIAL, dtype=np.float64) / 16.0


def decimate(image):
    height, width = image.shape
    cols = np.arange((width + 1) // 2) * 2
    rows = np.arange((height + 1) // 2) * 2
    horizontal = sum(weight * image[:, np.clip(cols + tap, 0, width - 1)]
                     for tap, weight in zip(range(-2, 3), BINOMIAL))
    return sum(weight * horizontal[np.clip(rows + tap, 0, height - 1), :]
               for tap, weight in zip(range(-2, 3), BINOMIAL))


def pyramid(frame, levels, bits=12):
    images = [fixed.normalize(frame, bits).astype(np.float64)]
    for _ in range(1, levels):
        images.append(decimate(images[-1]))
    return images


def gradients(image):
    height, width = image.shape
    x = np.arange(width)
    y = np.arange(height)
    ix = image[:, np.minimum(x + 1, width - 1)] - image[:, np.maximum(x - 1, 0)]
    iy = image[np.minimum(y + 1, height - 1), :] - image[np.maximum(y - 1, 0), :]
    return ix, iy


def window_sum(values, window):
    half = (window - 1) // 2
    padded = np.pad(values, half, mode="edge")
    height, width = values.shape
    total = np.zeros_like(values)
    for v in range(window):
        for u in range(window):
            total += padded[v:v + height, u:u + width]
    return total


def confidence(det_value, trace_value):
    usable = (det_value > 0) & (trace_value > 0)
    ratio = np.where(usable, det_value, 1.0) / np.where(usable, trace_value, 1.0)
    conf = np.clip(np.floor(1 + (16 * np.log2(ratio) + 512) / 4), 1, 255)
    return np.where(usable, conf, 0)


def warp_b(image, ix, iy, search, flow_x, flow_y, window):
    """b at flow (px) for every pixel; J read with scipy bilinear and edge replication."""
    height, width = image.shape
    half = (window - 1) // 2
    y, x = np.mgrid[0:height, 0:width].astype(np.float64)
    image_pad = np.pad(image, half, mode="edge")
    ix_pad = np.pad(ix, half, mode="edge")
    iy_pad = np.pad(iy, half, mode="edge")
    bx = np.zeros((height, width))
    by = np.zeros((height, width))
    for v in range(-half, half + 1):
        for u in range(-half, half + 1):
            coords = np.stack([y + v + flow_y, x + u + flow_x])
            warped = ndimage.map_coordinates(search, coords, order=1, mode="nearest")
            rows = slice(half + v, half + v + height)
            cols = slice(half + u, half + u + width)
            temporal = image_pad[rows, cols] - warped
            bx += ix_pad[rows, cols] * temporal
            by += iy_pad[rows, cols] * temporal
    return bx, by


def upsample_guess(flow, width, height):
    coarse_h, coarse_w = flow.shape
    x = np.arange(width)
    y = np.arange(height)
    x0, x1 = x >> 1, np.minimum((x + 1) >> 1, coarse_w - 1)
    y0, y1 = y >> 1, np.minimum((y + 1) >> 1, coarse_h - 1)
    return (flow[np.ix_(y0, x0)] + flow[np.ix_(y0, x1)]
            + flow[np.ix_(y1, x0)] + flow[np.ix_(y1, x1)]) / 2.0


def flow_level(image, search, guess, cfg, level, reference_ok=True):
    window = cfg.window
    ix, iy = gradients(image)
    gxx = window_sum(ix * ix, window)
    gxy = window_sum(ix * iy, window)
    gyy = window_sum(iy * iy, window)
    det = gxx * gyy - gxy * gxy
    conf = confidence(det, gxx + gyy)
    valid = (det > 0) & (conf >= max(cfg.conf_threshold, 1)) & bool(reference_ok)
    safe_det = np.where(valid, det, 1.0)
    clamp_x, clamp_y = (c / 64.0 for c in fixed.flow_clamps(level, cfg.v_range))
    flow_x, flow_y = guess
    if valid.any():
        for _ in range(cfg.iterations):
            bx, by = warp_b(image, ix, iy, search, flow_x, flow_y, window)
            du = (gyy * bx - gxy * by) / safe_det
            dv = (gxx * by - gxy * bx) / safe_det
            flow_x = np.where(valid, np.clip(flow_x + du, -clamp_x, clamp_x), flow_x)
            flow_y = np.where(valid, np.clip(flow_y + dv, -clamp_y, clamp_y), flow_y)
    return flow_x, flow_y, valid, conf


def median3x3(motion_x, motion_y, valid):
    height, width = valid.shape
    valid_pad = np.pad(valid, 1, constant_values=False)
    count = sum(valid_pad[1 + v:1 + v + height, 1 + u:1 + u + width].astype(int)
                for v in (-1, 0, 1) for u in (-1, 0, 1))
    index = np.maximum(count - 1, 0) >> 1
    result = []
    for component in (motion_x, motion_y):
        padded = np.pad(np.where(valid, component, np.inf), 1, constant_values=np.inf)
        stack = np.sort(np.stack([padded[1 + v:1 + v + height, 1 + u:1 + u + width]
                                  for v in (-1, 0, 1) for u in (-1, 0, 1)]), axis=0)
        median = np.take_along_axis(stack, index[None], axis=0)[0]
        result.append(np.where(valid, median, component))
    return result


def flow_frame(frame, search_pyramid, cfg):
    """Motion (px, previous to current frame), validity and confidence at level 0."""
    return flow_frame_prior(frame, search_pyramid, cfg)[:5]


def flow_frame_prior(frame, search_pyramid, cfg, prior=None):
    """flow_frame with the prior map: prior is the map (x, y) in px of the coarsest level that
    this frame starts from, or None. The map that the frame writes comes last, or None
    without prior_enable."""
    bits = 12 if cfg.input_12bit else 8
    images = pyramid(frame, cfg.levels, bits)
    sizes = fixed.level_sizes(cfg.width, cfg.height, cfg.levels)
    reference_ok = search_pyramid is not None
    guess = None
    written = None
    for level in reversed(range(cfg.levels)):
        width, height = sizes[level]
        if guess is None and prior is not None:
            clamp_x, clamp_y = (c / 64.0 for c in fixed.flow_clamps(level, cfg.v_range))
            guess = (np.clip(prior[0][:height, :width], -clamp_x, clamp_x),
                     np.clip(prior[1][:height, :width], -clamp_y, clamp_y))
        elif guess is None:
            guess = (np.zeros((height, width)), np.zeros((height, width)))
        search = search_pyramid[level][:height, :width] if reference_ok else images[level]
        flow_x, flow_y, valid, conf = flow_level(images[level], search, guess, cfg, level,
                                                 reference_ok)
        if level == cfg.levels - 1 and cfg.prior_enable:
            written = (np.where(valid, flow_x, 0.0), np.where(valid, flow_y, 0.0))
        if level > 0:
            guess = tuple(upsample_guess(f, *sizes[level - 1]) for f in (flow_x, flow_y))
    motion_x, motion_y = -flow_x, -flow_y
    if cfg.median_en:
        motion_x, motion_y = median3x3(motion_x, motion_y, valid)
    return images, motion_x, motion_y, valid, conf, written


def angular_error(motion_x, motion_y, true_x, true_y):
    """Angle in degrees between (u, v, 1) vectors."""
    dot = motion_x * true_x + motion_y * true_y + 1.0
    norm = np.sqrt((motion_x ** 2 + motion_y ** 2 + 1.0) * (true_x ** 2 + true_y ** 2 + 1.0))
    return np.degrees(np.arccos(np.clip(dot / norm, -1.0, 1.0)))


"""Synthetic scenes with known motion, rendered with scipy.ndimage."""

import math

import numpy as np
from scipy import ndimage

FULL_WIDTH = 1920


def texture(height, width, rng, scale):
    """Noise over five octaves with amplitude growing with scale, as in natural images."""
    noise = np.zeros((height, width))
    for sigma in (1.2, 3.0, 8.0 * scale, 20.0 * scale, 50.0 * scale):
        sigma = max(sigma, 1.2)
        layer = ndimage.gaussian_filter(rng.standard_normal((height, width)), sigma, mode="wrap")
        noise += sigma * layer / layer.std()
    return 0.5 + 0.16 * noise / noise.std()


class Scene:
    """Frame t samples texture coordinates source(t, x, y); motion is previous -> current."""

    margin = 160

    def __init__(self, width, height, seed, texture_scale=None):
        self.width = width
        self.height = height
        self.scale = width / FULL_WIDTH
        self.texture_scale = self.scale if texture_scale is None else texture_scale
        self.rng = np.random.default_rng(seed)
        self.texture = texture(height + 2 * self.margin, width + 2 * self.margin, self.rng,
                               self.texture_scale)

    def grid(self):
        y, x = np.mgrid[0:self.height, 0:self.width].astype(np.float64)
        return x, y

    def sample(self, image, tex_x, tex_y):
        coords = np.stack([tex_y + self.margin, tex_x + self.margin])
        return ndimage.map_coordinates(image, coords, order=3, mode="mirror")

    def render(self, t):
        x, y = self.grid()
        tex_x, tex_y = self.source(t, x, y)
        return self.sample(self.texture, tex_x, tex_y)

    def motion(self, t):
        x, y = self.grid()
        prev_x, prev_y = self.previous(t, x, y)
        return x - prev_x, y - prev_y


class Translate(Scene):
    def __init__(self, width, height, seed, velocity=(37.3, -12.6), texture_scale=None):
        super().__init__(width, height, seed, texture_scale)
        self.velocity = (velocity[0] * self.scale, velocity[1] * self.scale)

    def source(self, t, x, y):
        return x - t * self.velocity[0], y - t * self.velocity[1]

    def previous(self, t, x, y):
        return x - self.velocity[0], y - self.velocity[1]


class Rotate(Scene):
    def __init__(self, width, height, seed, degrees=1.0, texture_scale=None):
        super().__init__(width, height, seed, texture_scale)
        self.angle = math.radians(degrees)
        self.centre = ((width - 1) / 2, (height - 1) / 2)

    def rotate(self, angle, x, y):
        cx, cy = self.centre
        cos, sin = math.cos(angle), math.sin(angle)
        return cx + cos * (x - cx) - sin * (y - cy), cy + sin * (x - cx) + cos * (y - cy)

    def source(self, t, x, y):
        return self.rotate(-t * self.angle, x, y)

    def previous(self, t, x, y):
        return self.rotate(-self.angle, x, y)


class Zoom(Scene):
    def __init__(self, width, height, seed, factor=1.03):
        super().__init__(width, height, seed)
        self.factor = factor
        self.centre = ((width - 1) / 2, (height - 1) / 2)

    def source(self, t, x, y):
        cx, cy = self.centre
        return cx + (x - cx) / self.factor ** t, cy + (y - cy) / self.factor ** t

    def previous(self, t, x, y):
        return self.source(1, x, y)


class TwoObject(Scene):
    """A textured ellipse moving over a background that moves differently."""

    def __init__(self, width, height, seed, background=(-18.0, 6.0), foreground=(52.0, -17.0),
                 texture_scale=None):
        super().__init__(width, height, seed, texture_scale)
        self.background = (background[0] * self.scale, background[1] * self.scale)
        self.foreground = (foreground[0] * self.scale, foreground[1] * self.scale)
        self.object_texture = texture(*self.texture.shape, self.rng, self.texture_scale)
        self.centre = (0.4 * width, 0.55 * height)
        self.radii = (0.22 * width, 0.3 * height)

    def inside(self, t, x, y):
        ox = x - t * self.foreground[0] - self.centre[0]
        oy = y - t * self.foreground[1] - self.centre[1]
        return (ox / self.radii[0]) ** 2 + (oy / self.radii[1]) ** 2 <= 1.0

    def render(self, t):
        x, y = self.grid()
        back = self.sample(self.texture, x - t * self.background[0], y - t * self.background[1])
        fore = self.sample(self.object_texture, x - t * self.foreground[0],
                           y - t * self.foreground[1])
        return np.where(self.inside(t, x, y), fore, back)

    def previous(self, t, x, y):
        inside = self.inside(t, x, y)
        vx = np.where(inside, self.foreground[0], self.background[0])
        vy = np.where(inside, self.foreground[1], self.background[1])
        return x - vx, y - vy


class Stripes(Translate):
    """Texture that varies along one direction only, so G is singular or nearly so."""

    def __init__(self, width, height, seed, velocity=(30.0, 10.0), degrees=30.0):
        super().__init__(width, height, seed, velocity)
        angle = math.radians(degrees)
        rows, cols = self.texture.shape
        y, x = np.mgrid[0:rows, 0:cols].astype(np.float64)
        along = x * math.cos(angle) + y * math.sin(angle)
        profile = self.texture[rows // 2, :]
        self.texture = np.interp(along, np.arange(cols), profile, period=cols)


class Flat(Translate):
    def __init__(self, width, height, seed):
        super().__init__(width, height, seed)
        self.texture = np.full(self.texture.shape, 0.47)


class Checkerboard(Scene):
    """Full-scale 2x2 checkerboard, then shifted by one column, then inverted."""

    def render(self, t):
        x, y = self.grid()
        shift = 0 if t == 0 else 1
        board = ((x.astype(int) + shift) // 2 + y.astype(int) // 2) % 2
        if t >= 2:
            board = 1 - board
        return board.astype(np.float64)

    def motion(self, t):
        x, _ = self.grid()
        return np.full(x.shape, np.nan), np.full(x.shape, np.nan)


def whole_pixels(velocity, scale):
    return tuple(int(round(speed * scale)) for speed in velocity)


class Blocks(Scene):
    """Random square blocks at 0 and full scale, moving by whole pixels."""

    def __init__(self, width, height, seed, velocity=(90.0, -60.0), block=2):
        super().__init__(width, height, seed)
        self.velocity = whole_pixels(velocity, self.scale)
        rows = (height + 2 * self.margin) // block + 1
        cols = (width + 2 * self.margin) // block + 1
        self.cells = self.rng.integers(0, 2, (rows, cols)).astype(np.float64)
        self.block = block

    def render(self, t):
        x, y = self.grid()
        col = (x.astype(int) - t * self.velocity[0] + self.margin) // self.block
        row = (y.astype(int) - t * self.velocity[1] + self.margin) // self.block
        rows, cols = self.cells.shape
        return self.cells[row % rows, col % cols]

    def previous(self, t, x, y):
        return x - self.velocity[0], y - self.velocity[1]


def faint(image, t, faint_bits, flash):
    """A pattern of one pixel code, with flash at the bottom of the range in even frames and at
    the top in odd ones, so that G is tiny while the temporal difference is near full scale."""
    if not faint_bits:
        return image
    code = 1.0 / ((1 << faint_bits) - 1)
    return (1.0 - code if flash and t % 2 else 0.0) + code * image


class Spots(Scene):
    """Single full-scale pixels on a black frame, in frame 1 on group and row edges."""

    def __init__(self, width, height, seed, velocity=(30.0, 30.0), faint_bits=0, flash=True):
        super().__init__(width, height, seed)
        self.velocity = whole_pixels(velocity, self.scale)
        self.faint_bits = faint_bits
        self.flash = flash
        columns = sorted({0, 15, 16, 31, 32, width // 2, width - 17, width - 16, width - 1})
        rows = sorted({0, 7, 8, height // 2, height - 8, height - 1})
        self.spots = [(column, rows[index % len(rows)]) for index, column in enumerate(columns)]

    def render(self, t):
        image = np.zeros((self.height, self.width))
        for column, row in self.spots:
            x = column + (t - 1) * self.velocity[0]
            y = row + (t - 1) * self.velocity[1]
            if 0 <= x < self.width and 0 <= y < self.height:
                image[y, x] = 1.0
        return faint(image, t, self.faint_bits, self.flash)

    def previous(self, t, x, y):
        return x - self.velocity[0], y - self.velocity[1]


class Steps(Scene):
    """Full-scale steps that lie on every 16-pixel group edge and every eighth row in frame 1."""

    def __init__(self, width, height, seed, velocity=(30.0, 30.0), faint_bits=0, flash=True):
        super().__init__(width, height, seed)
        self.velocity = whole_pixels(velocity, self.scale)
        self.faint_bits = faint_bits
        self.flash = flash

    def render(self, t):
        x, y = self.grid()
        column = x.astype(int) - (t - 1) * self.velocity[0] + 64
        row = y.astype(int) - (t - 1) * self.velocity[1] + 64
        return faint(((column // 16 + row // 8) % 2).astype(np.float64), t, self.faint_bits,
                     self.flash)

    def previous(self, t, x, y):
        return x - self.velocity[0], y - self.velocity[1]


class Ramp(Scene):
    """A plane of slope_x codes per column and slope_y per row, in whole codes, moving by whole
    pixels. Wherever the window holds one gradient det is exactly 0, while G normalized to
    15 bits can keep a positive det_n."""

    def __init__(self, width, height, seed, velocity=(30.0, 30.0), slope=(13.0, 6.5),
                 offset=200, bits=12):
        super().__init__(width, height, seed)
        self.velocity = whole_pixels(velocity, self.scale)
        self.slope = slope
        self.offset = offset
        self.top = (1 << bits) - 1

    def render(self, t):
        x, y = self.grid()
        codes = (np.floor(self.slope[0] * (x - t * self.velocity[0]))
                 + np.floor(self.slope[1] * (y - t * self.velocity[1])) + self.offset)
        return np.clip(codes, 0, self.top) / self.top

    def previous(self, t, x, y):
        return x - self.velocity[0], y - self.velocity[1]


class LowContrast(Translate):
    """Textured noise of a few pixel codes around mid grey, for small det and trace."""

    def __init__(self, width, height, seed, velocity=(37.3, -12.6), contrast=0.02):
        super().__init__(width, height, seed, velocity)
        self.texture = 0.5 + (self.texture - 0.5) * contrast


SCENES = {
    "translate": Translate,
    "rotate": Rotate,
    "zoom": Zoom,
    "two_object": TwoObject,
    "stripes": Stripes,
    "flat": Flat,
    "checkerboard": Checkerboard,
    "blocks": Blocks,
    "spots": Spots,
    "steps": Steps,
    "low_contrast": LowContrast,
    "ramp": Ramp,
}


def quantize(image, bits):
    """Scene intensity in [0, 1] to pixel codes of the given depth."""
    top = (1 << bits) - 1
    return np.clip(np.round(image * top), 0, top).astype(np.int64)


def frames(scene, count, bits, upper_seed=None):
    """tdata values of the first count frames; ignored bits random when upper_seed is set."""
    result = []
    rng = np.random.default_rng(upper_seed) if upper_seed is not None else None
    for t in range(count):
        tdata = quantize(scene.render(t), bits)
        if rng is not None:
            tdata |= rng.integers(0, 1 << (16 - bits), tdata.shape) << bits
        result.append(tdata)
    return result

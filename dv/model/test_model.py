#!/usr/bin/env python3
import dataclasses
import math
import os
import sys
import unittest

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import dof_model as model  # noqa: E402
import dof_schedule as schedule  # noqa: E402


def sine_texture(width, height, shift_x=0.0, shift_y=0.0, seed=5, waves=24):
    """Smooth texture sampled at (x - shift_x, y - shift_y), 12-bit."""
    rng = np.random.default_rng(seed)
    y, x = np.mgrid[0:height, 0:width].astype(np.float64)
    x = x - shift_x
    y = y - shift_y
    image = np.zeros((height, width))
    for _ in range(waves):
        period = rng.uniform(6.0, 24.0)
        angle = rng.uniform(0.0, math.pi)
        phase = rng.uniform(0.0, 2 * math.pi)
        kx = 2 * math.pi / period * math.cos(angle)
        ky = 2 * math.pi / period * math.sin(angle)
        image += np.sin(kx * x + ky * y + phase)
    image = 2048 + image * (1500 / math.sqrt(waves / 2))
    return np.clip(np.round(image), 0, 4095).astype(np.int64)


def checkerboard(width, height, shift=0):
    y, x = np.mgrid[0:height, 0:width]
    return np.where((((x + shift) // 2) + (y // 2)) % 2 == 1, 4095, 0).astype(np.int64)


class LevelSizes(unittest.TestCase):
    def test_full_hd(self):
        self.assertEqual(model.level_sizes(1920, 1080, 4),
                         [(1920, 1080), (960, 540), (480, 270), (240, 135)])

    def test_odd(self):
        self.assertEqual(model.level_sizes(65, 17, 5),
                         [(65, 17), (33, 9), (17, 5), (9, 3), (5, 2)])

    def test_clamps(self):
        self.assertEqual(model.flow_clamps(0, 31), (8128, 1984))
        self.assertEqual(model.flow_clamps(3, 31), (1016, 248))
        for level in range(5):
            coarse = model.flow_clamps(level + 1, 15)
            fine = model.flow_clamps(level, 15)
            self.assertEqual(fine, (2 * coarse[0], 2 * coarse[1]))


class Confidence(unittest.TestCase):
    def test_table(self):
        for fraction, entry in enumerate(model.LOG_TABLE):
            exact = 16 * math.log2(1 + fraction / 16)
            self.assertEqual(entry, math.floor(exact + 0.5))

    def test_log_small_values(self):
        self.assertEqual(list(model.log_compress(np.array([1, 2, 3, 5, 16, 17, 31]))),
                         [0, 16, 16 + 9, 32 + 5, 64, 64 + 1, 64 + 15])

    def test_values(self):
        self.assertEqual(int(model.confidence(0, 10)), 0)
        self.assertEqual(int(model.confidence(10, 0)), 0)
        self.assertEqual(int(model.confidence(1, 1)), 129)
        self.assertEqual(int(model.confidence(1, (1 << 32) - 1)), 1)
        self.assertEqual(int(model.confidence(1 << 40, 1 << 20)), 1 + (512 + 320) // 4)
        full = (1 << 31) - 1
        self.assertEqual(int(model.confidence(full * full, 2 * full)), 249)


class Pyramid(unittest.TestCase):
    def test_constant(self):
        for value in (0, 1234, 4095):
            frame = np.full((37, 70), value)
            for level, image in enumerate(model.pyramid(frame, 4, 12)):
                self.assertEqual(image.shape, model.level_sizes(70, 37, 4)[level][::-1])
                self.assertTrue((image == value).all())

    def test_eight_bit(self):
        frame = np.full((16, 16), 0xAB5C)
        self.assertTrue((model.pyramid(frame, 2, 8)[1] == 0x5C0).all())
        self.assertTrue((model.pyramid(frame, 2, 12)[0] == 0xB5C).all())

    def test_impulse(self):
        frame = np.zeros((9, 9), dtype=np.int64)
        frame[4, 4] = 4095
        level = model.pyramid(frame, 2, 12)[1]
        self.assertEqual(int(level[2, 2]), (36 * 4095 + 128) >> 8)
        self.assertEqual(int(level[1, 2]), (6 * 4095 + 128) >> 8)


class Checkerboard(unittest.TestCase):
    def test_no_overflow(self):
        cfg = model.Config(width=64, height=48, levels=2, window_sel=3, iterations=3)
        first = checkerboard(64, 48)
        shifted = checkerboard(64, 48, shift=1)
        frames = [first, shifted, 4095 - shifted]
        results = model.flow_sequence(frames, cfg)
        ix, iy = model.gradients(results[2].pyramid[0])
        gxx, gxy, gyy = model.tensor(ix, iy, 11)
        self.assertEqual(int(gxx.max()), 121 * 4095 ** 2)
        self.assertEqual(int(model.trace(gxx, gyy).max()), 2 * 121 * 4095 ** 2)
        bx, by = model.warp_b_level(results[2].pyramid[0], ix, iy, results[1].pyramid[0],
                                    (np.zeros_like(ix), np.zeros_like(ix)), 11)
        largest = int(max(abs(bx).max(), abs(by).max()))
        self.assertTrue(1 << 29 < largest <= 121 * 4095 ** 2, largest)
        for result in results[1:]:
            _, _, conf = model.unpack_words(result.words)
            self.assertTrue(result.valid_count > 0)
            self.assertTrue(conf.max() <= 255)


class Flow(unittest.TestCase):
    def test_identical_frames(self):
        frame = sine_texture(96, 64)
        cfg = model.Config(width=96, height=64, levels=3, window_sel=2, iterations=2,
                           median_en=True)
        result = model.flow_sequence([frame, frame], cfg)[1]
        out_x, out_y, conf = model.unpack_words(result.words)
        self.assertEqual(result.valid_count, 96 * 64)
        self.assertTrue((out_x == 0).all() and (out_y == 0).all())
        self.assertTrue((conf > 0).all())

    def test_no_reference(self):
        frame = sine_texture(64, 16)
        cfg = model.Config(width=64, height=16, levels=2, window_sel=0)
        result = model.flow_frame(frame, None, cfg)
        self.assertTrue((result.words == 0).all())
        self.assertEqual(result.valid_count, 0)
        self.assertTrue((result.tile_x == 0).all() and (result.tile_y == 0).all())

    def test_truncated_frame(self):
        previous = sine_texture(64, 32)
        current = sine_texture(64, 32, 0.5, 0.25)[:21]
        cfg = model.Config(width=64, height=32, levels=3, window_sel=1)
        reference = model.flow_frame(previous, None, cfg).pyramid
        cfg.height = 21
        result = model.flow_frame(current, reference, cfg)
        self.assertEqual(result.words.shape, (21, 64))
        self.assertTrue(result.valid_count > 0.9 * 21 * 64)

    def test_subpixel_translation(self):
        motion = (1.25, -0.5)
        previous = sine_texture(128, 96)
        current = sine_texture(128, 96, *motion)
        cfg = model.Config(width=128, height=96, levels=3, window_sel=3, iterations=3)
        result = model.flow_sequence([previous, current], cfg)[1]
        out_x, out_y, conf = model.unpack_words(result.words)
        inner = (slice(8, -8), slice(8, -8))
        valid = conf[inner] > 0
        self.assertTrue(valid.mean() > 0.95)
        error = np.hypot(out_x[inner] / 32 - motion[0], out_y[inner] / 32 - motion[1])[valid]
        self.assertTrue(np.percentile(error, 95) < 0.125, np.percentile(error, 95))
        self.assertTrue(abs(np.median(out_x[inner][valid]) / 32 - motion[0]) <= 1 / 32)
        self.assertTrue(abs(np.median(out_y[inner][valid]) / 32 - motion[1]) <= 1 / 32)

    def test_warp_forms_agree(self):
        rng = np.random.default_rng(3)
        image = sine_texture(40, 24, seed=7)
        search = sine_texture(40, 24, 0.7, -1.3, seed=7)
        ix, iy = model.gradients(image)
        y, x = np.mgrid[0:24, 0:40]
        flow = (rng.integers(-900, 900, x.shape), rng.integers(-400, 400, x.shape))
        for window in (5, 11):
            fast = model.warp_b_level(image, ix, iy, search, flow, window)
            slow = model.warp_b(image, ix, iy, search, x, y, flow, window)
            self.assertTrue(np.array_equal(fast[0], slow[0]))
            self.assertTrue(np.array_equal(fast[1], slow[1]))

    def test_solver_against_float(self):
        rng = np.random.default_rng(11)
        count = 2000
        gxx = rng.integers(1 << 20, 1 << 30, count)
        gyy = rng.integers(1 << 20, 1 << 30, count)
        gxy = (rng.uniform(-0.7, 0.7, count) * np.sqrt(gxx * gyy.astype(float))).astype(np.int64)
        flow = rng.uniform(-3, 3, (2, count))
        bx = np.round(gxx * flow[0] + gxy * flow[1]).astype(np.int64)
        by = np.round(gxy * flow[0] + gyy * flow[1]).astype(np.int64)
        keep = (np.abs(bx) < 2 ** 31) & (np.abs(by) < 2 ** 31)
        g_side = model.solve_g_side(gxx[keep], gxy[keep], gyy[keep])
        zero = np.zeros(keep.sum(), dtype=np.int64)
        dx, dy = model.solve_b_side(g_side, bx[keep], by[keep], (zero, zero), 0, 31)
        self.assertTrue(np.abs(dx / 64 - flow[0][keep]).max() < 0.05)
        self.assertTrue(np.abs(dy / 64 - flow[1][keep]).max() < 0.05)

    def test_rank_one_invalid(self):
        gxx, gxy, gyy = np.array([417998025]), np.array([569965710]), np.array([777182884])
        self.assertEqual(int(model.det(gxx, gxy, gyy)[0]), 0)
        g_side = model.solve_g_side(gxx, gxy, gyy)
        self.assertFalse(g_side.singular[0])
        conf = model.confidence(model.det(gxx, gxy, gyy), model.trace(gxx, gyy))
        self.assertEqual(int(conf[0]), 0)
        self.assertFalse(model.validity(g_side, conf, 0)[0])

    def test_clamp(self):
        g_side = model.solve_g_side(np.array([1 << 20]), np.array([0]), np.array([1 << 20]))
        bx = np.array([1 << 30])
        by = np.array([-(1 << 30)])
        for level in range(4):
            dx, dy = model.solve_b_side(g_side, bx, by, (np.array([0]), np.array([0])), level, 15)
            self.assertEqual((int(dx[0]), int(dy[0])), ((127 * 64) >> level, -((15 * 64) >> level)))

    def test_singular_keeps_guess(self):
        g_side = model.solve_g_side(np.array([100, 0]), np.array([100, 0]), np.array([100, 0]))
        self.assertTrue(g_side.singular.all())
        guess = (np.array([5, -7]), np.array([3, 2]))
        dx, dy = model.solve_b_side(g_side, np.array([9999, 1]), np.array([-9999, 1]), guess, 0, 31)
        self.assertEqual(list(dx), [5, -7])
        self.assertEqual(list(dy), [3, 2])


class BuildParameters(unittest.TestCase):
    def test_ranges(self):
        model.Config(width=3840, height=8, levels=5, max_width=3840, max_levels=5,
                     v_range=7).check()
        for options in ({"width": 1936}, {"width": 8}, {"levels": 5}, {"v_range": 6},
                        {"v_range": 32}, {"max_width": 4096, "width": 64},
                        {"max_levels": 6, "levels": 6}, {"iterations": 4}):
            settings = dict(width=64, height=16, levels=2)
            settings.update(options)
            with self.assertRaises(ValueError, msg=str(options)):
                model.flow_frame(sine_texture(16, 8), None, model.Config(**settings))

    def test_vertical_clamp(self):
        previous = sine_texture(96, 48)
        current = sine_texture(96, 48, 2.0, 10.0)
        for v_range in (7, 31):
            cfg = model.Config(width=96, height=48, levels=3, window_sel=3, iterations=2,
                               v_range=v_range)
            result = model.flow_sequence([previous, current], cfg)[1]
            for level, level_result in enumerate(result.levels):
                limit = (v_range * 64) >> level
                self.assertTrue(np.abs(level_result.flow_y).max() <= limit)
                self.assertTrue(np.abs(level_result.guess_y).max() <= limit)
            _, out_y, conf = model.unpack_words(result.words)
            at_clamp = (out_y == 32 * v_range) & (conf > 0)
            if v_range == 7:
                self.assertTrue(at_clamp.sum() > 100, at_clamp.sum())
            else:
                self.assertFalse(at_clamp.any())

    def test_five_levels(self):
        previous = sine_texture(128, 64)
        current = sine_texture(128, 64, 3.0, -1.5)
        cfg = model.Config(width=128, height=64, levels=5, window_sel=2, max_levels=5)
        result = model.flow_sequence([previous, current], cfg)[1]
        self.assertEqual([level.flow_x.shape for level in result.levels],
                         [(64, 128), (32, 64), (16, 32), (8, 16), (4, 8)])
        self.assertTrue(np.abs(result.levels[4].flow_x).max() <= (127 * 64) >> 4)
        self.assertTrue(result.valid_count > 0.9 * 128 * 64)

    def test_wide_frame(self):
        previous = sine_texture(2048, 16)
        current = sine_texture(2048, 16, 1.5, 0.5)
        cfg = model.Config(width=2048, height=16, levels=2, window_sel=1, iterations=2,
                           max_width=3840)
        result = model.flow_sequence([previous, current], cfg)[1]
        out_x, _, conf = model.unpack_words(result.words)
        self.assertEqual(result.words.shape, (16, 2048))
        inner = (slice(4, -4), slice(8, -8))
        self.assertTrue(abs(np.median(out_x[inner][conf[inner] > 0]) / 32 - 1.5) <= 1 / 16)


class FloatModel(unittest.TestCase):
    def test_agrees_with_fixed(self):
        import dof_float

        motion = (0.75, 0.4)
        previous = sine_texture(96, 64)
        current = sine_texture(96, 64, *motion)
        cfg = model.Config(width=96, height=64, levels=3, window_sel=3, iterations=2)
        fixed = model.flow_sequence([previous, current], cfg)[1]
        fixed_x, fixed_y, conf = model.unpack_words(fixed.words)
        reference = dof_float.pyramid(previous, cfg.levels)
        _, float_x, float_y, valid, _ = dof_float.flow_frame(current, reference, cfg)
        both = valid & (conf > 0)
        self.assertTrue(both.mean() > 0.95)
        distance = np.hypot(fixed_x / 32 - float_x, fixed_y / 32 - float_y)[both]
        self.assertTrue((distance <= 1 / 8).mean() > 0.99)
        self.assertTrue(abs(np.median(float_x[both]) - motion[0]) < 0.05)


class PriorFlow(unittest.TestCase):
    def sequence(self, count, motion=(3.0, -1.5), width=96, height=64):
        return [sine_texture(width, height, motion[0] * index, motion[1] * index)
                for index in range(count)]

    def test_off_by_default(self):
        cfg = model.Config(width=96, height=64, levels=3)
        self.assertFalse(cfg.prior_enable)
        results = model.flow_sequence(self.sequence(3), cfg)
        self.assertTrue(all(result.prior_words is None for result in results))
        self.assertFalse(any(result.prior_used for result in results))

    def test_word_round_trip(self):
        clamp_x, clamp_y = model.flow_clamps(0, 31)
        prior_x = np.array([[-clamp_x, clamp_x, 0, -1, 1]])
        prior_y = np.array([[clamp_y, -clamp_y, -1, 0, 1]])
        words = model.pack_prior(prior_x, prior_y)
        self.assertEqual(int(words[0, 2]), 0xFFFF0000)
        self.assertEqual(int(words[0, 3]), 0x0000FFFF)
        back_x, back_y = model.unpack_prior(words)
        self.assertTrue(np.array_equal(back_x, prior_x) and np.array_equal(back_y, prior_y))
        with self.assertRaises(OverflowError):
            model.pack_prior(np.array([1 << 15]), np.array([0]))

    def test_when_used(self):
        cfg = model.Config(width=96, height=64, levels=3, window_sel=1, prior_enable=True)
        results = model.flow_sequence(self.sequence(4), cfg)
        self.assertEqual([result.prior_used for result in results], [False, False, True, True])
        self.assertTrue((results[0].prior_words == 0).all())
        self.assertTrue((results[1].prior_words != 0).any())

        # a frame before without prior_enable writes no map, so the frame after it starts from zero
        off = dataclasses.replace(cfg, prior_enable=False)
        first = model.flow_sequence(self.sequence(2), cfg)
        middle = model.flow_frame(self.sequence(3)[2], first[1].pyramid, off)
        self.assertFalse(model.uses_prior(cfg, True, middle))
        self.assertTrue(model.uses_prior(cfg, True, first[1]))
        self.assertFalse(model.uses_prior(off, True, first[1]))
        self.assertFalse(model.uses_prior(cfg, False, first[1]))
        with self.assertRaises(ValueError):
            model.flow_frame(self.sequence(3)[2], first[1].pyramid, off, first[1])

    def test_unused_map_leaves_flow(self):
        frames = self.sequence(3)
        cfg = model.Config(width=96, height=64, levels=3, window_sel=2, iterations=2)
        plain = model.flow_sequence(frames[:2], cfg)
        with_map = model.flow_sequence(frames[:2], dataclasses.replace(cfg, prior_enable=True))
        for left, right in zip(plain, with_map):
            self.assertTrue(np.array_equal(left.words, right.words))

    def test_guess_and_map(self):
        frames = self.sequence(3)
        cfg = model.Config(width=96, height=64, levels=3, window_sel=1, prior_enable=True)
        results = model.flow_sequence(frames, cfg)
        coarsest = results[2].levels[cfg.levels - 1]
        self.assertTrue(np.array_equal(coarsest.guess_x, results[1].prior_x))
        self.assertTrue(np.array_equal(coarsest.guess_y, results[1].prior_y))
        written_x, written_y = model.unpack_prior(results[2].prior_words)
        self.assertTrue(np.array_equal(written_x, np.where(coarsest.valid, coarsest.flow_x, 0)))
        self.assertTrue(np.array_equal(written_y, np.where(coarsest.valid, coarsest.flow_y, 0)))

    def test_invalid_pixel_writes_zero(self):
        frames = self.sequence(3)
        cfg = model.Config(width=96, height=64, levels=2, window_sel=0, prior_enable=True,
                           conf_threshold=255)
        results = model.flow_sequence(frames, cfg)
        self.assertTrue(results[2].prior_used)
        self.assertTrue((results[2].prior_words == 0).all())

    def test_truncated_frame_reads_its_rows(self):
        frames = self.sequence(3, width=64, height=32)
        cfg = model.Config(width=64, height=32, levels=3, window_sel=1, prior_enable=True)
        results = model.flow_sequence(frames[:2], cfg)
        cut = model.flow_frame(frames[2][:13], results[1].pyramid,
                               dataclasses.replace(cfg, height=13), results[1])
        self.assertEqual(cut.prior_x.shape, (4, 16))
        self.assertTrue(np.array_equal(cut.levels[2].guess_x, results[1].prior_x[:4]))

    def test_coarsest_width_limit(self):
        for levels, accepted in ((1, False), (2, False), (3, False), (4, True)):
            cfg = model.Config(width=1920, height=1080, levels=levels, prior_enable=True)
            if accepted:
                cfg.check()
            else:
                with self.assertRaises(ValueError):
                    cfg.check()
        model.Config(width=1920, height=1080, levels=2).check()
        model.Config(width=960, height=540, levels=3, prior_enable=True).check()
        self.assertEqual(model.prior_max_width(3840, 5), 240)
        self.assertEqual(model.prior_max_width(320, 2), 160)

    def test_tracks_beyond_capture_range(self):
        motion = (7.0, 0.0)
        frames = self.sequence(7, motion, width=128, height=64)
        cfg = model.Config(width=128, height=64, levels=2, window_sel=0, iterations=2)
        inner = (slice(16, -16), slice(16, -16))
        errors = []
        for prior_enable in (False, True):
            results = model.flow_sequence(frames, dataclasses.replace(cfg, prior_enable=prior_enable))
            out_x, _, conf = model.unpack_words(results[-1].words)
            valid = conf[inner] > 0
            errors.append(np.median(np.abs(out_x[inner][valid] / 32 - motion[0])))
        self.assertTrue(errors[0] > 1.0, errors)
        self.assertTrue(errors[1] < 0.25, errors)


class Output(unittest.TestCase):
    def test_rounding(self):
        self.assertEqual(list(model.output_flow(np.array([-3, -2, -1, 0, 1, 2, 3]))),
                         [2, 1, 1, 0, 0, -1, -1])

    def test_pack(self):
        words = model.pack_words(np.array([-4064, 4064, -1]), np.array([-992, 992, 1]),
                                 np.array([1, 255, 0]))
        out_x, out_y, conf = model.unpack_words(words)
        self.assertEqual(list(out_x), [-4064, 4064, -1])
        self.assertEqual(list(out_y), [-992, 992, 1])
        self.assertEqual(list(conf), [1, 255, 0])
        self.assertEqual(int(words[2]), 0x00003FFF)

    def test_median(self):
        out_x = np.array([[1, 2, 3], [4, 50, 6], [7, 8, 9]])
        conf = np.array([[1, 1, 1], [1, 1, 0], [0, 0, 0]])
        words = model.pack_words(out_x, -out_x, conf)
        filtered_x, filtered_y, filtered_conf = model.unpack_words(model.median3x3(words))
        self.assertEqual(int(filtered_x[1, 1]), 3)
        self.assertEqual(int(filtered_y[1, 1]), -3)
        self.assertEqual(int(filtered_x[0, 0]), 2)
        self.assertEqual(int(filtered_x[1, 2]), 6)
        self.assertTrue(np.array_equal(filtered_conf, conf))

    def test_stats(self):
        out_x = np.zeros((16, 16), dtype=np.int64)
        out_y = np.zeros((16, 16), dtype=np.int64)
        conf = np.zeros((16, 16), dtype=np.int64)
        out_x[0, 0], out_x[0, 1], conf[0, 0], conf[0, 1] = -1, -2, 3, 4
        out_y[15, 15], conf[15, 15] = 7, 1
        out_x[2, 2], out_x[3, 3], conf[2, 2], conf[3, 3] = 1, 2, 5, 5
        count, tile_x, tile_y = model.stats(model.pack_words(out_x, out_y, conf))
        self.assertEqual(count, 5)
        self.assertEqual(int(tile_x[0, 0]), -1)
        self.assertEqual(int(tile_x[1, 1]), 2)
        self.assertEqual(int(tile_y[7, 7]), 7)
        self.assertEqual(int(np.abs(tile_x).sum()), 3)

    def test_stats_rounding_and_grid(self):
        # 17x9: tile columns of two or three pixels, tile rows of one or two rows
        out_x = np.zeros((9, 17), dtype=np.int64)
        out_y = np.zeros((9, 17), dtype=np.int64)
        conf = np.zeros((9, 17), dtype=np.int64)
        out_x[0, 0:3], conf[0, 0:3] = (-1, -1, -2), 1
        out_y[0, 0:3] = (-2, -2, -1)
        out_x[1, 3:5], conf[1, 3:5] = (-2, -3), 9
        out_y[1, 3:5] = (-1, 0)
        out_x[8, 16], out_y[8, 16], conf[8, 16] = 4064, -992, 1
        count, tile_x, tile_y = model.stats(model.pack_words(out_x, out_y, conf))
        self.assertEqual(count, 6)
        self.assertEqual(model.tile_index(17).tolist(),
                         [0, 0, 0, 1, 1, 2, 2, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7])
        self.assertEqual(model.tile_index(9).tolist(), [0, 0, 1, 2, 3, 4, 5, 6, 7])
        # -4/3 and -5/3 round to -1 and -2, -5/2 and -1/2 half up to -2 and 0
        self.assertEqual((int(tile_x[0, 0]), int(tile_y[0, 0])), (-1, -2))
        self.assertEqual((int(tile_x[0, 1]), int(tile_y[0, 1])), (-2, 0))
        self.assertEqual((int(tile_x[7, 7]), int(tile_y[7, 7])), (4064, -992))
        self.assertEqual(int(np.count_nonzero(tile_x)), 3)

        # a frame cut after 2 rows keeps the grid of its configured height
        count, tile_x, tile_y = model.stats(model.pack_words(out_x[:2], out_y[:2], conf[:2]), 9)
        self.assertEqual(count, 5)
        self.assertEqual(int(tile_x[0, 1]), -2)
        self.assertEqual(int(np.count_nonzero(tile_x[1:])), 0)
        count, tile_x, tile_y = model.stats(model.pack_words(out_x[:2], out_y[:2], conf[:2]))
        self.assertEqual(int(tile_x[4, 1]), -2)


class RowSchedule(unittest.TestCase):
    def small(self, **options):
        settings = dict(width=64, height=16, levels=2, window=5, iterations=1, line_period=400,
                        vblank=4, frames=2)
        settings.update(options)
        return schedule.Schedule(schedule.Config(**settings)).run()

    def test_line_cycles(self):
        cfg = schedule.Config(1920, 1080)
        self.assertEqual(schedule.line_cycles(cfg), 7810)
        self.assertEqual(sum(schedule.row_slots(w, 1, cfg.pass_slots) << (3 - level)
                             for level, (w, _) in
                             enumerate(schedule.level_sizes(1920, 1080, 4))), 20400)

    def test_pass_slots(self):
        self.assertEqual(schedule.Config(64, 16, window=11).pass_slots, 16)
        self.assertEqual(schedule.Config(64, 16, window=5).pass_slots, 18)
        self.assertEqual(schedule.Config(64, 16, window=7).pass_slots, 18)
        self.assertEqual(schedule.Config(64, 16, window=9).pass_slots, 16)
        self.assertEqual(schedule.row_slots(16, 2, 17), 33)
        self.assertEqual(schedule.row_slots(20, 3, 16), 2 * 16 + 16 + 2 * 16 + 4)

    def test_ring_depths(self):
        cfg = schedule.Config(1920, 1080)
        self.assertEqual(schedule.lookahead_rows(4, 5), [69, 33, 15, 6])
        self.assertEqual(schedule.i_depths(cfg), [80, 48, 24, 16])
        self.assertEqual(schedule.j_depths(cfg), [80, 48, 32, 24])

    def test_input_lookahead(self):
        sizes = schedule.level_sizes(1920, 1080, 4)
        ahead = [schedule.input_row_needed(sizes, 5, 0, y) - y for y in range(1080 - 80)]
        self.assertEqual(max(ahead), 69)

    def test_rows_in_order_without_overlap(self):
        for options in ({}, {"iterations": 3}, {"levels": 1}, {"window": 11, "warp_rows": 1}):
            result = self.small(**options)
            for frame in result.frames:
                rows = sorted(frame.rows, key=lambda row: row.first_slot)
                for before, after in zip(rows, rows[1:]):
                    self.assertLess(before.last_slot, after.first_slot)
                for level, (_, height) in enumerate(frame.sizes):
                    order = [row.row for row in frame.rows if row.level == level]
                    self.assertEqual(order, list(range(height)))

    def test_dependencies_met(self):
        result = self.small(levels=3, width=96, height=40, window=7, iterations=2)
        cfg = result.cfg
        for frame in result.frames:
            for row in frame.rows:
                width, height = frame.sizes[row.level]
                last_i = min(row.row + cfg.half + 1, height - 1)
                self.assertLess(frame.present[row.level][last_i], row.start)
                if row.level + 1 < cfg.levels:
                    coarse = frame.by_level[row.level + 1]
                    coarse_last = frame.sizes[row.level + 1][1] - 1
                    for needed in (row.row // 2, min((row.row + 1) // 2, coarse_last)):
                        self.assertLess(coarse[needed].complete, row.start)
                if row.level == 0 and row.row >= 2:
                    self.assertLess(frame.by_level[0][row.row - 2].complete, row.start)

    def test_choice_policy(self):
        result = self.small(levels=3, width=96, height=40, window=11)
        for frame in result.frames:
            for slot, level, row, ready in frame.choices:
                self.assertIn(level, ready)
                upcoming = {other: min(record.row for record in frame.rows
                                       if record.level == other and record.first_slot >= slot)
                            for other in ready}
                self.assertEqual(upcoming[level], row)
                best = min(ready, key=lambda other: (upcoming[other] << other, -other))
                self.assertEqual(best, level)

    def test_slot_times(self):
        result = self.small(window=11)
        frame = result.frames[0]
        self.assertEqual(result.slot_time(frame, 16) - result.slot_time(frame, 0), 16 * 3 + 1)
        self.assertEqual(result.slot_time(frame, 15) - result.slot_time(frame, 0), 15 * 3)

    def test_full_hd_tail_and_latency(self):
        cfg = schedule.Config(1920, 1080, frames=1)
        result = schedule.Schedule(cfg).run()
        frame = result.frames[0]
        tail = (frame.end - frame.line_end[-1]) / cfg.line_period
        self.assertTrue(60 < tail < 66, tail)
        worst = max(solved for solved, _ in result.latencies(frame)) / cfg.line_period
        self.assertTrue(69 < worst < 96, worst)
        self.assertTrue(max(result.ring_check()) < 0)


class IssueSchedule(unittest.TestCase):
    def run_small(self, frames=2, **options):
        settings = dict(width=40, height=12, levels=2, window=5, iterations=2, line_period=300,
                        vblank=4, frames=frames)
        settings.update(options)
        return schedule.Schedule(schedule.Config(**settings)).run()

    def test_loop_count(self):
        for window, slot in ((5, 2), (7, 2), (9, 3), (11, 3)):
            cfg = schedule.Config(64, 16, window=window)
            self.assertEqual(cfg.slot, slot)
            self.assertEqual(cfg.loop, slot + 34)

    def test_every_pixel_in_pass_order(self):
        result = self.run_small(iterations=3, width=37)
        cfg = result.cfg
        for frame in result.frames:
            times = result.issue_times(frame)
            self.assertEqual(len(times), sum(w * h for w, h in frame.sizes) * 3)
            self.assertEqual(len(set(times.values())), len(times))
            for (level, row, x, iteration), time in times.items():
                if iteration > 1:
                    # the update of the previous iteration is back in time
                    self.assertGreaterEqual(time - times[(level, row, x, iteration - 1)], cfg.loop)
                if x % 16:
                    self.assertLess(times[(level, row, x - 1, iteration)], time)
            for record in frame.rows:
                self.assertEqual(times[(record.level, record.row, 0, 1)], record.start)

    def test_slot_origin_is_frame_start(self):
        # blanking longer than a frame's tail, so that every frame starts with its input
        result = self.run_small(frames=3, vblank=40)
        first = result.frames[0]
        for frame in result.frames:
            origin = frame.backend_start + schedule.SLOT_ORIGIN
            self.assertEqual(result.slot_time(frame, 0), origin)
            self.assertEqual(result.slot_time(frame, 17) - origin, 17 * 2 + 1)
        relative = [{key: time - frame.backend_start
                     for key, time in result.issue_times(frame).items()}
                    for frame in result.frames]
        self.assertTrue(relative[0] == relative[1] == relative[2])
        self.assertGreater(result.frames[1].backend_start, first.end)

    def test_preload_before_first_rows(self):
        result = self.run_small(frames=1, levels=3, width=48, height=20, window=7)
        frame = result.frames[0]
        for level, (width, _) in enumerate(frame.sizes):
            record = frame.by_level[level][0]
            choice = next(slot for slot, chosen_level, row, _ in frame.choices
                          if chosen_level == level and row == 0)
            self.assertGreaterEqual(record.start - result.slot_time(frame, choice),
                                    2 * result.cfg.half * width)
            self.assertLess(record.start - result.slot_time(frame, choice),
                            2 * result.cfg.half * width + 2 * result.cfg.slot + 1)

    def write_trace(self, result, path, shift=None, cycles=1, late_row=None, credits=True):
        cfg = result.cfg
        frame = result.frames[0]
        with open(path, "w") as out:
            out.write(f"config width {cfg.width} height {cfg.height} levels {cfg.levels} "
                      f"window {cfg.window} iterations {cfg.iterations} "
                      f"warp_rows {cfg.warp_rows} v_range {cfg.v_range} "
                      f"max_levels {cfg.max_levels} ring_bits 16\n")
            out.write(f"front 0 0 {' '.join(str(base) for base in frame.i_base)}\n")
            for level, (_, height) in enumerate(frame.sizes):
                out.write(f"j 1 {level} {frame.j_base[level] + height}\n")
            out.write(f"start {frame.backend_start} 0\n")
            events = []
            for level, times in enumerate(frame.present):
                for row, time in enumerate(times):
                    if late_row and level == late_row[0] and row >= late_row[1]:
                        time = max(time, frame.by_level[0][0].start + 1)
                    events.append((time, f"i {time} {level} {frame.i_base[level] + row + 1}"))
            if credits:
                events += [(record.complete, f"credit {record.complete}")
                           for record in frame.rows if record.level == 0]
            for key, time in result.issue_times(frame).items():
                if key == shift:
                    time += cycles
                events.append((time, f"issue {time} {' '.join(str(part) for part in key)}"))
            for _, line in sorted(events):
                out.write(line + "\n")

    def test_trace_against_itself(self):
        import tempfile
        result = self.run_small(frames=1, levels=3, width=48, height=20, window=7)
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "trace.txt")
            self.write_trace(result, path)
            self.assertEqual(schedule.compare_issues(path), 0)
            # off the slot grid, a later pass out of step, and an idle slot in pass 1 that the
            # later passes do not follow
            for shift, cycles in (((1, 3, 17, 2), 1), ((1, 3, 17, 2), 2), ((0, 5, 47, 1), 2)):
                self.write_trace(result, path, shift=shift, cycles=cycles)
                self.assertEqual(schedule.compare_issues(path), 1, (shift, cycles))
            # an I row that arrives after the first issue of level-0 row 0, and no credits
            self.write_trace(result, path, late_row=(0, 4))
            self.assertEqual(schedule.compare_issues(path), 1)
            self.write_trace(result, path, credits=False)
            self.assertEqual(schedule.compare_issues(path), 1)

    def test_slot_numbers(self):
        cfg = schedule.Config(64, 16, window=11)
        self.assertEqual(schedule.slot_number(cfg, 100, 100), 0)
        self.assertEqual(schedule.slot_number(cfg, 100, 100 + 15 * 3), 15)
        self.assertIsNone(schedule.slot_number(cfg, 100, 100 + 16 * 3))
        self.assertEqual(schedule.slot_number(cfg, 100, 100 + 16 * 3 + 1), 16)
        self.assertIsNone(schedule.slot_number(cfg, 100, 101))
        self.assertIsNone(schedule.slot_number(cfg, 100, 99))

    def test_trace_rejects_bad_lines(self):
        import tempfile
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "trace.txt")
            with open(path, "w") as out:
                out.write("issue 10 0 0 0 1\n")
            with self.assertRaises(ValueError):
                schedule.Trace(path)
            with open(path, "w") as out:
                out.write("config width 16 height 8 levels 1 window 5 iterations 1 warp_rows 4 "
                          "v_range 31 max_levels 4 ring_bits 16\nissue ten\n")
            with self.assertRaises(ValueError):
                schedule.Trace(path)


if __name__ == "__main__":
    unittest.main(verbosity=1)

#!/usr/bin/env python3
"""Write the synthetic test cases: frames, expected flow words and statistics."""

import argparse
import dataclasses
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import dof_model as model  # noqa: E402
import dof_scenes as scenes  # noqa: E402
import dof_schedule as schedule  # noqa: E402

GENERATOR = "dv/gen/dof_gen.py"
FRAMES = 3

# name: scene, width, height, bits, levels, window_sel, iterations, median, threshold, seed
CASES = {
    "translate8_64x16": ("translate", 64, 16, 8, 2, 0, 1, False, 0, 11),
    "checkerboard_64x16": ("checkerboard", 64, 16, 12, 2, 3, 2, False, 0, 12),
    "flat_64x16": ("flat", 64, 16, 12, 2, 1, 1, True, 0, 13),
    "stripes_64x16": ("stripes", 64, 16, 12, 2, 0, 2, False, 0, 14),
    "translate_64x16_l1": ("translate", 64, 16, 12, 1, 2, 1, False, 0, 15),
    "rotate_96x64": ("rotate", 96, 64, 12, 3, 2, 2, True, 218, 21),
    "two_object8_96x64": ("two_object", 96, 64, 8, 3, 3, 1, True, 0, 22),
    "zoom_160x90": ("zoom", 160, 90, 12, 4, 3, 3, False, 217, 31),
    "translate_160x90_l4": ("translate", 160, 90, 12, 4, 2, 1, False, 0, 32),
    "translate_320x180": ("translate", 320, 180, 12, 4, 3, 1, True, 212, 41),
    "recover8_64x16": ("translate", 64, 16, 8, 2, 0, 1, False, 0, 51),
    "padded_64x16": ("translate", 64, 16, 12, 2, 1, 1, False, 0, 52),
    "cut5_96x64_l4": ("translate", 96, 64, 12, 4, 1, 1, False, 0, 53),
    "median_64x16": ("two_object", 64, 16, 12, 2, 1, 2, True, 0, 54),
    "midline8_64x16": ("translate", 64, 16, 8, 2, 0, 1, False, 0, 55),
    "cut2_64x16": ("translate", 64, 16, 8, 2, 0, 1, False, 0, 56),
    "rotate_96x64_nomedian": ("rotate", 96, 64, 12, 3, 2, 2, False, 218, 21),
    "two_object8_96x64_nomedian": ("two_object", 96, 64, 8, 3, 3, 1, False, 0, 22),
    "translate_1920x8": ("translate", 1920, 8, 12, 2, 0, 1, False, 0, 57),
    "translate_320x16": ("translate", 320, 16, 12, 2, 1, 1, False, 0, 61),
    "translate_2048x16": ("translate", 2048, 16, 8, 2, 0, 1, False, 0, 62),
    "translate_128x64_l5": ("translate", 128, 64, 12, 5, 2, 1, False, 0, 63),
    "clamp7_96x48": ("translate", 96, 48, 12, 3, 3, 2, False, 0, 64),
    "translate_64x32_w11": ("translate", 64, 32, 12, 2, 3, 2, False, 0, 65),
    "clamp7_128x48": ("translate", 128, 48, 12, 3, 3, 2, False, 0, 66),
    "translate7_128x48": ("translate", 128, 48, 12, 3, 3, 2, False, 0, 66),
    "translate1_2048x16": ("translate", 2048, 16, 8, 2, 0, 1, False, 0, 62),
    "translate1_512x32_l5": ("translate", 512, 32, 12, 5, 2, 1, False, 0, 67),
    "stripes_k3_w5_64x16": ("stripes", 64, 16, 12, 2, 0, 3, False, 0, 81),
    "two_object_k3_w7_64x16": ("two_object", 64, 16, 12, 2, 1, 3, False, 0, 82),
    "rotate_k3_w9_96x64": ("rotate", 96, 64, 12, 3, 2, 3, False, 0, 83),
    "translate_64x32_w11_k1": ("translate", 64, 32, 12, 2, 3, 1, False, 0, 68),
    "translate_64x32_w11_k3": ("translate", 64, 32, 12, 2, 3, 3, False, 0, 69),
    "translate_64x16_w11_k3": ("translate", 64, 16, 12, 2, 3, 3, False, 0, 70),
    "checkerboard8_64x16": ("checkerboard", 64, 16, 8, 2, 3, 2, False, 0, 68),
    "stripes_256x12": ("stripes", 256, 12, 12, 4, 0, 3, False, 0, 7),
    "odd_17x33_l4": ("translate", 17, 33, 12, 4, 1, 2, False, 0, 81),
    "odd_63x17_l3": ("two_object", 63, 17, 8, 3, 2, 1, True, 0, 82),
    "odd_33x63_l4": ("rotate", 33, 63, 12, 4, 3, 1, False, 200, 83),
    "cut7_63x33_l4": ("translate", 63, 33, 12, 4, 0, 1, False, 0, 84),
    "translate_160x87_l4": ("translate", 160, 87, 12, 4, 2, 1, False, 0, 85),
    "drop_33x63_l4": ("translate", 33, 63, 12, 4, 3, 1, False, 0, 86),
    "translate_96x64_w5": ("translate", 96, 64, 12, 3, 0, 1, False, 0, 72),
    "translate_96x64_w7_k2": ("translate", 96, 64, 12, 3, 1, 2, False, 0, 73),
    "translate_96x64_w5_k3": ("translate", 96, 64, 12, 3, 0, 3, False, 0, 74),
    "translate15_64x16": ("translate", 64, 16, 8, 2, 0, 1, False, 0, 11),
    "min_16x8_l1": ("translate", 16, 8, 12, 1, 3, 1, False, 0, 91),
    "min_16x8_l2": ("two_object", 16, 8, 8, 2, 0, 3, True, 0, 92),
    "min_16x8_l3": ("rotate", 16, 8, 12, 3, 2, 2, False, 100, 93),
    "min_16x8_l4": ("translate", 16, 8, 12, 4, 3, 1, False, 0, 94),
    "odd_17x9_l1": ("zoom", 17, 9, 8, 1, 1, 2, True, 0, 95),
    "odd_33x11_l2": ("translate", 33, 11, 8, 2, 2, 1, False, 0, 96),
    "odd_31x15_l3": ("two_object", 31, 15, 12, 3, 0, 3, True, 0, 97),
    "odd_19x13_l4": ("rotate", 19, 13, 12, 4, 1, 2, False, 0, 98),
    "max_1920x8_l4": ("translate", 1920, 8, 12, 4, 3, 1, False, 0, 99),
    "tall_17x4095_l4": ("translate", 17, 4095, 12, 4, 3, 1, False, 0, 100),
    "switch_64x32_l3": ("translate", 64, 32, 12, 3, 1, 1, False, 0, 101),
    "alternate_16x8_l2": ("translate", 16, 8, 8, 2, 0, 1, False, 0, 102),
    "narrow_17x512_l4": ("translate", 17, 512, 12, 4, 3, 1, False, 0, 201),
    "narrow_17x96_l4": ("translate", 17, 96, 12, 4, 3, 1, False, 0, 202),
    "narrow_32x96_l4": ("translate", 32, 96, 12, 4, 3, 1, False, 0, 203),
    "narrow_64x96_l4": ("translate", 64, 96, 12, 4, 3, 1, False, 0, 204),
    "narrow_17x96_l4_k2": ("translate", 17, 96, 12, 4, 3, 2, False, 0, 205),
    "blocks12_32x24_l4": ("blocks", 32, 24, 12, 4, 3, 3, False, 0, 301),
    "blocks8_48x24_l3": ("blocks", 48, 24, 8, 3, 2, 2, True, 0, 302),
    "spots_64x16_l2": ("spots", 64, 16, 12, 2, 0, 2, True, 0, 303),
    "spots8_64x16_l4": ("spots", 64, 16, 8, 4, 1, 1, False, 0, 304),
    "steps_48x24_l3": ("steps", 48, 24, 12, 3, 1, 3, False, 0, 305),
    "low_contrast8_48x24_l3": ("low_contrast", 48, 24, 8, 3, 3, 2, False, 0, 306),
    "low_contrast_48x16_l2": ("low_contrast", 48, 16, 12, 2, 0, 1, True, 0, 307),
    "clamp_32x48_l4": ("blocks", 32, 48, 12, 4, 1, 2, False, 0, 317),
    "faint_spots_64x16_l1": ("spots", 64, 16, 12, 1, 1, 3, False, 0, 343),
    "faint_spots8_64x16_l3": ("spots", 64, 16, 8, 3, 2, 1, True, 0, 344),
    "faint_steps_48x24_l3": ("steps", 48, 24, 12, 3, 1, 2, False, 0, 341),
    "faint_steps_256x16_l4": ("steps", 256, 16, 12, 4, 3, 1, False, 0, 347),
    "faint_steps7_48x24_l3": ("steps", 48, 24, 12, 3, 2, 2, False, 0, 345),
    "faint_steps_48x24_l5": ("steps", 48, 24, 12, 5, 0, 3, True, 0, 346),
    "ramp_48x16_l2": ("ramp", 48, 16, 12, 2, 3, 1, False, 0, 351),
    "ramp_steep_48x16_l2": ("ramp", 48, 16, 12, 2, 3, 2, True, 0, 352),
    "schedule_blocks_48x16_l3": ("blocks", 48, 16, 12, 3, 2, 3, True, 0, 361),
    "schedule_faint_48x16_l3": ("spots", 48, 16, 12, 3, 2, 3, True, 0, 362),
    "schedule_blocks_48x16_t200": ("blocks", 48, 16, 12, 3, 2, 3, False, 200, 363),
    "schedule_ramp_48x16_t200": ("ramp", 48, 16, 12, 3, 2, 3, False, 200, 364),
    "rate_33x64_l3_w11_k3": ("translate", 33, 64, 12, 3, 3, 3, False, 0, 371),
    "sweep_32x12_l1": ("translate", 32, 12, 12, 1, 0, 1, False, 0, 321),
    "sweep_32x12_l2": ("translate", 32, 12, 12, 2, 0, 1, False, 0, 322),
    "sweep_32x12_l3": ("translate", 32, 12, 12, 3, 0, 1, False, 0, 323),
    "sweep_32x12_l4": ("translate", 32, 12, 12, 4, 0, 1, False, 0, 324),
    "sweep_33x9_l3": ("translate", 33, 9, 12, 3, 0, 1, False, 0, 325),
    "sweep_16x8_l4": ("translate", 16, 8, 8, 4, 0, 1, False, 0, 326),
    "sweep_17x9_l4": ("translate", 17, 9, 12, 4, 0, 1, False, 0, 327),
    "levels_48x16": ("translate", 48, 16, 12, 1, 0, 1, False, 0, 330),
    "thresholds_32x16": ("blocks", 32, 16, 12, 2, 3, 1, False, 0, 331),
    "prior_translate60_160x96_l3_w7": ("translate", 160, 96, 12, 3, 1, 3, False, 0, 401),
    "prior_translate8_128x64_l2_w5": ("translate", 128, 64, 8, 2, 0, 2, False, 0, 402),
    "prior_rotate_160x96_l4_w11": ("rotate", 160, 96, 12, 4, 3, 1, True, 0, 403),
    "prior_two_object_160x96_l3_w9": ("two_object", 160, 96, 12, 3, 2, 2, False, 0, 404),
    "prior_switch_128x64_l3": ("translate", 128, 64, 12, 3, 1, 1, False, 0, 405),
    "prior_limit_480x16_l2": ("translate", 480, 16, 12, 2, 1, 1, False, 0, 406),
    "prior_l1_64x16": ("translate", 64, 16, 12, 1, 0, 2, False, 0, 407),
    "prior_cut_96x64_l3": ("translate", 96, 64, 12, 3, 2, 1, False, 0, 408),
    "prior_run_32x16_l1_w7_k3": ("translate", 32, 16, 12, 1, 1, 3, False, 0, 411),
    "prior_run_64x16_l2_w11_k1": ("translate", 64, 16, 12, 2, 3, 1, False, 0, 412),
    "prior_run_48x32_l3_w5_k2": ("translate", 48, 32, 8, 3, 0, 2, False, 0, 413),
    "prior_run_48x24_l4_w9_k3": ("two_object", 48, 24, 12, 4, 2, 3, True, 0, 414),
    "prior_noref_64x32_l3": ("translate", 64, 32, 12, 3, 1, 1, False, 0, 415),
    "drop_32x8_l2": ("translate", 32, 8, 12, 2, 0, 1, False, 0, 501),
    "drop_16x8_l1": ("translate", 16, 8, 12, 1, 0, 1, False, 0, 502),
    "drop_32x12_l4_w11_k3": ("translate", 32, 12, 12, 4, 3, 3, False, 0, 503),
    "abort_pad_38x13_l1": ("translate", 38, 13, 12, 1, 0, 1, False, 0, 504),
    "prior_cut2_32x16_l4": ("translate", 32, 16, 12, 4, 1, 1, False, 0, 421),
    "prior_cut7_31x18_l1": ("translate", 31, 18, 12, 1, 0, 2, False, 0, 422),
    "prior_levels_27x17": ("translate", 27, 17, 12, 2, 1, 1, False, 0, 423),
    "stats_17x8_l1": ("translate", 17, 8, 12, 1, 1, 2, False, 215, 601),
    "stats_17x8_l1_median": ("translate", 17, 8, 12, 1, 1, 2, True, 215, 601),
    "stats_23x13_l3": ("rotate", 23, 13, 8, 3, 2, 1, True, 219, 602),
    "stats_23x13_l3_nomedian": ("rotate", 23, 13, 8, 3, 2, 1, False, 219, 602),
    "stats_64x8_l4": ("two_object", 64, 8, 12, 4, 3, 1, False, 223, 603),
    "stats_16x9_l2": ("translate", 16, 9, 12, 2, 0, 3, True, 210, 604),
    "rule_17x96_l4": ("translate", 17, 96, 12, 4, 3, 1, False, 0, 601),
    "rule_24x96_l4": ("translate", 24, 96, 12, 4, 3, 1, False, 0, 602),
    "rule_32x96_l4": ("translate", 32, 96, 12, 4, 3, 1, False, 0, 603),
    "rule_48x96_l4": ("translate", 48, 96, 12, 4, 3, 1, False, 0, 604),
    "rule_100x96_l4": ("translate", 100, 96, 12, 4, 3, 1, False, 0, 605),
    "rule_40x64_l3_w7_k2": ("translate", 40, 64, 12, 3, 1, 2, False, 0, 606),
    "rule_24x48_l2_w5_k3": ("translate", 24, 48, 12, 2, 0, 3, False, 0, 607),
    "rule_32x128_l5": ("translate", 32, 128, 12, 5, 3, 1, False, 0, 608),
    "rule_16x48_l1_w5": ("translate", 16, 48, 12, 1, 0, 1, False, 0, 611),
    "rule_17x48_l2": ("translate", 17, 48, 12, 2, 3, 1, False, 0, 612),
    "rule_24x64_l3": ("translate", 24, 64, 12, 3, 3, 1, False, 0, 613),
    "rule7_17x96_l4": ("translate", 17, 96, 12, 4, 3, 1, False, 0, 614),
}

# full-size cases, written only when named and never committed
LARGE_CASES = {
    "translate_1920x1080": ("translate", 1920, 1080, 12, 4, 3, 1, False, 0, 71),
    "translate_1920x1080_pair": ("translate", 1920, 1080, 12, 4, 3, 1, False, 0, 71),
    "translate_1920x1080_first": ("translate", 1920, 1080, 12, 4, 3, 1, False, 0, 71),
    "prior_translate_1920x1080": ("translate", 1920, 1080, 12, 4, 3, 1, False, 0, 71),
}

# the build that a case needs where it is not the default, and scene motion in the case's
# own pixels
OPTIONS = {
    "translate_320x16": {"max_width": 320},
    "translate_2048x16": {"max_width": 3840},
    "translate_128x64_l5": {"max_levels": 5},
    "clamp7_96x48": {"v_range": 7, "velocity": (3.0, 10.0)},
    "clamp7_128x48": {"v_range": 7, "velocity": (-4.0, -11.0)},
    "translate7_128x48": {"v_range": 7, "velocity": (1.0, 2.0)},
    "translate1_2048x16": {"max_width": 3840, "velocity": (1.5, 0.5)},
    "translate1_512x32_l5": {"max_levels": 5, "velocity": (1.5, -0.5)},
    "stripes_256x12": {"velocity": (100.0, 5.0)},
    "drop_33x63_l4": {"frames": 4},
    "translate15_64x16": {"max_width": 640, "v_range": 15},
    "min_16x8_l1": {"velocity": (1.5, 0.5)},
    "min_16x8_l4": {"velocity": (2.0, -1.0)},
    "max_1920x8_l4": {"velocity": (3.0, 1.0)},
    "tall_17x4095_l4": {"frames": 2, "velocity": (1.0, -2.0)},
    # FLOW_CFG fields outside the geometry changed from frame to frame, each frame against
    # the pyramid of the one before it
    # frame 2 repeats frame 0, so that the frames 0, 1, 2, 1, 2 ... each have expected words
    "alternate_16x8_l2": {"velocity": (2.0, 1.0), "repeat_first": True},
    "narrow_17x512_l4": {"frames": 2, "velocity": (1.0, -1.0)},
    **{name: {"velocity": (1.0, -1.0)} for name in
       ("narrow_17x96_l4", "narrow_32x96_l4", "narrow_64x96_l4", "narrow_17x96_l4_k2")},
    # the stream rate rule, with eight frames where a frame is short enough, so that a slow
    # growth of the row latency shows
    **{name: {"frames": 8, "max_width": 320, "velocity": (1.0, -1.0)} for name in
       ("rule_17x96_l4", "rule_24x96_l4", "rule_32x96_l4", "rule_24x48_l2_w5_k3")},
    **{name: {"frames": 4, "max_width": 320, "velocity": (1.0, -1.0)} for name in
       ("rule_48x96_l4", "rule_100x96_l4", "rule_40x64_l3_w7_k2", "rule_24x64_l3")},
    **{name: {"frames": 8, "max_levels": 2, "velocity": (1.0, -1.0)} for name in
       ("rule_16x48_l1_w5", "rule_17x48_l2")},
    "rule_32x128_l5": {"frames": 4, "max_levels": 5, "velocity": (1.0, -1.0)},
    "rule7_17x96_l4": {"frames": 8, "v_range": 7, "velocity": (1.0, -1.0)},
    "switch_64x32_l3": {"frames": 5, "velocity": (6.0, -2.0), "frame_configs": [
        {}, {},
        {"window_sel": 3, "iterations": 3, "median_en": True, "conf_threshold": 221},
        {"window_sel": 0, "iterations": 2, "input_12bit": False, "conf_threshold": 227},
        {}]},
    # data path corners: full-scale blocks, single pixels and steps on group and row edges,
    # textures of a few codes, and motion past V_RANGE
    "blocks12_32x24_l4": {"velocity": (3.0, -2.0)},
    "blocks8_48x24_l3": {"velocity": (-2.0, 1.0), "scene_options": {"block": 3}},
    "spots_64x16_l2": {"velocity": (1.0, 1.0)},
    "spots8_64x16_l4": {"velocity": (2.0, -1.0)},
    "steps_48x24_l3": {"velocity": (1.0, 1.0)},
    "low_contrast8_48x24_l3": {"velocity": (1.5, -0.75), "scene_options": {"contrast": 0.02}},
    "low_contrast_48x16_l2": {"velocity": (0.5, 0.25), "scene_options": {"contrast": 0.002}},
    "clamp_32x48_l4": {"velocity": (0.0, 44.0), "scene_options": {"block": 8}},
    # patterns of one pixel code: G of a few units, det_n a power of two (R = 2^15), Lg of
    # values below 16, and with a flash between frames flows far past both clamps
    "faint_spots_64x16_l1": {"velocity": (1.0, 0.0),
                             "scene_options": {"faint_bits": 12, "flash": False}},
    "faint_spots8_64x16_l3": {"velocity": (2.0, -1.0), "scene_options": {"faint_bits": 8}},
    "faint_steps_48x24_l3": {"velocity": (1.0, 1.0), "scene_options": {"faint_bits": 12}},
    "faint_steps_256x16_l4": {"velocity": (-1.0, 1.0), "scene_options": {"faint_bits": 12}},
    "faint_steps7_48x24_l3": {"v_range": 7, "velocity": (1.0, -1.0),
                              "scene_options": {"faint_bits": 12}},
    "faint_steps_48x24_l5": {"max_levels": 5, "velocity": (-1.0, 1.0),
                             "scene_options": {"faint_bits": 12}},
    # planes whose G has det = 0 with a positive det_n, and det > 0 with det_n <= 0
    "ramp_48x16_l2": {"velocity": (2.0, 1.0), "scene_options": {"slope": (13.0, 6.5)}},
    "ramp_steep_48x16_l2": {"velocity": (2.0, 1.0), "scene_options": {"slope": (40.0, 19.9)}},
    # pairs of one configuration and very different content, for the schedule comparison
    "schedule_blocks_48x16_l3": {"velocity": (3.0, -2.0)},
    "schedule_faint_48x16_l3": {"velocity": (1.0, 1.0), "scene_options": {"faint_bits": 12}},
    "schedule_blocks_48x16_t200": {"velocity": (-3.0, 2.0)},
    "schedule_ramp_48x16_t200": {"velocity": (2.0, 1.0), "scene_options": {"slope": (40.0, 19.9)}},
    # every window with K = 2 and 3 at one level count, each frame against the one before
    **{f"sweep_32x12_l{levels}": {"frames": 9, "velocity": (2.5, -1.25), "frame_configs": [
        {}, {"window_sel": 0, "iterations": 2}, {"window_sel": 1, "iterations": 2, "median_en": True},
        {"window_sel": 2, "iterations": 2}, {"window_sel": 3, "iterations": 2, "median_en": True},
        {"window_sel": 0, "iterations": 3, "median_en": True}, {"window_sel": 1, "iterations": 3},
        {"window_sel": 2, "iterations": 3, "median_en": True}, {"window_sel": 3, "iterations": 3}]}
       for levels in (1, 2, 3, 4)},
    # the same at odd and smallest sizes: a one-pixel group at level 0 and 1, one-row levels
    **{name: {"frames": 9, "velocity": (1.5, 0.5), "frame_configs": [
        {}, {"window_sel": 0, "iterations": 2}, {"window_sel": 1, "iterations": 2, "median_en": True},
        {"window_sel": 2, "iterations": 2}, {"window_sel": 3, "iterations": 2, "median_en": True},
        {"window_sel": 0, "iterations": 3, "median_en": True}, {"window_sel": 1, "iterations": 3},
        {"window_sel": 2, "iterations": 3, "median_en": True}, {"window_sel": 3, "iterations": 3}]}
       for name in ("sweep_33x9_l3", "sweep_16x8_l4", "sweep_17x9_l4")},
    # LEVELS changed between frames, each change without a reference
    "levels_48x16": {"frames": 8, "velocity": (3.0, 1.5), "frame_configs": [
        {"levels": 1}, {"levels": 1, "window_sel": 3, "iterations": 2},
        {"levels": 3, "window_sel": 2, "iterations": 2}, {"levels": 3, "window_sel": 1},
        {"levels": 2, "iterations": 3}, {"levels": 4, "window_sel": 3},
        {"levels": 4, "window_sel": 0, "iterations": 3, "median_en": True},
        {"levels": 2, "window_sel": 1}]},
    # thresholds around the largest confidence of full-scale blocks, in both input depths
    "thresholds_32x16": {"frames": 8, "velocity": (1.0, 2.0), "frame_configs": [
        {}, {"conf_threshold": 243}, {"conf_threshold": 244, "median_en": True},
        {"conf_threshold": 245}, {"conf_threshold": 246, "input_12bit": False},
        {"conf_threshold": 255, "input_12bit": False}, {"conf_threshold": 1, "median_en": True},
        {"conf_threshold": 240, "input_12bit": False, "median_en": True}]},
    "translate_1920x1080_pair": {"frames": 2},
    "translate_1920x1080_first": {"frames": 1},
    # frame 2 is the first to start from the map; the random and the schedule runs share it
    "prior_translate_1920x1080": {"prior_enable": True, "frames": 3},
    # prior flow: every frame writes its prior map, and from frame 2 on each frame starts its
    # coarsest level from the map of the frame before. The texture of the 60 px case has the
    # octaves of a 1920-wide frame, whose coarse structure lets the map close in on the motion
    # over the frames.
    "prior_translate60_160x96_l3_w7": {"prior_enable": True, "frames": 6, "velocity": (60.0, 0.0),
                                       "scene_options": {"texture_scale": 1.0}},
    "prior_translate8_128x64_l2_w5": {"prior_enable": True, "frames": 5, "velocity": (9.0, -4.0)},
    "prior_rotate_160x96_l4_w11": {"prior_enable": True, "frames": 5,
                                   "scene_options": {"degrees": 4.0}},
    # object speeds in pixels of a 1920-wide frame, -8 by 3 and 20 by -6 px at 160 wide
    "prior_two_object_160x96_l3_w9": {"prior_enable": True, "frames": 5, "scene_options": {
        "background": (-96.0, 36.0), "foreground": (240.0, -72.0)}},
    # PRIOR_ENABLE cleared in frame 3, so frame 4 runs without the map and frame 5 uses it again,
    # with WINDOW and ITERATIONS changed under the map in frames 2 and 5
    "prior_switch_128x64_l3": {"prior_enable": True, "frames": 6, "velocity": (12.0, -5.0),
                               "frame_configs": [
                                   {}, {}, {"window_sel": 3, "iterations": 2},
                                   {"prior_enable": False}, {}, {"window_sel": 0}]},
    # a coarsest level of 240 words, the limit of the default build, and one level, whose
    # flow rows and prior rows are both level 0
    "prior_limit_480x16_l2": {"prior_enable": True, "frames": 4, "velocity": (6.0, 2.0)},
    "prior_l1_64x16": {"prior_enable": True, "frames": 4, "velocity": (2.0, 1.0)},
    "prior_cut_96x64_l3": {"prior_enable": True, "frames": 4, "velocity": (10.0, 3.0)},
    # small seeded runs across the level counts, windows and iteration counts
    "prior_run_32x16_l1_w7_k3": {"prior_enable": True, "frames": 4, "velocity": (1.5, -0.5)},
    "prior_run_64x16_l2_w11_k1": {"prior_enable": True, "frames": 4, "velocity": (5.0, 2.0)},
    "prior_run_48x32_l3_w5_k2": {"prior_enable": True, "frames": 4, "velocity": (-7.0, 3.0)},
    "prior_run_48x24_l4_w9_k3": {"prior_enable": True, "frames": 4, "scene_options": {
        "background": (-80.0, 40.0), "foreground": (200.0, -60.0)}},
    # frame 3 has no usable reference (ENABLE cleared, or the prior map moved, while idle), so
    # frame 4 runs without the map and frame 5 uses it again
    "prior_noref_64x32_l3": {"prior_enable": True, "frames": 6, "velocity": (8.0, -3.0),
                             "no_reference_frames": (3,)},
    # runs of cut, dropped and aborted frames, each run followed by two clean frames
    "drop_32x8_l2": {"frames": 6, "velocity": (2.0, 1.0)},
    "drop_16x8_l1": {"frames": 7, "velocity": (1.5, -0.5)},
    "drop_32x12_l4_w11_k3": {"frames": 7, "velocity": (2.5, -1.25)},
    "abort_pad_38x13_l1": {"frames": 5, "velocity": (1.5, 0.5)},
    # frame 2 uses the map of frame 1 and is cut short, so it may read map rows past its own
    # coarsest height
    "prior_cut2_32x16_l4": {"prior_enable": True, "frames": 3, "velocity": (2.0, 1.0)},
    "prior_cut7_31x18_l1": {"prior_enable": True, "frames": 3, "velocity": (1.5, 0.5)},
    # one frame at two levels, then frames at three levels, so the map shrinks from 14x9 to 7x5
    "prior_levels_27x17": {"prior_enable": True, "frames": 4, "velocity": (2.0, 1.0),
                           "frame_configs": [{"levels": 2}, {"levels": 3}, {"levels": 3},
                                             {"levels": 3}]},
    # Scene times out of order, so that the motion changes sign and size from frame to frame
    # and no two frames share their statistics. Thresholds leave some tiles without a valid word.
    **{name: {"frames": 6, "frame_order": (0, 1, 0, 2, 1, 3), "velocity": (1.3, -0.7)}
       for name in ("stats_17x8_l1", "stats_17x8_l1_median", "stats_16x9_l2")},
    **{name: {"frames": 6, "frame_order": (0, 1, 0, 2, 1, 3), "scene_options": {"degrees": 3.0}}
       for name in ("stats_23x13_l3", "stats_23x13_l3_nomedian")},
    "stats_64x8_l4": {"frames": 6, "frame_order": (0, 1, 0, 2, 1, 3), "scene_options": {
        "background": (-45.0, 21.0), "foreground": (75.0, -15.0)}},
}

# stream faults of a case. A short line is padded with its last pixel before the model runs,
# so frame<N>.hex holds the padded frame. A cut frame adds the words and statistics of that
# frame cut after cut_rows rows, against the full pyramid of the frame before it.
FAULTS = {
    "recover8_64x16": {"cut_frame": 1, "cut_rows": 10},
    "padded_64x16": {"short_frame": 1, "short_row": 3, "short_length": 20},
    "cut5_96x64_l4": {"cut_frame": 0, "cut_rows": 5},
    "midline8_64x16": {"short_frame": 1, "short_row": 10, "short_length": 20,
                       "cut_frame": 1, "cut_rows": 11},
    "cut2_64x16": {"cut_frame": 1, "cut_rows": 2},
    "cut7_63x33_l4": {"cut_frame": 1, "cut_rows": 7},
    "prior_cut_96x64_l3": {"cut_frame": 3, "cut_rows": 21},
    "abort_pad_38x13_l1": {"cut_frame": 1, "cut_rows": 4},
    "prior_cut2_32x16_l4": {"cut_frame": 2, "cut_rows": 2},
    "prior_cut7_31x18_l1": {"cut_frame": 2, "cut_rows": 7},
    "stats_23x13_l3": {"cut_frame": 2, "cut_rows": 6},
}


# random cases of the default build, one per seed, with the run settings of the testbench
RANDOM_SEEDS = (1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 18)
RANDOM_SCENES = ("translate", "rotate", "zoom", "two_object", "stripes")
RANDOM_MAX_WIDTH = 200
RANDOM_MAX_HEIGHT = 48
RANDOM_MAX_LEVELS = 4
RANDOM_CYCLE_BUDGET = 120000
MIN_VBLANK_LINES = 16
LATENCY_MAX = 1150
WARP_ROWS = 4


def schedule_cycles(width, levels, window_sel, iterations, pass_slots=32):
    """LINE_CYCLES of doc/interface.rst at the default WARP_ROWS, with the testbench's P."""
    window = model.window_size(window_sel)
    slot = max(2, -(-window // WARP_ROWS))
    sizes = model.level_sizes(width, 8, levels)
    total = sum(schedule.row_slots(level_width, iterations, pass_slots) << (levels - 1 - level)
                for level, (level_width, _) in enumerate(sizes))
    cycles = slot * total + -(-total // schedule.PERIOD_SLOTS)
    return -(-cycles // (1 << (levels - 1)))


def random_scene(rng, scene_name, width):
    """Scene options with motion in the case's own pixels."""
    scale = scenes.FULL_WIDTH / width
    if scene_name == "translate" or scene_name == "stripes":
        velocity = (rng.uniform(-12.0, 12.0), rng.uniform(-6.0, 6.0))
        return {"velocity": tuple(round(speed * scale, 3) for speed in velocity)}
    if scene_name == "rotate":
        return {"degrees": round(rng.uniform(-3.0, 3.0), 3)}
    if scene_name == "zoom":
        return {"factor": round(rng.uniform(0.96, 1.04), 4)}
    background = (rng.uniform(-6.0, 6.0), rng.uniform(-4.0, 4.0))
    foreground = (rng.uniform(-10.0, 10.0), rng.uniform(-6.0, 6.0))
    return {"background": tuple(round(speed * scale, 3) for speed in background),
            "foreground": tuple(round(speed * scale, 3) for speed in foreground)}


def random_run(rng, width, height, levels, window_sel, iterations):
    """Line timing, blanking and memory behaviour of one random case, or None over budget."""
    cycles = schedule_cycles(width, levels, window_sel, iterations)
    paced = max(cycles + cycles // 4 + 16, width + 32)
    if rng.random() < 0.8:
        # hblank varies from line to line, and every line stays above the paced period
        period_min = int(paced * rng.uniform(1.0, 1.2))
        period_max = int(period_min * rng.uniform(1.0, 1.4))
    else:
        # lines that may be shorter than the schedule, which then stalls the stream
        period_min = max(width + 4, int(paced * rng.uniform(0.5, 1.0)))
        period_max = period_min + int(rng.integers(0, 65))
    vblank = [int(rng.integers(0, 9))]
    for _ in range(FRAMES - 1):
        if rng.random() < 0.75:
            vblank.append(int(rng.integers(MIN_VBLANK_LINES, 25)))
        else:
            vblank.append(int(rng.integers(0, MIN_VBLANK_LINES)))
    latency_min = int(rng.integers(20, 301))
    latency_max = LATENCY_MAX if rng.random() < 0.5 else int(rng.integers(latency_min,
                                                                            LATENCY_MAX + 1))

    # A start while a frame is pending drops that frame, which the expected words do not
    # model, so frame 2 must start after frame 0 has left the back end. The bound takes the
    # whole of frame 0's schedule after its last row and eight memory round trips.
    tail = height * cycles + 8 * latency_max + 4000
    shortfall = tail - (height + vblank[1] + vblank[2]) * period_min
    if shortfall >= 0:
        vblank[2] += shortfall // period_min + 1
    period = (period_min + period_max) // 2
    if period * (FRAMES * height + sum(vblank)) > RANDOM_CYCLE_BUDGET:
        return None
    row_irq = int(rng.choice([0, 1, int(rng.integers(2, height + 1))]))
    paced_lines = period_min >= paced and min(vblank[1:]) >= MIN_VBLANK_LINES
    return {
        "line_cycles": cycles,
        "period_min": period_min,
        "period_max": period_max,
        "pixel_gap_pct": int(rng.choice([0, 0, 1, 3])),
        **{f"vblank{index}": lines for index, lines in enumerate(vblank)},
        "lat_min": latency_min,
        "lat_max": latency_max,
        "ready_pct": int(rng.integers(50, 101)),
        "gap_pct": int(rng.integers(0, 41)),
        "reorder": int(rng.integers(0, 2)),
        "row_irq": row_irq,
        "check_backpressure": int(paced_lines),
    }


def random_case(seed):
    """Entry, options and run settings of random case seed, drawn until they fit the budget."""
    rng = np.random.default_rng(7000 + seed)
    while True:
        width = int(rng.integers(16, RANDOM_MAX_WIDTH + 1))
        if width % 16 == 0 and rng.random() < 0.75:
            continue
        height = int(rng.integers(8, RANDOM_MAX_HEIGHT + 1))
        levels = int(rng.integers(1, RANDOM_MAX_LEVELS + 1))
        window_sel = int(rng.integers(0, 4))
        iterations = int(rng.integers(1, 4))
        bits = int(rng.choice([8, 12]))
        median = bool(rng.random() < 0.5)
        threshold = 0 if rng.random() < 0.4 else int(rng.integers(1, 231))
        scene_name = str(rng.choice(RANDOM_SCENES))
        run = random_run(rng, width, height, levels, window_sel, iterations)
        if run is None:
            continue
        entry = (scene_name, width, height, bits, levels, window_sel, iterations, median,
                 threshold, 7100 + seed)
        options = {"scene_options": random_scene(rng, scene_name, width), "run": run}
        return entry, options


# Seeds of the second list also draw a ready and a response gap rate for every AXI ID, from a
# generator of their own, so that the classes overtake one another in the memory model.
CLASS_RATE_SEEDS = (51, 52)
AXI_IDS = 4


def class_rates(seed):
    rng = np.random.default_rng(7500 + seed)
    rates = {}
    for axi_id in range(AXI_IDS):
        rates[f"class_ready_pct{axi_id}"] = int(rng.integers(50, 101))
        rates[f"class_gap_pct{axi_id}"] = int(rng.integers(0, 41))
    return rates


# Seeds of the third list also draw PRIOR_ENABLE for the whole run, from a generator of their
# own, so that their other settings follow the same rules as the first list.
PRIOR_SEEDS = (61, 62, 63, 64)


def prior_draw(seed):
    return bool(np.random.default_rng(7600 + seed).random() < 0.5)


for _seed in RANDOM_SEEDS + CLASS_RATE_SEEDS + PRIOR_SEEDS:
    CASES[f"random_{_seed}"], OPTIONS[f"random_{_seed}"] = random_case(_seed)
for _seed in CLASS_RATE_SEEDS:
    OPTIONS[f"random_{_seed}"]["run"].update(class_rates(_seed))
for _seed in PRIOR_SEEDS:
    OPTIONS[f"random_{_seed}"]["prior_enable"] = prior_draw(_seed)


def config(entry, v_range, options=None):
    _, width, height, bits, levels, window_sel, iterations, median, threshold, _ = entry
    options = options or {}
    return model.Config(width=width, height=height, levels=levels, window_sel=window_sel,
                        iterations=iterations, input_12bit=(bits == 12), median_en=median,
                        conf_threshold=threshold, v_range=v_range,
                        max_width=options.get("max_width", 1920),
                        max_levels=options.get("max_levels", 4),
                        prior_enable=options.get("prior_enable", False))


def header():
    return f"// generated by {GENERATOR}\n"


def write_hex(path, values, digits):
    with open(path, "w") as handle:
        handle.write(header())
        handle.write("".join(f"{int(v):0{digits}x}\n" for v in np.ravel(values)))


def stats_words(result):
    tiles = ((result.tile_y.astype(np.int64) & 0xFFFF) << 16) | (result.tile_x.astype(np.int64) & 0xFFFF)
    return np.concatenate([[result.valid_count], tiles.ravel()])


def generate(name, entry, out_dir, v_range):
    scene_name, width, height, bits, *_, seed = entry
    options = OPTIONS.get(name, {})
    v_range = options.get("v_range", v_range)
    count = options.get("frames", FRAMES)
    cfg = config(entry, v_range, options)
    scene_options = dict(options.get("scene_options", {}))
    if "velocity" in options:
        scale = scenes.FULL_WIDTH / width
        scene_options["velocity"] = tuple(speed * scale for speed in options["velocity"])
    scene = scenes.SCENES[scene_name](width, height, seed, **scene_options)
    upper_seed = seed + 1000 if bits == 8 else None
    order = options.get("frame_order", range(count))
    assert len(order) == count, name
    rendered = scenes.frames(scene, max(order) + 1, bits, upper_seed)
    tdata = [rendered[time].copy() for time in order]
    if options.get("repeat_first"):
        tdata[2] = tdata[0].copy()
    faults = FAULTS.get(name, {})
    if "short_frame" in faults:
        row = tdata[faults["short_frame"]][faults["short_row"]]
        row[faults["short_length"]:] = row[faults["short_length"] - 1]
    frame_configs = [dataclasses.replace(cfg, **overrides)
                     for overrides in options.get("frame_configs", [{}] * count)]
    results = []
    reference = None
    previous = None
    previous_levels = None
    no_reference_frames = options.get("no_reference_frames", ())
    for index, (frame, frame_cfg) in enumerate(zip(tdata, frame_configs)):
        # a frame whose level count differs from the frame before has no usable reference
        if frame_cfg.levels != previous_levels or index in no_reference_frames:
            reference = None
            previous = None
        prior = previous if model.uses_prior(frame_cfg, reference is not None, previous) else None
        results.append(model.flow_frame(frame, reference, frame_cfg, prior))
        reference = results[-1].pyramid
        previous = results[-1]
        previous_levels = frame_cfg.levels
    with_prior = any(frame_cfg.prior_enable for frame_cfg in frame_configs)

    case_dir = os.path.join(out_dir, name)
    os.makedirs(case_dir, exist_ok=True)
    settings = {
        "scene": scene_name,
        "width": width,
        "height": height,
        "levels": cfg.levels,
        "window_sel": cfg.window_sel,
        "iterations": cfg.iterations,
        "input_12bit": int(cfg.input_12bit),
        "median_en": int(cfg.median_en),
        "conf_threshold": cfg.conf_threshold,
        "v_range": v_range,
        "frames": count,
        "seed": seed,
        **faults,
        **options.get("run", {}),
        **{f"no_reference{index}": 1 for index in no_reference_frames},
    }
    if "frame_configs" in options:
        per_frame_levels = any("levels" in overrides for overrides in options["frame_configs"])
        for index, frame_cfg in enumerate(frame_configs):
            if per_frame_levels:
                settings[f"levels{index}"] = frame_cfg.levels
            settings.update({f"window_sel{index}": frame_cfg.window_sel,
                             f"iterations{index}": frame_cfg.iterations,
                             f"input_12bit{index}": int(frame_cfg.input_12bit),
                             f"median_en{index}": int(frame_cfg.median_en),
                             f"conf_threshold{index}": frame_cfg.conf_threshold})
            if with_prior:
                settings[f"prior_enable{index}"] = int(frame_cfg.prior_enable)
    if with_prior:
        settings["prior_enable"] = int(cfg.prior_enable)
        settings.update({f"prior_used{index}": int(result.prior_used)
                         for index, result in enumerate(results)})
    with open(os.path.join(case_dir, "cfg"), "w") as handle:
        handle.write(header())
        handle.write("".join(f"{key}={value}\n" for key, value in settings.items()))
    for index, (frame, result) in enumerate(zip(tdata, results)):
        write_hex(os.path.join(case_dir, f"frame{index}.hex"), frame, 4)
        write_hex(os.path.join(case_dir, f"words{index}.hex"), result.words, 8)
        write_hex(os.path.join(case_dir, f"stats{index}.hex"), stats_words(result), 8)
        if result.prior_words is not None:
            write_hex(os.path.join(case_dir, f"prior{index}.hex"), result.prior_words, 8)
    if "cut_frame" in faults:
        index, rows = faults["cut_frame"], faults["cut_rows"]
        reference = results[index - 1].pyramid if index > 0 else None
        cut_cfg = dataclasses.replace(frame_configs[index], height=rows)
        previous = results[index - 1] if index > 0 else None
        prior = previous if model.uses_prior(cut_cfg, reference is not None, previous) else None
        cut = model.flow_frame(tdata[index][:rows], reference, cut_cfg, prior)
        write_hex(os.path.join(case_dir, "cut_words.hex"), cut.words, 8)
        if cut.prior_words is not None:
            write_hex(os.path.join(case_dir, "cut_prior.hex"), cut.prior_words, 8)
        cut.valid_count, cut.tile_x, cut.tile_y = model.stats(cut.words, cfg.height)
        write_hex(os.path.join(case_dir, "cut_stats.hex"), stats_words(cut), 8)
        print(f"{name}: frame {index} cut after {rows} rows, valid words {cut.valid_count}")
    valid = [result.valid_count for result in results]
    clamped = [int((np.abs(model.unpack_words(result.words)[1]) == 32 * v_range).sum())
               for result in results]
    print(f"{name}: valid words per frame {valid}, words at the vertical clamp {clamped}")
    if with_prior:
        used = [int(result.prior_used) for result in results]
        print(f"{name}: prior map used per frame {used}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.join(HERE, "..", "tests", "cases"))
    parser.add_argument("--v-range", type=int, default=31)
    parser.add_argument("cases", nargs="*", help="case names (default: all)")
    args = parser.parse_args()
    known = {**CASES, **LARGE_CASES}
    names = args.cases or list(CASES)
    for name in names:
        # random cases of seeds outside RANDOM_SEEDS are written only when named, for seed sweeps
        seed = name.removeprefix("random_")
        if name not in known and seed.isdigit():
            known[name], OPTIONS[name] = random_case(int(seed))
        if name not in known:
            parser.error(f"unknown case {name}")
        generate(name, known[name], args.out, args.v_range)


if __name__ == "__main__":
    main()

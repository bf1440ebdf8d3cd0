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
    "translate_96x64_w5": ("translate", 96, 64, 12, 3, 0, 1, False, 0, 72),
    "translate_96x64_w7_k2": ("translate", 96, 64, 12, 3, 1, 2, False, 0, 73),
    "translate_96x64_w5_k3": ("translate", 96, 64, 12, 3, 0, 3, False, 0, 74),
}

# full-size cases, written only when named and never committed
LARGE_CASES = {
    "translate_1920x1080": ("translate", 1920, 1080, 12, 4, 3, 1, False, 0, 71),
    "translate_1920x1080_pair": ("translate", 1920, 1080, 12, 4, 3, 1, False, 0, 71),
    "translate_1920x1080_first": ("translate", 1920, 1080, 12, 4, 3, 1, False, 0, 71),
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
    "translate_1920x1080_pair": {"frames": 2},
    "translate_1920x1080_first": {"frames": 1},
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
}


def config(entry, v_range, options=None):
    _, width, height, bits, levels, window_sel, iterations, median, threshold, _ = entry
    options = options or {}
    return model.Config(width=width, height=height, levels=levels, window_sel=window_sel,
                        iterations=iterations, input_12bit=(bits == 12), median_en=median,
                        conf_threshold=threshold, v_range=v_range,
                        max_width=options.get("max_width", 1920),
                        max_levels=options.get("max_levels", 4))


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
    scene_options = {}
    if "velocity" in options:
        scale = scenes.FULL_WIDTH / width
        scene_options["velocity"] = tuple(speed * scale for speed in options["velocity"])
    scene = scenes.SCENES[scene_name](width, height, seed, **scene_options)
    upper_seed = seed + 1000 if bits == 8 else None
    tdata = scenes.frames(scene, count, bits, upper_seed)
    faults = FAULTS.get(name, {})
    if "short_frame" in faults:
        row = tdata[faults["short_frame"]][faults["short_row"]]
        row[faults["short_length"]:] = row[faults["short_length"] - 1]
    results = model.flow_sequence(tdata, cfg)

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
    }
    with open(os.path.join(case_dir, "cfg"), "w") as handle:
        handle.write(header())
        handle.write("".join(f"{key}={value}\n" for key, value in settings.items()))
    for index, (frame, result) in enumerate(zip(tdata, results)):
        write_hex(os.path.join(case_dir, f"frame{index}.hex"), frame, 4)
        write_hex(os.path.join(case_dir, f"words{index}.hex"), result.words, 8)
        write_hex(os.path.join(case_dir, f"stats{index}.hex"), stats_words(result), 8)
    if "cut_frame" in faults:
        index, rows = faults["cut_frame"], faults["cut_rows"]
        reference = results[index - 1].pyramid if index > 0 else None
        cut = model.flow_frame(tdata[index][:rows], reference,
                               dataclasses.replace(cfg, height=rows))
        write_hex(os.path.join(case_dir, "cut_words.hex"), cut.words, 8)
        cut.valid_count, cut.tile_x, cut.tile_y = model.stats(cut.words, cfg.height)
        write_hex(os.path.join(case_dir, "cut_stats.hex"), stats_words(cut), 8)
        print(f"{name}: frame {index} cut after {rows} rows, valid words {cut.valid_count}")
    valid = [result.valid_count for result in results]
    clamped = [int((np.abs(model.unpack_words(result.words)[1]) == 32 * v_range).sum())
               for result in results]
    print(f"{name}: valid words per frame {valid}, words at the vertical clamp {clamped}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.join(HERE, "..", "tests", "cases"))
    parser.add_argument("--v-range", type=int, default=31)
    parser.add_argument("cases", nargs="*", help="case names (default: all)")
    args = parser.parse_args()
    known = {**CASES, **LARGE_CASES}
    names = args.cases or list(CASES)
    for name in names:
        if name not in known:
            parser.error(f"unknown case {name}")
        generate(name, known[name], args.out, args.v_range)


if __name__ == "__main__":
    main()

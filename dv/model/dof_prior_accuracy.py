#!/usr/bin/env python3
"""Accuracy of the prior flow: fixed point against float64, with and without the prior map,
frame by frame."""

import argparse
import dataclasses
import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "gen"))

import dof_float  # noqa: E402
import dof_model  # noqa: E402
import dof_scenes  # noqa: E402

MAE_LIMIT = 0.5
CLOSE_PX = 1.0 / 8.0
CLOSE_SHARE = 0.95

# name: scene, bits, scene seed, scene options in pixels of the run's own frame
SEQUENCES = {
    "beyond": ("translate", 12, 111, {"velocity": (60.0, 0.0)}),
    "translate": ("translate", 12, 101, {}),
    "rotate": ("rotate", 12, 103, {}),
    "two_object": ("two_object", 12, 105, {}),
}


def make_scene(name, width, height, texture_scale):
    scene_name, bits, seed, options = SEQUENCES[name]
    options = dict(options)
    if "velocity" in options:
        scale = dof_scenes.FULL_WIDTH / width
        options["velocity"] = tuple(speed * scale for speed in options["velocity"])
    if texture_scale is not None:
        options["texture_scale"] = texture_scale
    return dof_scenes.SCENES[scene_name](width, height, seed, **options), bits


def fixed_run(frames, cfg):
    """Motion in px and confidence of each frame of the bit-exact model, in turn.

    The loop of dof_model.flow_sequence, one frame at a time, so that a long run at full
    size holds only the frame before.
    """
    reference = None
    previous = None
    for frame in frames:
        prior = previous if dof_model.uses_prior(cfg, reference is not None, previous) else None
        result = dof_model.flow_frame(frame, reference, cfg, prior)
        motion_x, motion_y, conf = dof_model.unpack_words(result.words)
        yield motion_x / 32.0, motion_y / 32.0, conf, result.prior_used
        reference = result.pyramid
        previous = result


def float_run(frames, cfg, bits):
    """The same sequence in float64, using the prior map under the rule of the bit-exact model."""
    reference = None
    written = None
    previous_reference = False
    for frame in frames:
        use = (cfg.prior_enable and reference is not None and written is not None
               and previous_reference)
        images, motion_x, motion_y, valid, _, map_written = dof_float.flow_frame_prior(
            frame, reference, cfg, written if use else None)
        yield motion_x, motion_y, valid, use
        previous_reference = reference is not None
        reference = dof_float.pyramid(frame, cfg.levels, bits)
        written = map_written


def measure(name, cfg, count, texture_scale):
    scene, bits = make_scene(name, cfg.width, cfg.height, texture_scale)
    cfg = dataclasses.replace(cfg, input_12bit=(bits == 12))
    frames = dof_scenes.frames(scene, count, bits)
    true_x, true_y = scene.motion(1)
    runs = []
    for prior_enable in (False, True):
        run_cfg = dataclasses.replace(cfg, prior_enable=prior_enable)
        runs += [fixed_run(frames, run_cfg), float_run(frames, run_cfg, bits)]

    # the four runs advance together, and frame 0 has no reference
    streams = zip(*runs)
    next(streams)
    for index, (fixed_plain, float_plain, fixed_prior, float_prior) in enumerate(streams, 1):
        if fixed_prior[3] != float_prior[3]:
            raise RuntimeError(f"frame {index}: the two models disagree on the use of the map")
        # validity does not depend on the guess, so one mask serves every run
        confident = (fixed_prior[2] > 0) & float_prior[2]

        def mae(row):
            return dof_float.angular_error(row[0], row[1], true_x, true_y)[confident].mean()

        distance = np.hypot(fixed_prior[0] - float_prior[0], fixed_prior[1] - float_prior[1])
        row = {
            "frame": index,
            "prior": int(fixed_prior[3]),
            "confident": confident.mean(),
            "fixed_plain": mae(fixed_plain),
            "float_plain": mae(float_plain),
            "fixed_prior": mae(fixed_prior),
            "float_prior": mae(float_prior),
            "close": (distance[confident] <= CLOSE_PX).mean(),
        }
        row["pass"] = (abs(row["fixed_prior"] - row["float_prior"]) <= MAE_LIMIT
                       and row["close"] >= CLOSE_SHARE)
        yield row


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--size", default="960x540")
    parser.add_argument("--frames", type=int, default=12)
    parser.add_argument("--levels", type=int, default=3)
    parser.add_argument("--window-sel", type=int, default=1)
    parser.add_argument("--iterations", type=int, default=1)
    parser.add_argument("--texture-scale", type=float, default=None,
                        help="octave scale of the texture, 1.0 as in a 1920-wide frame "
                             "(default: the frame width over 1920)")
    parser.add_argument("sequences", nargs="*", default=["beyond"],
                        help=f"any of {', '.join(SEQUENCES)}")
    args = parser.parse_args()
    width, height = (int(v) for v in args.size.split("x"))
    cfg = dof_model.Config(width=width, height=height, levels=args.levels,
                           window_sel=args.window_sel, iterations=args.iterations)
    dataclasses.replace(cfg, prior_enable=True).check()

    print(f"size {width}x{height}, L={args.levels}, W={cfg.window}, K={args.iterations}, "
          f"texture scale {args.texture_scale or width / dof_scenes.FULL_WIDTH:.3f}")
    print("MAE in degrees against the known motion over the confident pixels, without and "
          "with the prior map (+m); diff is the difference between the MAE of fixed point with "
          "the map and that of float64, and <=1/8px the share of its vectors within 1/8 px "
          "of float64")
    failed = 0
    for name in args.sequences:
        if name not in SEQUENCES:
            parser.error(f"unknown sequence {name}")
        start = time.time()
        print(f"\n{name}")
        print(f"{'frame':>5} {'prior':>5} {'confident':>9} {'fixed':>7} {'float':>7} "
              f"{'fixed+m':>7} {'float+m':>7} {'diff':>6} {'<=1/8px':>8}  result", flush=True)
        for row in measure(name, cfg, args.frames, args.texture_scale):
            # the target applies to the frames that start from the map
            verdict = ("pass" if row["pass"] else "FAIL") if row["prior"] else "-"
            failed += bool(row["prior"]) and not row["pass"]
            print(f"{row['frame']:5d} {row['prior']:5d} {row['confident']:9.3f} "
                  f"{row['fixed_plain']:7.2f} {row['float_plain']:7.2f} "
                  f"{row['fixed_prior']:7.2f} {row['float_prior']:7.2f} "
                  f"{abs(row['fixed_prior'] - row['float_prior']):6.3f} {row['close']:8.4f}  "
                  f"{verdict}", flush=True)
        print(f"{name}: {time.time() - start:.0f} s")
    print(f"\n{failed} frames with the prior map outside the accuracy target")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

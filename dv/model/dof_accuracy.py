#!/usr/bin/env python3
"""Fixed-point model against the float64 model on the synthetic scenes."""

import argparse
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

# name, scene, bits, seed
SEQUENCES = (
    ("translate", "translate", 12, 101),
    ("translate8", "translate", 8, 102),
    ("rotate", "rotate", 12, 103),
    ("zoom", "zoom", 12, 104),
    ("two_object", "two_object", 12, 105),
)


def measure(name, scene_name, bits, seed, cfg):
    scene = dof_scenes.SCENES[scene_name](cfg.width, cfg.height, seed)
    frames = dof_scenes.frames(scene, 2, bits)
    true_x, true_y = scene.motion(1)
    cfg.input_12bit = bits == 12

    fixed_results = dof_model.flow_sequence(frames, cfg)
    fixed_x, fixed_y, fixed_conf = dof_model.unpack_words(fixed_results[1].words)
    fixed_x = fixed_x / 32.0
    fixed_y = fixed_y / 32.0

    reference = dof_float.pyramid(frames[0], cfg.levels, bits)
    _, float_x, float_y, float_valid, _ = dof_float.flow_frame(frames[1], reference, cfg)

    confident = (fixed_conf > 0) & float_valid
    fixed_error = dof_float.angular_error(fixed_x, fixed_y, true_x, true_y)[confident]
    float_error = dof_float.angular_error(float_x, float_y, true_x, true_y)[confident]
    between = dof_float.angular_error(fixed_x, fixed_y, float_x, float_y)[confident]
    distance = np.hypot(fixed_x - float_x, fixed_y - float_y)[confident]
    row = {
        "name": name,
        "confident": confident.mean(),
        "only_one": ((fixed_conf > 0) != float_valid).mean(),
        "mae_fixed": fixed_error.mean(),
        "mae_float": float_error.mean(),
        "mae_between": between.mean(),
        "close": (distance <= CLOSE_PX).mean(),
        "p95": np.percentile(distance, 95),
    }
    row["pass"] = abs(row["mae_fixed"] - row["mae_float"]) <= MAE_LIMIT and row["close"] >= CLOSE_SHARE
    return row


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--size", default="1920x1080")
    parser.add_argument("--levels", type=int, default=4)
    parser.add_argument("--window-sel", type=int, default=3)
    parser.add_argument("--iterations", type=int, default=1)
    parser.add_argument("--threshold", type=int, default=0)
    parser.add_argument("--median", action="store_true")
    parser.add_argument("sequences", nargs="*")
    args = parser.parse_args()
    width, height = (int(v) for v in args.size.split("x"))

    print(f"size {width}x{height}, L={args.levels}, W={dof_model.window_size(args.window_sel)}, "
          f"K={args.iterations}, threshold {args.threshold}, median {int(args.median)}")
    print(f"{'sequence':12} {'confident':>9} {'one-only':>8} {'MAE fixed':>9} {'MAE float':>9} "
          f"{'AE f-f':>7} {'<=1/8px':>8} {'p95 px':>7} {'seconds':>7}  result")
    failed = 0
    for name, scene_name, bits, seed in SEQUENCES:
        if args.sequences and name not in args.sequences:
            continue
        cfg = dof_model.Config(width=width, height=height, levels=args.levels,
                               window_sel=args.window_sel, iterations=args.iterations,
                               median_en=args.median, conf_threshold=args.threshold)
        start = time.time()
        row = measure(name, scene_name, bits, seed, cfg)
        failed += not row["pass"]
        print(f"{row['name']:12} {row['confident']:9.3f} {row['only_one']:8.4f} "
              f"{row['mae_fixed']:9.3f} {row['mae_float']:9.3f} {row['mae_between']:7.3f} "
              f"{row['close']:8.4f} {row['p95']:7.4f} {time.time() - start:7.1f}  "
              f"{'pass' if row['pass'] else 'FAIL'}", flush=True)
    total = len([s for s in SEQUENCES if not args.sequences or s[0] in args.sequences])
    print(f"{total - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

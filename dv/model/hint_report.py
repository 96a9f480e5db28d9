#!/usr/bin/env python3
import argparse
import copy
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ftb_float  # noqa: E402
import ftb_model  # noqa: E402
import run_case  # noqa: E402
import scene  # noqa: E402

DEFAULT_CASES = ["hint_content", "hint_static", "hint_static_floor", "hint_soft", "hint_soft_floor", "hint_pole_gaze",
                 "hint_turn10", "hint_turn30", "hint_turn100", "hint_turn30_d4",
                 "hint_turn100_d4", "hint_turn30_refresh", "hint_turn100_refresh"]


def unhinted(config):
    plain = copy.copy(config)
    plain.hint_read = False
    return plain


def report(name, out=print):
    start = time.time()
    found, _base, frames = run_case.run_sequence(name)
    view = ftb_model.Scene(found.image)
    surface = found.preload
    worst = 1.0
    for k, (_writes, frame) in enumerate(frames):
        config = frame.config
        plain = ftb_model.render(unhinted(config), view)
        counts = frame.counts
        hits = max(counts["hits"], 1)
        walked = counts["grid_points"]
        differing = int(np.count_nonzero(np.any(frame.rgba != plain.rgba, axis=1)
                                         | (frame.depth != plain.depth)))
        reference, _depth = ftb_float.render(unhinted(config), view)
        float_counts = {}
        hinted_float, _depth = ftb_float.render(config, view, prev_surface=surface,
                                                counts=float_counts)
        quiet = []
        model_share = ftb_float.compare(frame, reference, 0, quiet.append)
        plain_share = ftb_float.compare(plain, reference, 0, quiet.append)
        float_error = np.abs(hinted_float - reference)
        float_share = float(np.mean(np.all(float_error <= ftb_float.TOLERANCE, axis=1)))
        worst = min(worst, model_share)
        out(f"{name} frame {k}: read {int(config.hint_read)}, hinted rays {counts['hinted']} "
            f"of {counts['hits']} hits, skipped points {counts['hint_skipped']} "
            f"of {walked + counts['hint_skipped']}, grid points per hit ray "
            f"{walked / hits:.1f}, samples per hit ray {counts['composited'] / hits:.2f} "
            f"(unhinted {plain.counts['composited'] / hits:.2f}), pixels unlike the unhinted "
            f"frame {differing}, float64 agreement with the unhinted float64 frame: model "
            f"hinted {100 * model_share:.2f}%, model unhinted {100 * plain_share:.2f}%, "
            f"float64 hinted {100 * float_share:.2f}% (float64 skips "
            f"{float_counts.get('hint_skipped', 0)} points)")
        if config.hint_write:
            surface = frame.hint_surface()
    out(f"METRIC {name}_worst_float_agreement {worst:.4f} ({time.time() - start:.1f} s)")
    return worst


def main():
    parser = argparse.ArgumentParser(description="hinted frames against unhinted ones")
    parser.add_argument("--case", action="append", help="hint case, repeatable")
    args = parser.parse_args()
    names = args.case or DEFAULT_CASES
    for name in names:
        if name not in scene.SEQUENCES:
            parser.error(f"unknown hint case {name}")
    for name in names:
        report(name)
    return 0


if __name__ == "__main__":
    sys.exit(main())

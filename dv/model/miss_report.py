#!/usr/bin/env python3
import argparse
import os
import sys
import time
from collections import Counter

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import fp16  # noqa: E402
import ftb_float  # noqa: E402
import ftb_model  # noqa: E402
import run_case  # noqa: E402
import scene  # noqa: E402
from hint_report import unhinted  # noqa: E402

DEFAULT_CASES = ["hint_pole_gaze", "hint_pole_static"]

# inv[i] is within 2^-15.5 of 1/d[i] relative, which moves a grid point less than 2^-14
# on a ray shorter than 2. A point that changes cell and lies this close to the face
# between the two cells in both models is therefore counted as a face crossing.
FACE_LIMIT = 1 << 10

FACE = "fine cell face"
HINT = "hint start"
SLAB = "slab interval"
UNKNOWN = "unclassified"
CLASSES = [FACE, HINT, SLAB, UNKNOWN]


class FloatRays:
    """the float64 model's rays of a configuration"""

    def __init__(self, config, view, blocks):
        self.fine, box = ftb_float.occupancy(view.image)
        float_blocks = ftb_float.blocks_of(config)
        if not (np.array_equal(float_blocks["x0"], blocks["x0"])
                and np.array_equal(float_blocks["y0"], blocks["y0"])):
            raise ValueError("the two models list the blocks of the frame differently")
        self.hit, self.t_near, self.t_far, self.direction, self.origin = \
            ftb_float.generate_rays(config, box, float_blocks)
        self.dt = config.dt * 2.0 ** -19

    def points(self, ray):
        """occupied grid point indices of a ray and the position of every grid point"""
        count = int(np.floor((self.t_far[ray] - self.t_near[ray]) / self.dt)) + 1
        t = self.t_near[ray] + np.arange(count) * self.dt
        pos = self.origin[:, None] + t[None, :] * self.direction[:, ray][:, None]
        pos = np.clip(pos, 0.0, 1.0 - 2.0 ** -24)
        cell = np.minimum((pos * 64).astype(np.int64), 63)
        occupied = np.nonzero(self.fine[cell[0], cell[1], cell[2]])[0]
        return set(int(k) for k in occupied), pos * 2.0 ** 24, cell


def model_points(frame, ray):
    """occupied grid points of a hit ray in the bit-accurate model, the last composited
    one if the ray terminates (else None), the first grid point and the grid point count"""
    samples = frame.samples
    index = int(np.searchsorted(samples["hit_index"], ray))
    start, count = samples["offset"][index], samples["count"][index]
    k = samples["k"][start:start + count]
    used = int(frame.acc["used"][index])
    last = int(k[used - 1]) if frame.acc["terminated"][index] else None
    return (set(int(v) for v in k), last, int(samples["first_point"][index]),
            int(samples["points"][index]))


def face_crossing(model_pos, float_pos, float_cell):
    """axes and distances of a crossing within FACE_LIMIT, or None"""
    model_cell = model_pos >> 18
    crossed = []
    for axis in range(3):
        if model_cell[axis] == float_cell[axis]:
            continue
        if abs(int(model_cell[axis]) - int(float_cell[axis])) != 1:
            return None
        face = max(int(model_cell[axis]), int(float_cell[axis])) << 18
        distance = int(model_pos[axis]) - face
        if abs(distance) > FACE_LIMIT or abs(float_pos[axis] - face) > FACE_LIMIT:
            return None
        crossed.append(f"{'xyz'[axis]} face {face}, model {distance:+d}, "
                       f"float {float_pos[axis] - face:+.1f}")
    return crossed or None


def classify(config, frame, exact, ray):
    """class of a missed ray and one line per grid point that differs"""
    model_hit = bool(frame.rays["hit"][ray])
    if model_hit != bool(exact.hit[ray]):
        return SLAB, [f"hit in the model {int(model_hit)}, in float64 {int(exact.hit[ray])}"]
    if not model_hit:
        return UNKNOWN, ["missing ray in both models"]

    t_near = int(frame.rays["t_near"][ray])
    shift = t_near - exact.t_near[ray] * 2.0 ** 19
    if abs(shift) >= config.dt / 2:
        return SLAB, [f"t_near {t_near} against {exact.t_near[ray] * 2.0 ** 19:.1f}"]

    occupied, last, first_point, points = model_points(frame, ray)
    float_occupied, float_pos, float_cell = exact.points(ray)
    differing = sorted(k for k in occupied ^ float_occupied if last is None or k <= last)
    if not differing:
        return UNKNOWN, ["same samples up to termination"]

    classes, lines = set(), []
    direction = frame.rays["dir"][:, [ray]]
    for k in differing:
        change = "lost" if k in float_occupied else "gained"
        if change == "lost" and k < first_point:
            classes.add(HINT)
            lines.append(f"grid point {k} lost before the hint start {first_point}")
            continue
        if k >= points or k >= len(float_cell[0]):
            classes.add(SLAB)
            lines.append(f"grid point {k} {change}, {points} grid points in the model "
                         f"and {len(float_cell[0])} in float64")
            continue
        model_pos = ftb_model.positions(config, direction, np.array([t_near + k * config.dt]))[:, 0]
        crossed = face_crossing(model_pos, float_pos[:, k], float_cell[:, k])
        if crossed is None:
            classes.add(UNKNOWN)
            lines.append(f"grid point {k} {change}, model cell {list(model_pos >> 18)}, "
                         f"float64 cell {list(float_cell[:, k])}")
            continue
        classes.add(FACE)
        lines.append(f"grid point {k} {change}, " + "; ".join(crossed))
    if UNKNOWN in classes:
        return UNKNOWN, lines
    return " and ".join(c for c in CLASSES if c in classes), lines


def report(name, out=print):
    """every miss of a sequence with its class, and the count of unclassified misses"""
    found, _base, frames = run_case.run_sequence(name)
    view = ftb_model.Scene(found.image)
    surface = found.preload
    unexplained = 0
    for number, (_writes, sequence_frame) in enumerate(frames):
        config = sequence_frame.config
        reference, _depth = ftb_float.render(unhinted(config), view)
        variants = [("unhinted", unhinted(config), None)]
        if config.hint_read:
            variants.insert(0, ("hinted", config, surface))
        for label, variant, prev_surface in variants:
            frame = ftb_model.render(variant, view, keep=True, prev_surface=prev_surface)
            if variant is config and not np.array_equal(frame.rgba, sequence_frame.rgba):
                raise ValueError(f"{name} frame {number} differs from the sequence's own run")
            model = fp16.DECODE[frame.rgba]
            error = np.abs(model - reference)
            misses = np.nonzero(~np.all(error <= ftb_float.TOLERANCE, axis=1))[0]
            exact = FloatRays(variant, view, frame.blocks)
            width = 16 * config.width
            tally = Counter()
            for pixel in misses:
                ray = int(frame.blocks["source"][pixel])
                kind, lines = classify(variant, frame, exact, ray)
                tally[kind] += 1
                y, x = divmod(int(pixel), width)
                out(f"{name} frame {number} {label} pixel ({x}, {y}): difference "
                    f"{error[pixel].max():.5f}, model "
                    f"{' '.join(f'{v:.5f}' for v in model[pixel])}, float64 "
                    f"{' '.join(f'{v:.5f}' for v in reference[pixel])}, {kind}")
                for line in lines:
                    out(f"    {line}")
            share = 1.0 - len(misses) / len(model)
            summary = ", ".join(f"{kind} {tally[kind]}" for kind in CLASSES if tally[kind])
            out(f"{name} frame {number} {label}: {len(misses)} misses of {len(model)} pixels "
                f"({100 * share:.2f}% agree){': ' + summary if summary else ''}")
            unexplained += tally[UNKNOWN]
        if config.hint_write:
            surface = sequence_frame.hint_surface()
    return unexplained


def main():
    parser = argparse.ArgumentParser(description="misses against the float64 model, by cause")
    parser.add_argument("--case", action="append", help="hint case, repeatable")
    args = parser.parse_args()
    names = args.case or DEFAULT_CASES
    for name in names:
        if name not in scene.SEQUENCES:
            parser.error(f"unknown hint case {name}")

    start = time.time()
    unexplained = sum(report(name) for name in names)
    print(f"{unexplained} unclassified misses ({time.time() - start:.1f} s)")
    return 1 if unexplained else 0


if __name__ == "__main__":
    sys.exit(main())

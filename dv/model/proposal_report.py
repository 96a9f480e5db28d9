#!/usr/bin/env python3
import argparse
import copy
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import fp16  # noqa: E402
import ftb_float  # noqa: E402
import ftb_model  # noqa: E402
import run_case  # noqa: E402
import scene  # noqa: E402

DEFAULT_CASES = ["proposal_content_a", "proposal_content_b", "proposal_content_c",
                 "proposal_soft_a", "proposal_soft_b", "proposal_soft_c"]


def without_proposals(config):
    plain = copy.copy(config)
    plain.proposal = False
    return plain


def within(first, second):
    return float(np.mean(np.all(np.abs(first - second) <= ftb_float.TOLERANCE, axis=1)))


def report(name, limit=20, out=print):
    start = time.time()
    image, _writes, _base, frame = run_case.run(name)
    view = ftb_model.Scene(image)
    config = frame.config
    plain = ftb_model.render(without_proposals(config), view)
    counts, other = frame.counts, plain.counts
    hits = max(counts["hits"], 1)
    out(f"{name}: P {config.p}, WMIN 0x{config.wmin:04X}, {counts['hits']} hit rays of "
        f"{counts['rays']}")
    out(f"  proposal samples per hit ray {counts['proposal'] / hits:.2f}, main samples per hit ray "
        f"{counts['main'] / hits:.2f}, without proposals {other['composited'] / hits:.2f}")
    out(f"  segments per hit ray {counts['segments'] / hits:.2f} "
        f"({counts['proposal_segments']} proposal), without proposals "
        f"{other['segments'] / hits:.2f}, terminated rays {counts['terminated']} "
        f"(without proposals {other['terminated']})")

    reference, _depth = ftb_float.render(config, view)
    plain_reference, _depth = ftb_float.render(without_proposals(config), view)
    out("  float64 agreement with proposals:")
    share = ftb_float.compare(frame, reference, limit, lambda line: out("    " + line))
    model, plain_model = fp16.DECODE[frame.rgba], fp16.DECODE[plain.rgba]
    unlike = int(np.count_nonzero(np.any(frame.rgba != plain.rgba, axis=1)
                                  | (frame.depth != plain.depth)))
    error = np.abs(model - plain_model)
    out(f"  against the frame without proposals: bit-accurate {unlike} pixels unlike of "
        f"{len(model)}, {100 * within(model, plain_model):.2f}% within 2^-8, largest "
        f"difference {error.max():.4f}; float64 {100 * within(reference, plain_reference):.2f}% "
        f"within 2^-8, largest difference {np.abs(reference - plain_reference).max():.4f}")
    out(f"METRIC {name}_float_agreement {share:.4f} ({time.time() - start:.1f} s)")
    return share


def main():
    parser = argparse.ArgumentParser(description="frames with proposals against float64 and "
                                                 "against the frames without proposals")
    parser.add_argument("--case", action="append", help="proposal case, repeatable")
    parser.add_argument("--limit", type=int, default=20, help="misses to print")
    args = parser.parse_args()
    names = args.case or DEFAULT_CASES
    for name in names:
        if name not in scene.CASES:
            parser.error(f"unknown case {name}")
    for name in names:
        report(name, args.limit)
    return 0


if __name__ == "__main__":
    sys.exit(main())

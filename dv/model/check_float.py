#!/usr/bin/env python3
import argparse
import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ftb_float  # noqa: E402
import ftb_model  # noqa: E402
import run_case  # noqa: E402
import scene  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description="bit-accurate model against float64")
    parser.add_argument("--case", default="content")
    parser.add_argument("--seed", type=int, default=scene.SEED)
    parser.add_argument("--limit", type=int, default=20, help="misses to print")
    args = parser.parse_args()
    if args.case not in scene.CASES:
        parser.error(f"unknown case {args.case}, one of {', '.join(scene.CASES)}")

    start = time.time()
    image, _writes, _base, frame = run_case.run(args.case, args.seed)
    middle = time.time()
    reference, depth = ftb_float.render(frame.config, ftb_model.Scene(image))
    end = time.time()
    print(f"case {args.case}: bit-accurate model {middle - start:.1f} s "
          f"(scene included), float64 model {end - middle:.1f} s")
    share = ftb_float.compare(frame, reference, args.limit)
    print(f"METRIC {args.case}_float_agreement {share:.4f}")
    hits = frame.depth > 0
    if hits.any():
        error = abs(frame.depth.astype(float) - depth)[hits]
        print(f"depth: max difference {error.max():.1f}, mean {error.mean():.2f} "
              f"over {int(hits.sum())} pixels")
    return 0


if __name__ == "__main__":
    sys.exit(main())

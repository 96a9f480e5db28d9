#!/usr/bin/env python3
"""Collect the METRIC lines of a test run and print them against their targets."""

import pathlib
import re
import sys

# name, target, direction, what it measures
TARGETS = [
    ("content_enc_issue_fraction", 0.90, ">=", "encoder issue fraction after fill, content frame"),
    ("content_float_agreement", 0.99, ">=", "pixels within 2^-8 of the float64 model, content frame"),
    ("empty_frame_rays_per_cycle", 4.0, ">=", "empty scene, rays per cycle, frame level"),
    ("miss_ray_table_rays_per_cycle", 4.0, ">=", "rays per cycle on the ray path, all-miss frame"),
    ("mlp_fixed256_unit_issue_rate", 1.0, ">=", "MLP issues per cycle at a fixed 256-cycle latency, tag manager alone"),
]


def main():
    build = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "build")
    found = {}
    for log in sorted(build.rglob("*.log")):
        for match in re.finditer(r"^METRIC (\S+) (\S+)$", log.read_text(errors="replace"), re.M):
            found[match.group(1)] = float(match.group(2))
    missing = [name for name, *_ in TARGETS if name not in found]
    print("measured figures")
    for name, target, direction, text in TARGETS:
        if name not in found:
            print(f"  {name:34s} {'absent':>9s}  target {direction} {target}  ({text})")
            continue
        value = found[name]
        met = value >= target if direction == ">=" else value <= target
        print(f"  {name:34s} {value:9.4f}  target {direction} {target}  {'met' if met else 'MISSED'}  ({text})")
    for name in sorted(set(found) - {t[0] for t in TARGETS}):
        print(f"  {name:34s} {found[name]:9.4f}")
    if missing:
        sys.exit("figures absent from the test logs: " + ", ".join(missing))


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Collect the METRIC and NOTE lines of a test run and print them against their targets."""

import pathlib
import re
import sys

# name, target, direction, what it measures
TARGETS = [
    ("content_enc_issue_fraction", 0.90, ">=", "encoder issue fraction after fill, content frame"),
    ("content_squash_fraction", 0.10, "<", "squashed over emitted samples, content frame"),
    ("content_float_agreement", 0.99, ">=", "pixels within 2^-8 of the float64 model, content frame"),
    ("empty_frame_rays_per_cycle", 4.0, ">=", "empty scene, rays per cycle, frame level"),
    ("miss_ray_table_rays_per_cycle", 4.0, ">=", "rays per cycle on the ray path, all-miss frame"),
    ("mlp_fixed256_unit_issue_rate", 1.0, ">=", "MLP issues per cycle at a fixed 256-cycle latency, tag manager alone"),
]

# figures printed beside a target figure, with what they mean
COMPANIONS = [
    ("empty_ray_table_rays_per_cycle", "empty scene, rays taken by the ray table per cycle while rays arrive"),
    ("empty_ray_path_rays_per_cycle", "empty scene, rays per cycle from the start to the last tile's write"),
    ("content_slots_peak", "content frame, peak ray table slots in use"),
    ("content_slots_mean", "content frame, mean ray table slots in use"),
    ("content_segment_mean_length", "content frame, samples emitted per segment"),
    ("content_bin_mean_at_close", "content frame, samples per closed bin"),
    ("content_bin_peak_aged", "content frame, largest bin closed by age"),
    ("content_bins_aged_share", "content frame, share of bins closed by age"),
]


def main():
    build = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "build")
    found = {}
    notes = []
    for log in sorted(build.rglob("*.log")):
        text = log.read_text(errors="replace")
        test = log.stem
        for match in re.finditer(r"^METRIC (\S+) (\S+)$", text, re.M):
            found[match.group(1)] = (float(match.group(2)), test)
        for match in re.finditer(r"^NOTE (\S+) (.*)$", text, re.M):
            notes.append((match.group(1), match.group(2), test))
    missing = [name for name, *_ in TARGETS if name not in found]
    print("measured figures (name, value, target, test that measured it)")
    for name, target, direction, text in TARGETS:
        if name not in found:
            print(f"  {name:34s} {'absent':>9s}  target {direction} {target}  ({text})")
            continue
        value, test = found[name]
        met = value >= target if direction == ">=" else value < target
        print(f"  {name:34s} {value:9.4f}  target {direction} {target}  {'met' if met else 'MISSED'}"
              f"  [{test}]  ({text})")
    for name, text in COMPANIONS:
        if name in found:
            value, test = found[name]
            print(f"  {name:34s} {value:9.4f}  [{test}]  ({text})")
    for name, text, test in notes:
        print(f"  {name:34s} {text}  [{test}]")
    shown = {t[0] for t in TARGETS} | {c[0] for c in COMPANIONS}
    for name in sorted(set(found) - shown):
        value, test = found[name]
        print(f"  {name:34s} {value:9.4f}  [{test}]")
    if missing:
        sys.exit("figures absent from the test logs: " + ", ".join(missing))


if __name__ == "__main__":
    main()

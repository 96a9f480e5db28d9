#!/usr/bin/env python3
import argparse
import json
import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ftb_model  # noqa: E402
import scene  # noqa: E402


COUNT_FILE_KEYS = ("rays", "hits", "composited", "terminated", "occupied", "segments", "term_last",
                   "tiles")


def beats(data):
    """hex lines of 32-byte beats, bit 255 first"""
    lines = []
    for start in range(0, len(data), 32):
        lines.append(data[start:start + 32][::-1].hex())
    return "\n".join(lines) + "\n"


def run(name, seed=scene.SEED):
    """scene, register writes and the model's frame of a case"""
    image, writes = scene.build(name, seed)
    registers = ftb_model.Registers()
    for offset, value in writes:
        if registers.write(offset, value):
            raise ValueError(f"register write refused at {offset:03x}")
    base = registers.load_scene()
    config = registers.start_frame()
    if config is None:
        raise ValueError(f"frame start refused for case {name}")
    frame = ftb_model.render(config, ftb_model.Scene(image))
    return image, writes, base, frame


def write_case(name, out, seed=scene.SEED):
    os.makedirs(out, exist_ok=True)
    start = time.time()
    image, writes, base, frame = run(name, seed)
    elapsed = time.time() - start
    config = frame.config
    rgba = frame.rgba_surface()
    depth = frame.depth_surface()

    with open(os.path.join(out, "scene.hex"), "w") as handle:
        handle.write(beats(image))
    with open(os.path.join(out, "regs.txt"), "w") as handle:
        for offset, value in writes:
            handle.write(f"{offset:03x} {value:08x}\n")
    with open(os.path.join(out, "expected_rgba.hex"), "w") as handle:
        handle.write(beats(rgba))
    with open(os.path.join(out, "expected_depth.hex"), "w") as handle:
        handle.write(beats(depth))

    layout = [
        ("scene_base", base), ("scene_beats", len(image) // 32),
        ("rgba_base", config.rgba_base), ("rgba_beats", len(rgba) // 32),
        ("depth_base", config.depth_base), ("depth_beats", len(depth) // 32),
        ("tiles_x", config.width), ("tiles_y", config.height),
    ]
    with open(os.path.join(out, "layout.txt"), "w") as handle:
        for key, value in layout:
            handle.write(f"{key} {value:x}\n")

    counts = frame.counts
    with open(os.path.join(out, "counts.txt"), "w") as handle:
        for key in COUNT_FILE_KEYS:
            handle.write(f"{key} {counts[key]:x}\n")
    summary = dict(case=name, seed=scene.case_seed(name, seed), size=[config.width, config.height],
                   model_seconds=round(elapsed, 2), **counts)
    with open(os.path.join(out, "model.json"), "w") as handle:
        json.dump(summary, handle, indent=2)
        handle.write("\n")
    return summary


def main():
    parser = argparse.ArgumentParser(description="write a test case for the testbench")
    parser.add_argument("--case", help="case name")
    parser.add_argument("--out", help="output folder")
    parser.add_argument("--seed", type=int, default=scene.SEED)
    parser.add_argument("--list", action="store_true", help="list the cases")
    args = parser.parse_args()
    if args.list:
        print("\n".join(scene.CASES))
        return 0
    if not args.case or not args.out:
        parser.error("--case and --out are required")
    if args.case not in scene.CASES:
        parser.error(f"unknown case {args.case}, one of {', '.join(scene.CASES)}")
    summary = write_case(args.case, args.out, args.seed)
    print(json.dumps(summary))
    return 0


if __name__ == "__main__":
    sys.exit(main())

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
                   "tiles", "hinted", "hint_skipped", "proposal", "main")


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


def run_sequence(name, seed=scene.SEED):
    """scene, register writes and model frames of a hint case, frame after frame

    Every frame reads the hint surface that an earlier frame wrote at its
    PREV_HINT_BASE, or the case's preloaded surface.
    """
    found = scene.build_sequence(name, seed)
    registers = ftb_model.Registers()
    memory = {}
    frames = []
    base = None
    image = ftb_model.Scene(found.image)
    for k, writes in enumerate(found.frames):
        for offset, value in writes:
            if registers.write(offset, value):
                raise ValueError(f"register write refused at {offset:03x}")
        if k == 0:
            base = registers.load_scene()
            config = registers.start_frame()
            if found.preload is not None:
                memory[config.prev_hint_base] = found.preload
        else:
            config = registers.start_frame()
        if config is None:
            raise ValueError(f"frame {k} of case {name} refused")
        surface = None
        if config.hint_read:
            if config.prev_hint_base not in memory:
                raise ValueError(f"frame {k} of case {name} reads a surface never written")
            surface = memory[config.prev_hint_base]
        frame = ftb_model.render(config, image, prev_surface=surface)
        if config.hint_write:
            memory[config.hint_base] = frame.hint_surface()
        frames.append((writes, frame))
    return found, base, frames


def hint_pairs(frame, frames=None, preload=False):
    config = frame.config
    tiles = config.width * config.height
    pairs = [("frames", frames)] if frames is not None else []
    pairs += [("hint_base", config.hint_base), ("hint_beats", tiles if config.hint_write else 0),
              ("prev_hint_base", config.prev_hint_base),
              ("prev_hint_beats", tiles if config.hint_read else 0),
              ("read", int(config.hint_read)), ("write", int(config.hint_write))]
    if frames is not None:
        pairs.append(("preload", int(preload)))
    return pairs


def write_pairs(path, pairs):
    with open(path, "w") as handle:
        for key, value in pairs:
            handle.write(f"{key} {value:x}\n")


def write_frame(out, writes, frame, layout, scene_image=None):
    """the files of one frame: registers, expected surfaces and counts"""
    os.makedirs(out, exist_ok=True)
    if scene_image is not None:
        with open(os.path.join(out, "scene.hex"), "w") as handle:
            handle.write(beats(scene_image))
    with open(os.path.join(out, "regs.txt"), "w") as handle:
        for offset, value in writes:
            handle.write(f"{offset:03x} {value:08x}\n")
    with open(os.path.join(out, "expected_rgba.hex"), "w") as handle:
        handle.write(beats(frame.rgba_surface()))
    with open(os.path.join(out, "expected_depth.hex"), "w") as handle:
        handle.write(beats(frame.depth_surface()))
    if frame.config.hint_write:
        with open(os.path.join(out, "expected_hint.hex"), "w") as handle:
            handle.write(beats(frame.hint_surface()))
    write_pairs(os.path.join(out, "layout.txt"), layout)
    write_pairs(os.path.join(out, "counts.txt"),
                [(key, frame.counts[key]) for key in COUNT_FILE_KEYS])


def write_sequence(name, out, seed=scene.SEED):
    start = time.time()
    found, base, frames = run_sequence(name, seed)
    elapsed = time.time() - start
    config = frames[0][1].config
    rgba_beats = len(frames[0][1].rgba_surface()) // 32
    layout = [
        ("scene_base", base), ("scene_beats", len(found.image) // 32),
        ("rgba_base", config.rgba_base), ("rgba_beats", rgba_beats),
        ("depth_base", config.depth_base), ("depth_beats", rgba_beats // 4),
        ("tiles_x", config.width), ("tiles_y", config.height),
    ]
    for k, (writes, frame) in enumerate(frames):
        folder = out if k == 0 else os.path.join(out, f"frame{k}")
        write_frame(folder, writes, frame, layout, found.image if k == 0 else None)
        pairs = hint_pairs(frame, len(frames), found.preload is not None) if k == 0 else \
            hint_pairs(frame)
        write_pairs(os.path.join(folder, "hint.txt"), pairs)
    if found.preload is not None:
        with open(os.path.join(out, "prev_hint.hex"), "w") as handle:
            handle.write(beats(found.preload))
    summary = dict(case=name, seed=scene.case_seed(name, seed), size=[config.width, config.height],
                   frames=len(frames), model_seconds=round(elapsed, 2),
                   counts=[frame.counts for _writes, frame in frames])
    with open(os.path.join(out, "model.json"), "w") as handle:
        json.dump(summary, handle, indent=2)
        handle.write("\n")
    return dict(case=name, frames=len(frames), model_seconds=round(elapsed, 2),
                hinted=[frame.counts["hinted"] for _writes, frame in frames],
                hint_skipped=[frame.counts["hint_skipped"] for _writes, frame in frames])


def write_case(name, out, seed=scene.SEED):
    if name in scene.SEQUENCES:
        return write_sequence(name, out, seed)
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
    names = list(scene.CASES) + list(scene.SEQUENCES)
    if args.list:
        print("\n".join(names))
        return 0
    if not args.case or not args.out:
        parser.error("--case and --out are required")
    if args.case not in names:
        parser.error(f"unknown case {args.case}, one of {', '.join(names)}")
    summary = write_case(args.case, args.out, args.seed)
    print(json.dumps(summary))
    return 0


if __name__ == "__main__":
    sys.exit(main())

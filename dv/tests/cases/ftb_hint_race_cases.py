#!/usr/bin/env python3
"""Cases of the hint race and error tests of the top-level testbench.

Every expected surface and count comes from the reference model. The frames
read a made-up surface whose fronts lie deeper than the frame's own, so that
hinted rays skip content and the image shows which rays read hints.
"""
import argparse
import json
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import numpy as np  # noqa: E402

import ftb_model  # noqa: E402
import run_case  # noqa: E402
import scene  # noqa: E402

# a front 200 hint units deeper is 25 grid points at DT 0x2000 and 8 at DT 0x6000
FRONT_SHIFT = 200
RACE_DT = 0x2000

# 129x1 tiles, so the row read around tile 127 crosses 4 KiB between tiles 127 and 128; the box
# sits near the right end of the strip, where the failing work tiles lie
SPLIT_WIDTH = 129
SPLIT_FOCAL = 250.0
SPLIT_CENTER_X = 2008
SPLIT_FAIL_TILES = ((127, 0), (124, 0))
SPLIT_KEEP_TILES = ((125, 0), (126, 0), (128, 0))

# the content scene framed loosely and sampled coarsely, so that a 16x16 frame stays short
STALE_SIZE = 16
STALE_HALF_ANGLE = 0.6
STALE_DT = 0x6000


def config_of(writes, stale=False):
    registers = ftb_model.Registers()
    for offset, value in writes:
        if registers.write(offset, value):
            raise ValueError(f"register write refused at {offset:03x}")
    base = registers.load_scene()
    if stale:
        registers.hint_write_error()
    config = registers.start_frame()
    if config is None:
        raise ValueError("frame start refused")
    return base, config


def deeper_surface(config, model_scene):
    """the frame's own hint surface with every nonzero front moved FRONT_SHIFT deeper"""
    own = ftb_model.render(config, model_scene).hint_surface()
    own = np.frombuffer(own, dtype="<u2").astype(np.int64)
    front = np.minimum((own >> 2) + np.where(own >> 2 > 0, FRONT_SHIFT, 0), 0x3FFF)
    return ((front << 2) | (own & 3)).astype("<u2").tobytes()


def tile_pixels(frame, tx, ty):
    config = frame.config
    pixels = frame.rgba.reshape(16 * config.height, 16 * config.width, 4)
    return pixels[16 * ty:16 * ty + 16, 16 * tx:16 * tx + 16]


def tile_hints(frame, tx, ty):
    """rays of output tile (tx, ty) with a nonzero hint, at rate 1"""
    x0, y0 = frame.blocks["x0"], frame.blocks["y0"]
    inside = (x0 >> 4 == tx) & (y0 >> 4 == ty)
    return int(np.count_nonzero(frame.ray_hints[inside]))


def layout_of(base, image, frame):
    config = frame.config
    rgba_beats = len(frame.rgba_surface()) // 32
    return [
        ("scene_base", base), ("scene_beats", len(image) // 32),
        ("rgba_base", config.rgba_base), ("rgba_beats", rgba_beats),
        ("depth_base", config.depth_base), ("depth_beats", rgba_beats // 4),
        ("tiles_x", config.width), ("tiles_y", config.height),
    ]


def write_folder(out, writes, frame, base, image, preload=None):
    run_case.write_frame(out, writes, frame, layout_of(base, image, frame), image)
    run_case.write_pairs(os.path.join(out, "hint.txt"),
                         run_case.hint_pairs(frame, 1, preload is not None))
    if preload is not None:
        with open(os.path.join(out, "prev_hint.hex"), "w") as handle:
            handle.write(run_case.beats(preload))


def split_registers(rng):
    image = scene.content_image(rng)
    half_angle = float(np.arctan(8 * SPLIT_WIDTH / SPLIT_FOCAL))
    regs = scene.content_registers(SPLIT_WIDTH, 1)
    regs += scene.camera_registers(SPLIT_WIDTH, 1, scene.FRONT_EYE, scene.CENTER, half_angle)
    regs += [("PRINCIPAL", (16 * SPLIT_CENTER_X) | (16 * 8 << 16)), ("DT", RACE_DT)]
    return image, regs


def write_split_fail(out, seed):
    """one frame of 129x1 tiles whose hint reads fail in two work tiles, one of them split"""
    rng = np.random.default_rng(scene.case_seed("hint_split_fail", seed))
    image, regs = split_registers(rng)
    write_only = scene.register_writes(
        regs + [("HINT_CTRL", scene.hint_ctrl(read=False, write=True))] + scene.hint_surfaces(1))
    hinted = scene.register_writes(regs + [("HINT_CTRL", scene.hint_ctrl())] + scene.hint_surfaces(0))
    model_scene = ftb_model.Scene(image)
    preload = deeper_surface(config_of(write_only)[1], model_scene)

    base, config = config_of(hinted)
    clean = ftb_model.render(config, model_scene, keep=True, prev_surface=preload)
    failed = ftb_model.render(config, model_scene, prev_surface=preload, read_errors=SPLIT_FAIL_TILES)
    for tx, ty in SPLIT_FAIL_TILES:
        if tile_hints(clean, tx, ty) == 0:
            raise ValueError(f"no ray of work tile ({tx}, {ty}) has a hint")
        if np.array_equal(tile_pixels(clean, tx, ty), tile_pixels(failed, tx, ty)):
            raise ValueError(f"the failing read of work tile ({tx}, {ty}) leaves its image unchanged")
    for tx, ty in SPLIT_KEEP_TILES:
        if tile_hints(clean, tx, ty) == 0:
            raise ValueError(f"no ray of work tile ({tx}, {ty}) beside the failing ones has a hint")
        if not np.array_equal(tile_pixels(clean, tx, ty), tile_pixels(failed, tx, ty)):
            raise ValueError(f"work tile ({tx}, {ty}) changed with the reads of others")
    if failed.counts["hinted"] == 0:
        raise ValueError("no hinted ray is left outside the failing work tiles")

    write_folder(out, hinted, failed, base, image, preload)
    pairs = []
    for k, (tx, ty) in enumerate(SPLIT_FAIL_TILES):
        pairs += [(f"tx{k}", tx), (f"ty{k}", ty)]
    # kept out of hint.txt, whose keys the case reader checks
    run_case.write_pairs(os.path.join(out, "read_errors.txt"), pairs)
    return dict(case="hint_split_fail", hinted=failed.counts["hinted"],
                clean_hinted=clean.counts["hinted"], hits=failed.counts["hits"])


def stale_frames(seed):
    rng = np.random.default_rng(scene.case_seed("hint_stale_read", seed))
    image, regs = scene.case_content(rng, STALE_SIZE, STALE_SIZE)
    regs = regs + scene.camera_registers(STALE_SIZE, STALE_SIZE, scene.FRONT_EYE, scene.CENTER, STALE_HALF_ANGLE)
    regs += [("DT", STALE_DT)]
    write_only = scene.register_writes(
        regs + [("HINT_CTRL", scene.hint_ctrl(read=False, write=True))] + scene.hint_surfaces(1))
    model_scene = ftb_model.Scene(image)
    preload = deeper_surface(config_of(write_only)[1], model_scene)
    return image, regs, model_scene, preload


def write_stale(name, out, seed):
    """16x16 tiles reading the made-up surface, and the same registers under STALE"""
    image, regs, model_scene, preload = stale_frames(seed)
    hinted = scene.register_writes(regs + [("HINT_CTRL", scene.hint_ctrl())] + scene.hint_surfaces(0))
    if name == "hint_stale_read":
        base, config = config_of(hinted)
        frame = ftb_model.render(config, model_scene, prev_surface=preload)
        plain = ftb_model.render(config_of(hinted, stale=True)[1], model_scene)
        if frame.counts["hinted"] == 0 or frame.rgba_surface() == plain.rgba_surface():
            raise ValueError("the made-up hints leave the image unchanged")
        write_folder(out, hinted, frame, base, image, preload)
    else:
        writes = scene.register_writes(regs + [("HINT_CTRL", scene.hint_ctrl())] + scene.hint_surfaces(1))
        base, config = config_of(writes, stale=True)
        if config.hint_read:
            raise ValueError("the frame under STALE reads hints")
        frame = ftb_model.render(config, model_scene)
        write_folder(out, writes, frame, base, image)
    return dict(case=name, hinted=frame.counts["hinted"], hits=frame.counts["hits"])


CASES = ("hint_split_fail", "hint_stale_read", "hint_stale_plain")


def main():
    parser = argparse.ArgumentParser(description="write a case of the hint race and error tests")
    parser.add_argument("--case", required=True, choices=CASES)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=scene.SEED)
    args = parser.parse_args()
    if args.case == "hint_split_fail":
        summary = write_split_fail(args.out, args.seed)
    else:
        summary = write_stale(args.case, args.out, args.seed)
    print(json.dumps(summary))
    return 0


if __name__ == "__main__":
    sys.exit(main())

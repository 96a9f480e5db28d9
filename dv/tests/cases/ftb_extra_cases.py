#!/usr/bin/env python3
"""Cases of the top-level testbench that the model's scene set does not hold.

The scenes and every expected surface come from the reference model; this
script only chooses cameras and registers. It writes the same files as
run_case.py.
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

LOWEST = -8.0
HIGHEST = 9.0 - 2.0 ** -19


def far_camera(eye, rng):
    regs = scene.content_registers(2, 2)
    regs += scene.camera_registers(2, 2, eye, scene.CENTER, 0.07)
    regs += [("DT", 0x8000)]
    return scene.content_image(rng), regs


def case_origin_lo(rng):
    return far_camera((LOWEST, LOWEST, LOWEST), rng)


def case_origin_hi(rng):
    return far_camera((HIGHEST, HIGHEST, HIGHEST), rng)


def axis_camera(face, rng):
    """identity rotation, principal point on the center of pixel (16, 16)

    The eye sits on a face of the occupied box, so the parallel rays of row 16
    and column 16 run exactly on the box planes.
    """
    image = scene.content_image(rng)
    lo, hi = ftb_model.Scene(image).box
    pick = lo if face == "lower" else [h + 1 for h in hi]
    eye = (pick[0] / 16.0, pick[1] / 16.0, -0.5)
    regs = scene.content_registers(2, 2)
    words = scene.look_at(eye, tuple(np.array(eye) + np.array([0.0, 0.0, 1.0])))
    regs += [(f"POSE{i}", word) for i, word in enumerate(words)]
    regs += [("PRINCIPAL", (16 * 16 + 8) | ((16 * 16 + 8) << 16))]
    return image, regs


def case_axis(rng):
    # the parallel rays start on the lower x and y faces of the box and hit
    return axis_camera("lower", rng)


def case_axis_edge(rng):
    # the parallel rays start on the upper faces and miss
    return axis_camera("upper", rng)


def small_with(rng, extra):
    image, regs = scene.case_small(rng)
    return image, regs + extra


def case_small_policy(rng):
    # another segment table and contact count, the image must equal the small case
    return small_with(rng, [("SEG_TABLE0", 0x1357F8A2), ("SEG_TABLE1", 0x8642E319),
                            ("CONTACT", 7)])


def case_small_floor(rng):
    # samples whose optical depth x lies below 1/16 become transparent, which must change the image
    return small_with(rng, [("ALPHA_FLOOR", 0x1000)])


def case_thresh_zero(rng):
    return small_with(rng, [("T_THRESH", 0)])


def case_thresh_max(rng):
    # above 1.0, every ray ends at its first composited sample
    return small_with(rng, [("T_THRESH", 0xFFFFFF)])


# Columns of coarse cells at x = 4, 8 and 12, full in their last layer along z
# and elsewhere occupied only in the fine cells of the highest x quarter, which
# no ray crosses before that layer. A camera looking down z from far away with
# one pixel column per coarse cell puts them in front of columns 12, 16 and 20,
# all in marcher lane 0, whose rays then examine every grid point through the
# box while the rays of the other lanes skip empty coarse cells. Every ray of
# lane 0 that hits has 16 samples, all at the far end.
WALK_COLUMNS = (4, 8, 12)


def walk_grids():
    coarse = np.zeros(4096, dtype=bool)
    words = np.zeros(4096, dtype=np.uint64)
    for cx in WALK_COLUMNS:
        for cy in range(16):
            for cz in range(16):
                cell = cx + 16 * cy + 256 * cz
                coarse[cell] = True
                words[cell] = np.uint64(0xFFFF_FFFF_FFFF_FFFF if cz == 15 else 0x8888_8888_8888_8888)
    packed = np.packbits(coarse.reshape(512, 8), axis=1, bitorder="little")
    return packed.tobytes(), words.astype("<u8").tobytes()


def case_lane_walk(rng):
    field = scene.Field([((0.5, 0.5, 0.97), 0.6, 0.7, -0.3)])
    image = bytearray(scene.scene_image(field, scene.effective_levels(scene.reset_levels()),
                                        scene.HASH_RESET, rng, opacity=0.5))
    coarse, fine = walk_grids()
    image[0:len(coarse)] = coarse
    image[0x1000:0x1000 + len(fine)] = fine
    regs = scene.content_registers(2, 4)
    regs += scene.camera_registers(2, 4, (0.5, 0.5, -7.5), (0.5, 0.5, 0.5), np.arctan(0.125))
    # rows at half the column pitch, so twice the rays enter each column of cells
    inv_f = dict(regs)["INV_FX"]
    regs += [("INV_FY", inv_f // 2), ("DT", 0x800)]
    return bytes(image), regs


# Level 15 at resolution 3 with K0 = 0x7FF and K1 = K2 = 0 puts every corner with x >= 2 on
# entry 2047 of level 15, the last beat of the scene image, so every sample at x >= 1/3 reads
# that beat. Level 15 feature 0 is the MLP's sigma control input, and the stale copy holds 65504
# there, which makes those samples opaque.
LATE_HASH = (0x7FF, 0, 0)


def late_levels():
    words = scene.reset_levels()
    words[15] = 3
    return words


def case_late_beats(rng):
    words = late_levels()
    image = scene.scene_image(scene.blob_field(rng), scene.effective_levels(words), LATE_HASH, rng,
                              opacity=scene.CONTENT_OPACITY)
    regs = scene.content_registers(2, 2)
    regs += [(f"HASH_K{i}", k) for i, k in enumerate(LATE_HASH)]
    return image, regs + scene.level_registers(words)


def case_late_beats_stale(rng):
    image, regs = case_late_beats(rng)
    image = bytearray(image)
    image[-32:] = (0x7BFF).to_bytes(4, "little") * 8
    return bytes(image), regs


# the small frame, one region, with foveation off, at rate 4 from far outside and at rate 2
case_small_fov_off = scene.foveated(scene.case_small, (-3000, 5000), (0, 0), 0)
case_small_fov_far = scene.foveated(scene.case_small, (-32768, -32768), (1000, 46340))
case_small_fov_half = scene.foveated(scene.case_small, (-100, 10), (0, 200))


# radii whose squares need bit 31: from the far gaze, d2 is 2^31 for the corner region, which R1
# of 46341 just holds at rate 1, and the other regions lie between R1 and R2 of 65535
case_fov_wide = scene.foveated(scene.case_fov_small, (-32768, -32768), (46341, 65535))


# Two views of one content scene for the hint error tests, three frames each with an unchanged
# pose: frame 0 writes hints, frames 1 and 2 read the previous frame's surface and write their own.
# Both take the scene of view A's seed, so one scene load serves both.
VIEW_TURN_DEGREES = 25.0
VIEW_DT = 0x2000


def view_scene(seed):
    rng = np.random.default_rng(scene.case_seed("hint_view_a", seed))
    return scene.hint_content(rng, dt=VIEW_DT)


def view_a(seed):
    image, regs = view_scene(seed)
    return scene.Sequence(image, scene.sequence(regs, 3))


def view_b(seed):
    image, regs = view_scene(seed)
    return scene.Sequence(image, scene.sequence(regs + scene.orbit_pose(VIEW_TURN_DEGREES), 3))


def view_wide(seed):
    # 4x4 tiles, so hint reads of later work tiles are still under way while rays run
    rng = np.random.default_rng(scene.case_seed("hint_view_wide", seed))
    image, regs = scene.hint_content(rng, 4, 4, VIEW_DT)
    return scene.Sequence(image, scene.sequence(regs, 3))


def view_a_floor(seed):
    image, regs = view_scene(seed)
    return scene.Sequence(image, scene.sequence(regs + [("ALPHA_FLOOR", 0x1000)], 1))


# One hinted frame of 2x2 tiles whose made-up surface puts every front 200 units (25 grid
# points) deeper than the frame's own fronts, so hinted rays skip content. The hint reads of one
# work tile fail, and its rays start at t_near.
READ_FAIL_TILE = (0, 1)
READ_FAIL_SHIFT = 200
READ_FAIL_DT = 0x2000


def read_fail_frames(seed):
    rng = np.random.default_rng(scene.case_seed("hint_read_fail", seed))
    image, regs = scene.hint_content(rng, 2, 2, READ_FAIL_DT)
    write_only = [("HINT_CTRL", scene.hint_ctrl(read=False, write=True))]
    first = scene.register_writes(regs + write_only + scene.hint_surfaces(1))
    hinted = scene.register_writes(regs + [("HINT_CTRL", scene.hint_ctrl())] +
                                   scene.hint_surfaces(0))
    model_scene = ftb_model.Scene(image)

    def config_of(writes):
        registers = ftb_model.Registers()
        for offset, value in writes:
            if registers.write(offset, value):
                raise ValueError(f"register write refused at {offset:03x}")
        base = registers.load_scene()
        return base, registers.start_frame()

    _base, config = config_of(first)
    own = ftb_model.render(config, model_scene).hint_surface()
    own = np.frombuffer(own, dtype="<u2").astype(np.int64)
    front = np.minimum((own >> 2) + np.where(own >> 2 > 0, READ_FAIL_SHIFT, 0), 0x3FFF)
    preload = ((front << 2) | (own & 3)).astype("<u2").tobytes()

    base, config = config_of(hinted)
    clean = ftb_model.render(config, model_scene, prev_surface=preload)
    failed = ftb_model.render(config, model_scene, prev_surface=preload,
                              read_errors=[READ_FAIL_TILE])
    plain = ftb_model.render(config_of(first)[1], model_scene)
    if clean.rgba_surface() == plain.rgba_surface():
        raise ValueError("the made-up hints leave the image unchanged")
    if (failed.rgba_surface() == clean.rgba_surface() or
            failed.counts["hinted"] >= clean.counts["hinted"]):
        raise ValueError("the failing work tile changes nothing")
    return image, base, hinted, failed, preload


def write_read_fail(out, seed):
    image, base, writes, frame, preload = read_fail_frames(seed)
    config = frame.config
    rgba_beats = len(frame.rgba_surface()) // 32
    layout = [
        ("scene_base", base), ("scene_beats", len(image) // 32),
        ("rgba_base", config.rgba_base), ("rgba_beats", rgba_beats),
        ("depth_base", config.depth_base), ("depth_beats", rgba_beats // 4),
        ("tiles_x", config.width), ("tiles_y", config.height),
    ]
    run_case.write_frame(out, writes, frame, layout, image)
    run_case.write_pairs(os.path.join(out, "hint.txt"), run_case.hint_pairs(frame, 1, True))
    with open(os.path.join(out, "prev_hint.hex"), "w") as handle:
        handle.write(run_case.beats(preload))
    # kept out of hint.txt, whose keys the case reader checks
    run_case.write_pairs(os.path.join(out, "read_errors.txt"),
                         [("tx", READ_FAIL_TILE[0]), ("ty", READ_FAIL_TILE[1])])
    return dict(case="hint_read_fail", hinted=frame.counts["hinted"],
                hint_skipped=frame.counts["hint_skipped"])


# Hint fields that only version 3 descriptors carry, in a view of the scene of view A. Frame 0
# writes hints, and frames 1 and 2 read them at DILATE 0 and 4, REFRESH 2 with a PHASE, a MARGIN
# above bit 15 and an ALPHA_FLOOR. Frame 2 raises ALPHA_FLOOR above bit 15, which a reading frame
# may do. The registers hold FIELDS_HELD meanwhile, and each field taken from them, from its reset
# value or from its low 16 bits must change a frame.
FIELDS_FIRST_FLOOR = 0x1000
FIELDS_READING = (
    dict(dilate=0, refresh=2, phase=1, margin=0x01_0400, floor=0x1000),
    dict(dilate=4, refresh=2, phase=6, margin=0x00_1800, floor=0x1_1000),
)
FIELDS_HELD = dict(dilate=2, refresh=1, phase=0x47, margin=0xC000, floor=0x2_0000)
FIELDS_RESET = dict(dilate=1, refresh=0, phase=0, margin=scene.HINT_MARGIN_RESET, floor=0)


def fields_view(seed, reading=FIELDS_READING, first_floor=FIELDS_FIRST_FLOOR):
    image, regs = view_scene(seed)
    frames = [regs + [("HINT_CTRL", scene.hint_ctrl(read=False)), ("ALPHA_FLOOR", first_floor)] +
              scene.hint_surfaces(0)]
    for k, fields in enumerate(reading, 1):
        ctrl = scene.hint_ctrl(dilate=fields["dilate"], refresh=fields["refresh"], phase=fields["phase"])
        frames.append([("HINT_CTRL", ctrl), ("MARGIN", fields["margin"]), ("ALPHA_FLOOR", fields["floor"])] +
                      scene.hint_surfaces(k))
    return scene.Sequence(image, frames)


def fields_outcome(seed, reading, first_floor):
    scene.SEQUENCES["hint_desc_fields"] = lambda _rng: fields_view(seed, reading, first_floor)
    _found, _base, frames = run_case.run_sequence("hint_desc_fields", seed)
    return [(frame.rgba_surface(), frame.depth_surface(), frame.hint_surface(), frame.counts["composited"],
             frame.counts["hinted"], frame.counts["hint_skipped"]) for _writes, frame in frames]


def check_fields(seed):
    expected = fields_outcome(seed, FIELDS_READING, FIELDS_FIRST_FLOOR)
    if any(frame[4] == 0 for frame in expected[1:]):
        raise ValueError("a reading frame hints no ray")
    sources = [(name, lambda fields, field, values=values: values[field])
               for name, values in (("registers", FIELDS_HELD), ("reset", FIELDS_RESET))]
    sources.append(("low 16 bits", lambda fields, field: fields[field] & 0xFFFF))
    for name, value_of in sources:
        for field in ("dilate", "refresh", "phase", "margin", "floor"):
            if name == "low 16 bits" and field not in ("margin", "floor"):
                continue
            reading = [dict(fields, **{field: value_of(fields, field)}) for fields in FIELDS_READING]
            first_floor = value_of(dict(floor=FIELDS_FIRST_FLOOR), field) if field == "floor" else FIELDS_FIRST_FLOOR
            if fields_outcome(seed, reading, first_floor) == expected:
                raise ValueError(f"{field} at its {name} value changes no frame")


def write_desc_fields(out, seed):
    check_fields(seed)
    scene.SEQUENCES["hint_desc_fields"] = lambda _rng: fields_view(seed)
    summary = run_case.write_case("hint_desc_fields", out, seed)
    held = scene.hint_ctrl(read=False, write=False, dilate=FIELDS_HELD["dilate"], refresh=FIELDS_HELD["refresh"],
                           phase=FIELDS_HELD["phase"])
    run_case.write_pairs(os.path.join(out, "held_regs.txt"),
                         [("hint_ctrl", held), ("margin", FIELDS_HELD["margin"]),
                          ("alpha_floor", FIELDS_HELD["floor"])])
    return summary


SEQUENCES = {
    "hint_view_a": view_a,
    "hint_view_b": view_b,
    "hint_view_a_floor": view_a_floor,
    "hint_view_wide": view_wide,
}


EXTRA = {
    "origin_lo": case_origin_lo,
    "origin_hi": case_origin_hi,
    "axis": case_axis,
    "axis_edge": case_axis_edge,
    "small_policy": case_small_policy,
    "small_floor": case_small_floor,
    "thresh_zero": case_thresh_zero,
    "thresh_max": case_thresh_max,
    "lane_walk": case_lane_walk,
    "late_beats": case_late_beats,
    "late_beats_stale": case_late_beats_stale,
    "small_fov_off": case_small_fov_off,
    "small_fov_far": case_small_fov_far,
    "small_fov_half": case_small_fov_half,
    "fov_wide": case_fov_wide,
}


def main():
    parser = argparse.ArgumentParser(description="write an extra testbench case")
    names = list(EXTRA) + list(SEQUENCES) + ["hint_read_fail", "hint_desc_fields"]
    parser.add_argument("--case", required=True, choices=sorted(names))
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=scene.SEED)
    args = parser.parse_args()
    scene.CASES.update(EXTRA)
    if args.case == "hint_read_fail":
        summary = write_read_fail(args.out, args.seed)
    elif args.case == "hint_desc_fields":
        summary = write_desc_fields(args.out, args.seed)
    elif args.case in SEQUENCES:
        # the views share one scene, so their builders take the seed, not a case's generator
        scene.SEQUENCES[args.case] = lambda _rng, build=SEQUENCES[args.case]: build(args.seed)
        summary = run_case.write_case(args.case, args.out, args.seed)
    else:
        summary = run_case.write_case(args.case, args.out, args.seed)
    print(json.dumps(summary))
    return 0


if __name__ == "__main__":
    sys.exit(main())

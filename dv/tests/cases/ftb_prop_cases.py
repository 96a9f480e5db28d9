#!/usr/bin/env python3
"""Cases of the proposal pass tests that the model's scene set does not hold.

The scenes and registers are chosen here, every expected surface and count
comes from the reference model. It writes the same files as run_case.py,
and adds the model's proposal and main sample counts to counts.txt.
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


def contact(p, wmin, count=7):
    """CONTACT with the proposal pass on at S = 2^p and WMIN"""
    return ("CONTACT", count | (1 << 4) | (p << 5) | (wmin << 16))


def with_regs(case, extra):
    def build(rng):
        image, regs = case(rng)
        return image, regs + extra
    return build


def soft_medium(rng):
    return scene.soft_medium_image(rng), scene.soft_medium_registers()


def proposal_only_control(vertices):
    """level 15 features: sigma control zero, color control in the proposal head's bands"""
    x = vertices[:, 0]
    return np.zeros(len(vertices)), np.select([x <= 1, x == 2], [700.0, -700.0], 0.0)


def proposal_specials(rng):
    return scene.constant_ball(rng, control=proposal_only_control)


FOV = scene.fov_registers((8, 8), (10, 20))
TERM_LAST_SEG = [("SEG_TABLE0", 0x22222222), ("SEG_TABLE1", 0x22222222), ("T_THRESH", 0x0C0000)]
ONES = [("SEG_TABLE0", 0x11111111), ("SEG_TABLE1", 0x11111111)]
EIGHTS = [("SEG_TABLE0", 0x88888888), ("SEG_TABLE1", 0x88888888)]

CASES = {
    # WMIN zero, each equal to the frame without proposals
    **{f"prop_small_p{p}": with_regs(scene.case_small, [contact(p, 0)]) for p in range(4)},
    "prop_soft_off": soft_medium,

    # WMIN at its largest value
    "prop_small_wmax": with_regs(scene.case_small, [contact(2, 0xFFFF)]),
    "prop_soft_wmax": with_regs(soft_medium, [contact(3, 0xFFFF)]),
    "prop_inf_wmax": with_regs(scene.case_term_inf, [contact(1, 0xFFFF)]),

    # settings of the latency profiles and the figures
    "prop_small_a": with_regs(scene.case_small, [contact(1, 0x0200)]),
    "prop_small_b": with_regs(scene.case_small, [contact(2, 0x0800)]),
    "prop_small_c": with_regs(scene.case_small, [contact(3, 0x2000)]),
    "prop_soft_a": with_regs(soft_medium, [contact(2, 0x0400)]),
    "prop_soft_b": with_regs(soft_medium, [contact(3, 0x1000)]),
    "prop_small_term": with_regs(scene.case_small, [contact(2, 0x0800), ("T_THRESH", 0x700000)]),
    "prop_content_a": with_regs(scene.case_content, [contact(2, 0x0400)]),
    "prop_content_b": with_regs(scene.case_content, [contact(3, 0x1000)]),

    # thin sheets, without proposals and at every P with WMIN zero and above
    "prop_sheets_off": scene.case_sheets,
    **{f"prop_sheets_p{p}_w0": with_regs(scene.case_sheets, [contact(p, 0)]) for p in (0, 1, 3)},
    **{f"prop_sheets_p{p}": with_regs(scene.case_sheets, [contact(p, 0x0600)]) for p in range(4)},

    # proposals on and off with foveation and INT8 levels
    "prop_tog_off": with_regs(scene.case_int8_small, FOV),
    "prop_tog_on": with_regs(scene.case_int8_small, FOV + [contact(2, 0x0400)]),
    "prop_tog_on_b": with_regs(scene.case_int8_small, FOV + [contact(3, 0x1000, 3)]),

    # corners
    "prop_term_last_p1": with_regs(scene.constant_ball, TERM_LAST_SEG + [contact(1, 0, 0)]),
    "prop_term_last_p2": with_regs(scene.constant_ball, TERM_LAST_SEG + ONES + [contact(2, 0, 0)]),
    "prop_tp_below": with_regs(scene.case_small, EIGHTS + [contact(1, 0x4000, 0)]),
    "prop_codes_zero": with_regs(soft_medium, [contact(0, 0x7000)]),
    "prop_main_n0": with_regs(scene.case_sheets, ONES + [contact(2, 0x0600, 0)]),
    "prop_ray_end": with_regs(scene.case_small, EIGHTS + [contact(3, 0x0100, 0)]),
    "prop_specials": with_regs(proposal_specials, [contact(1, 0x0400)]),
    "prop_inf_w0": with_regs(scene.case_term_inf, [contact(2, 0)]),
    "prop_nan": with_regs(scene.case_term_nan, [contact(2, 0x0400)]),
    "prop_onebrick": with_regs(scene.case_onebrick, [contact(2, 0x0400)]),
    "prop_dt_sat": with_regs(scene.case_dt_saturated, [contact(3, 0)]),
    "prop_dt_sat_w": with_regs(scene.case_dt_saturated, [contact(3, 0x0400)]),
}


def hint_view(base, extra, count=10):
    def build(rng):
        image, regs = base(rng)
        return scene.Sequence(image, scene.sequence(regs + extra, count))
    return build


SEQUENCES = {
    "prop_hint_w0": hint_view(scene.hint_content, [contact(2, 0)]),
    "prop_hint_w": hint_view(scene.hint_content, [contact(2, 0x0CCD)]),
    "prop_hint_soft": hint_view(soft_medium, [contact(2, 0x0CCD)]),
}


# cases whose frame must equal that of another case without proposals, and the sheet cases whose
# anchors must fall at every offset within an interval
SAME_AS = {**{f"prop_small_p{p}": "small" for p in range(4)},
           **{f"prop_sheets_p{p}_w0": "prop_sheets_off" for p in (0, 1, 3)}}


def frame_of(name, seed, keep=False):
    image, writes = scene.build(name, seed)
    registers = ftb_model.Registers()
    for offset, value in writes:
        if registers.write(offset, value):
            raise ValueError(f"register write refused at {offset:03x}")
    registers.load_scene()
    config = registers.start_frame()
    if config is None:
        raise ValueError(f"frame start refused for case {name}")
    return ftb_model.render(config, ftb_model.Scene(image), keep=keep)


def anchor_offsets(frame):
    """offsets within their intervals of the first occupied grid point of every occupied interval"""
    samples, size = frame.samples, 1 << frame.config.p
    owner, k = samples["owner"], samples["k"]
    number = k // size
    new = np.ones(len(k), dtype=bool)
    new[1:] = (owner[1:] != owner[:-1]) | (number[1:] != number[:-1])
    return sorted(set((k[new] % size).tolist()))


def check(name, seed):
    """setup checks that the model's frames give the case its purpose"""
    if name in SAME_AS:
        own, plain = frame_of(name, seed), frame_of(SAME_AS[name], seed)
        if own.rgba_surface() != plain.rgba_surface() or own.depth_surface() != plain.depth_surface():
            raise ValueError(f"{name} differs from {SAME_AS[name]} at WMIN zero")
    if name.startswith("prop_sheets_p"):
        frame = frame_of(name, seed, keep=True)
        offsets = anchor_offsets(frame)
        if offsets != list(range(1 << frame.config.p)):
            raise ValueError(f"{name}: anchors at offsets {offsets} only")
        plain = frame_of("prop_sheets_off", seed)
        lost = np.count_nonzero((plain.rgba[..., 3] != 0) & (frame.rgba[..., 3] == 0))
        if lost:
            raise ValueError(f"{name}: {lost} pixels lose their sheets")


def add_counts(out, seed, name):
    """the model's proposal and main sample counts beside those of run_case.py"""
    frame = frame_of(name, seed)
    path = os.path.join(out, "counts.txt")
    with open(path) as handle:
        present = {line.split()[0] for line in handle if line.split()}
    with open(path, "a") as handle:
        for key in ("proposal", "main"):
            if key not in present:
                handle.write(f"{key} {frame.counts.get(key, 0):x}\n")


def main():
    parser = argparse.ArgumentParser(description="write a case of the proposal pass tests")
    parser.add_argument("--case", required=True, choices=sorted(list(CASES) + list(SEQUENCES)))
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=scene.SEED)
    args = parser.parse_args()
    scene.CASES.update(CASES)
    scene.SEQUENCES.update(SEQUENCES)
    if args.case in CASES:
        check(args.case, args.seed)
    summary = run_case.write_case(args.case, args.out, args.seed)
    if args.case in CASES:
        add_counts(args.out, args.seed, args.case)
    print(json.dumps(summary, default=int))
    return 0


if __name__ == "__main__":
    sys.exit(main())

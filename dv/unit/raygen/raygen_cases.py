#!/usr/bin/env python3
"""Writes camera frames and their expected rays for the ray generator testbench.

The frames file holds one line of hexadecimal words per frame: W, H, CX, CY,
INV_FX, INV_FY, the nine rotation entries, the three translations, the ready
and grant percentages of the testbench, the full-rate flag, the occupied box
as the empty flag, the three low and the three high coarse bounds, the
foveation enable, gaze X and Y (16-bit two's complement), R1 and R2, the
number of work tiles, the hint read flag, MARGIN, DT, the percentage of
cycles in which the testbench offers a lane's next hint, the late flag,
under which the hint of a ray that misses is offered only once that ray has
been handed over, and CONTACT.PROPOSAL and P. The tiles file holds the work
tiles in walk order, one word each with the top-left tile X in bits 23:16, Y
in bits 15:8 and log2 of the rate in bits 1:0. The rays file holds the rays
in emission order as packed ray_t words with a zero context, t_near being the
start of the ray.
The hints file holds, for the same rays, the hint h in bits 13:0 and the k0
of the start in bits 39:16, taken from the start of the system model and,
with PROPOSAL set, rounded down to a multiple of 2^P.
"""

import argparse
import math
import os
import random
import types
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import raygen_model as model  # noqa: E402

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import ftb_model  # noqa: E402

MASK24 = (1 << 24) - 1
ONE_ROT = 1 << 22
ONE_ORG = 1 << 19
HINT_MAX = (1 << 14) - 1
MARGIN_RESET = 0x8000
DT_RESET = 0x800


def check_bounds():
    """Widths of the Newton steps hold for every mantissa."""
    for m in range(1 << 14, 1 << 16):
        y = model.RSQRT_SEED[m >> 10]
        assert y < (1 << 16)
        for _ in range(2):
            a = (y * y) >> 16
            b = (m * a) >> 14
            c = 3 * 2 ** 16 - b
            assert a < (1 << 16) and b < (1 << 17) and 0 < c < (1 << 18)
            y = (y * c) >> 17
            assert y < (1 << 16)
    for m in range(1 << 15, 1 << 16):
        y = model.RECIP_SEED[(m >> 9) & 63]
        for _ in range(2):
            b = (m * y) >> 15
            c = 2 ** 17 - b
            assert b < (1 << 17) and 0 < c < (1 << 17)
            y = (y * c) >> 16
            assert 0 < y < (1 << 16)


def appendix_tables(path):
    """Seed tables as printed in the specification's appendix."""
    with open(path, encoding="utf-8") as handle:
        text = handle.read()

    def table(title):
        block = text[text.index(title):].split(".. code-block:: text", 1)[1]
        values = []
        for line in block.split("\n")[1:]:
            if not line.strip() and values:
                break
            values += [int(word) for word in line.split()]
        return values

    return table("RSQRT_SEED[i] for i = 16"), table("RECIP_SEED[k] for k = 0")


def fix(value, scale, lo, hi):
    return clamp_int(int(round(value * scale)), lo, hi)


def clamp_int(x, lo, hi):
    return max(lo, min(hi, x))


def rotation(yaw, pitch, roll):
    cy, sy = math.cos(yaw), math.sin(yaw)
    cp, sp = math.cos(pitch), math.sin(pitch)
    cr, sr = math.cos(roll), math.sin(roll)
    rz = [[cr, -sr, 0], [sr, cr, 0], [0, 0, 1]]
    rx = [[1, 0, 0], [0, cp, -sp], [0, sp, cp]]
    ry = [[cy, 0, sy], [0, 1, 0], [-sy, 0, cy]]

    def mul(a, b):
        return [[sum(a[i][k] * b[k][j] for k in range(3)) for j in range(3)] for i in range(3)]

    return mul(ry, mul(rx, rz))


def look_at(origin, target, roll):
    fwd = [t - o for t, o in zip(target, origin)]
    norm = math.sqrt(sum(f * f for f in fwd))
    fwd = [f / norm for f in fwd]
    up = [0.0, 1.0, 0.0] if abs(fwd[1]) < 0.9 else [1.0, 0.0, 0.0]
    right = [up[1] * fwd[2] - up[2] * fwd[1], up[2] * fwd[0] - up[0] * fwd[2],
             up[0] * fwd[1] - up[1] * fwd[0]]
    rn = math.sqrt(sum(r * r for r in right))
    right = [r / rn for r in right]
    down = [fwd[1] * right[2] - fwd[2] * right[1], fwd[2] * right[0] - fwd[0] * right[2],
            fwd[0] * right[1] - fwd[1] * right[0]]
    cr, sr = math.cos(roll), math.sin(roll)
    x_axis = [cr * r + sr * d for r, d in zip(right, down)]
    y_axis = [-sr * r + cr * d for r, d in zip(right, down)]
    # columns are the camera axes in box coordinates
    return [[x_axis[i], y_axis[i], fwd[i]] for i in range(3)]


def frame(width, height, cx, cy, inv_fx, inv_fy, rot, trans, ready=100, grant=100,
          full_rate=0, box=None):
    return {"w": width, "h": height, "cx": cx, "cy": cy, "inv_fx": inv_fx,
            "inv_fy": inv_fy, "rot": rot, "trans": trans, "ready": ready,
            "grant": grant, "full_rate": full_rate,
            "box": dict(box or model.WHOLE_GRID),
            "fov_enable": 0, "gaze": [0, 0], "radii": [0, 0],
            "hint_read": 0, "margin": MARGIN_RESET, "dt": DT_RESET, "hint_pct": 100,
            "hint_late": 0, "proposal": 0, "p": 0}


def hinted(f, margin, dt, pct=100, late=0, read=1):
    f.update(hint_read=read, margin=margin, dt=dt, hint_pct=pct, hint_late=late)
    return f


def foveate(f, gaze, radii, enable=1):
    f["fov_enable"] = enable
    f["gaze"] = list(gaze)
    f["radii"] = list(radii)
    return f


def box(lo, hi):
    return {"empty": 0, "lo": list(lo), "hi": list(hi)}


def random_box(rng):
    lo = [rng.randint(0, 15) for _ in range(3)]
    return box(lo, [rng.randint(b, 15) for b in lo])


def box_frame(rng, width, height, occupied, inside=False):
    centre = [(lo + hi + 1) / 32 for lo, hi in zip(occupied["lo"], occupied["hi"])]
    f = viewing_frame(rng, width, height, inside, look=centre)
    f["box"] = occupied
    return f


def empty_box(rng):
    # the bounds of an empty box carry no meaning
    return {"empty": 1, "lo": [rng.randint(0, 15) for _ in range(3)],
            "hi": [rng.randint(0, 15) for _ in range(3)]}


def fixed_rot(mat):
    lo, hi = -(1 << 23), (1 << 23) - 1
    return [[fix(mat[i][j], ONE_ROT, lo, hi) for j in range(3)] for i in range(3)]


def viewing_frame(rng, width, height, inside=False, look=None):
    if inside:
        origin = [rng.uniform(0.05, 0.95) for _ in range(3)]
    else:
        dist = rng.uniform(1.2, 7.5)
        direction = [rng.gauss(0, 1) for _ in range(3)]
        dn = math.sqrt(sum(d * d for d in direction))
        origin = [0.5 + dist * d / dn for d in direction]
        origin = [min(max(o, -7.99), 8.99) for o in origin]
    target = [0.5 + rng.uniform(-0.3, 0.3) for _ in range(3)]
    if look is not None:
        target = look
    rot = fixed_rot(look_at(origin, target, rng.uniform(-math.pi, math.pi)))
    trans = [fix(o, ONE_ORG, -(1 << 22), 9 * ONE_ORG - 1) for o in origin]
    pixels_x = 16 * width
    pixels_y = 16 * height
    fov = rng.uniform(0.3, 1.6)
    if look is not None:
        dist = math.sqrt(sum((t - o) ** 2 for t, o in zip(target, origin)))
        fov = min(1.6, rng.uniform(0.1, 0.4) / max(dist, 0.1))
    inv_f = fov / max(pixels_x, pixels_y)
    inv_fx = clamp_int(int(inv_f * 2 ** 28), 1, MASK24)
    inv_fy = clamp_int(int(inv_f * rng.uniform(0.8, 1.25) * 2 ** 28), 1, MASK24)
    cx = clamp_int(int(pixels_x * 8 + rng.randint(-64, 64)), 0, 0xFFFF)
    cy = clamp_int(int(pixels_y * 8 + rng.randint(-64, 64)), 0, 0xFFFF)
    return frame(width, height, cx, cy, inv_fx, inv_fy, rot, trans)


def signed24(rng):
    return rng.randint(-(1 << 23), (1 << 23) - 1)


def random_frame(rng, width, height, inside):
    rot = [[signed24(rng) for _ in range(3)] for _ in range(3)]
    if inside:
        # an origin in the box makes every ray a hit, so the geometry is compared
        trans = [rng.randint(0, ONE_ORG - 1) for _ in range(3)]
    else:
        trans = [rng.randint(-(1 << 22), 9 * ONE_ORG - 1) for _ in range(3)]
    return frame(width, height, rng.randint(0, 0xFFFF), rng.randint(0, 0xFFFF),
                 rng.randint(0, MASK24), rng.randint(0, MASK24), rot, trans)


def frames(rng):
    out = []
    # full rate, clean grants and ready
    out.append(viewing_frame(rng, 3, 2))
    out[-1]["full_rate"] = 1
    # cameras looking at the box under back pressure
    for ready, grant in ((70, 100), (100, 20), (35, 50), (90, 5)):
        f = viewing_frame(rng, rng.randint(1, 3), rng.randint(1, 2))
        f["ready"], f["grant"] = ready, grant
        out.append(f)
    out.append(viewing_frame(rng, 2, 2, inside=True))
    # nearly axis-aligned rays: column 7 is parallel in x and every ray in y,
    # with the origin on both sides of the box faces
    ident = [[ONE_ROT if i == j else 0 for j in range(3)] for i in range(3)]
    for eye_x, eye_y in ((ONE_ORG // 2, 0), (ONE_ORG, ONE_ORG - 1), (0, ONE_ORG),
                         (ONE_ORG - 1, -1)):
        eye = [eye_x, eye_y, -rng.randint(1, 4 * ONE_ORG)]
        out.append(frame(1, 1, 16 * 7 + 8, 16 * 9 + 8, 1 << 16, 1 << 14, ident, eye))
    # rays along each negative axis
    flip = [[0, 0, -ONE_ROT], [0, -ONE_ROT, 0], [-ONE_ROT, 0, 0]]
    out.append(frame(1, 1, 16 * 5 + 8, 16 * 11 + 8, 1 << 18, 1 << 18, flip,
                     [3 * ONE_ORG // 2, ONE_ORG // 3, ONE_ORG // 4]))
    # no rotation: every ray misses with n2 = 0
    out.append(frame(1, 1, 0, 0, MASK24, MASK24, [[0] * 3 for _ in range(3)],
                     [0, 0, 0]))
    # tiny rotation: small n2 and left-shifted mantissas
    tiny = [[rng.randint(-40, 40) for _ in range(3)] for _ in range(3)]
    out.append(frame(1, 1, rng.randint(0, 0x3FF), rng.randint(0, 0x3FF), MASK24, MASK24,
                     tiny, [rng.randint(0, ONE_ORG) for _ in range(3)]))
    # saturating camera coordinates and extreme rotations
    edge = [[-(1 << 23), (1 << 23) - 1, -(1 << 23)], [-(1 << 23), -(1 << 23), (1 << 23) - 1],
            [(1 << 23) - 1, -(1 << 23), -(1 << 23)]]
    out.append(frame(1, 1, 0xFFFF, 0, MASK24, MASK24, edge, [1, ONE_ORG - 1, 0]))
    out.append(frame(1, 1, 0xFFFF, 0, MASK24, MASK24, edge, [-(1 << 22), 9 * ONE_ORG - 1, 0]))
    # random registers
    for n in range(5):
        f = random_frame(rng, rng.randint(1, 2), rng.randint(1, 2), n != 0)
        f["ready"], f["grant"] = rng.choice((100, 60)), rng.choice((100, 40))
        out.append(f)
    # an empty image and a wide strip
    out.append(frame(0, 3, 0, 0, 1, 1, fixed_rot(rotation(0, 0, 0)), [0, 0, 0]))
    wide = viewing_frame(rng, 12, 1)
    wide["ready"] = 80
    out.append(wide)
    # the frames above keep the whole grid, which is the unit box
    # boxes smaller than the grid, seen from outside and from inside
    for n in range(4):
        f = box_frame(rng, rng.randint(1, 2), rng.randint(1, 2), random_box(rng), inside=n == 3)
        f["ready"] = rng.choice((100, 70))
        out.append(f)
    out.append(box_frame(rng, 2, 1, box([7, 7, 7], [8, 8, 8])))
    out.append(box_frame(rng, 1, 1, box([3, 12, 0], [3, 12, 0])))
    # parallel axes with the origin on both sides of a box face: x at 2^15 blo
    # and y just below 2^15 (bhi + 1), column 7 parallel in x and every ray in y
    for lo, hi in (([5, 2, 0], [9, 6, 15]), ([6, 2, 0], [9, 5, 15]), ([4, 3, 0], [15, 6, 15])):
        eye = [5 * model.CELL, 7 * model.CELL - 1, -rng.randint(1, 4 * ONE_ORG)]
        out.append(frame(1, 1, 16 * 7 + 8, 16 * 9 + 8, 1 << 16, 1 << 14, ident, eye,
                         box=box(lo, hi)))
    # an empty box: every ray misses, also from inside the grid
    f = viewing_frame(rng, 1, 1)
    f["box"] = empty_box(rng)
    out.append(f)
    f = viewing_frame(rng, 1, 1, inside=True)
    f["box"] = empty_box(rng)
    out.append(f)
    # random registers under a random box
    f = random_frame(rng, 1, 1, True)
    f["box"] = random_box(rng)
    out.append(f)
    # t_near one above a multiple of 2^16, which only an odd reciprocal gives
    out += near_rounding_frames()
    out += foveated_frames(rng)
    out += hinted_frames(rng)
    return out


def hinted_frames(rng):
    out = []
    # the reset MARGIN and DT with hints always offered, at full rate
    f = hinted(viewing_frame(rng, 3, 2), MARGIN_RESET, DT_RESET)
    f["full_rate"] = 1
    out.append(f)
    # an origin inside the box, every ray a hit, at full rate
    f = hinted(viewing_frame(rng, 2, 2, inside=True), rng.randint(0, 0x40000),
               rng.randint(1, 0x4000))
    f["full_rate"] = 1
    out.append(f)
    # DT of zero (taken as 1) and MARGIN of zero, under back pressure and gaps in the hints
    f = hinted(viewing_frame(rng, 2, 2), 0, 0, pct=60)
    f["ready"], f["grant"] = 70, 60
    out.append(f)
    # DT of one and at its largest, and DT large enough that a start rarely fits
    out.append(hinted(viewing_frame(rng, 2, 1), rng.randint(0, 0x10000), 1, pct=80))
    out.append(hinted(viewing_frame(rng, 2, 1), rng.randint(0, 0x10000), 0xFFFFFF))
    out.append(hinted(viewing_frame(rng, 2, 1, inside=True), 0, rng.randint(0x20000, 0x200000)))
    # a start exactly at t_far, which is kept: DT 1 and a MARGIN that puts the first hit ray's
    # t_far + MARGIN on a multiple of 1024
    f = hinted(viewing_frame(rng, 2, 1), 0, 1)
    hits = [result for tx, ty, r in model.work_tiles(f) for result, _ in model.tile_rays(f, tx, ty, r)
            if result["hit"] and result["t_far"] > result["t_near"]]
    f["margin"] = -hits[0]["t_far"] % 1024
    out.append(f)
    # MARGIN at 0xFFFFFF, the unhinted frame
    out.append(hinted(viewing_frame(rng, 2, 2, inside=True), 0xFFFFFF, rng.randint(0, 0x4000),
                      pct=50))
    # random MARGIN and DT, hints of missing rays only after their handover
    for n in range(3):
        f = hinted(viewing_frame(rng, rng.randint(1, 3), rng.randint(1, 2), inside=n == 2),
                   rng.randint(0, 0x100000), rng.randint(0, 0x8000), pct=rng.choice((100, 40)),
                   late=1)
        f["ready"], f["grant"] = rng.choice((100, 80)), rng.choice((100, 50))
        out.append(f)
    # foveated frames with outside rays, one with late hints
    f = hinted(foveate(viewing_frame(rng, 9, 6), (0, 0), (64, 128)), MARGIN_RESET, DT_RESET,
               pct=70, late=1)
    out.append(f)
    f = hinted(foveate(viewing_frame(rng, 5, 3), (16 * 5 - 1, 16 * 3 - 1), (10, 40)),
               rng.randint(0, 0x20000), rng.randint(0, 0x2000), pct=90)
    out.append(f)
    # frames where every ray misses keep four rays a cycle with no hint until their handover:
    # an empty box, no rotation, and a gaze that puts every region at rate 4 over an image
    # whose work tiles overhang it
    f = viewing_frame(rng, 4, 2)
    f["box"] = empty_box(rng)
    out.append(hinted(f, MARGIN_RESET, DT_RESET, pct=30, late=1))
    out.append(hinted(frame(2, 1, 0, 0, MASK24, MASK24, [[0] * 3 for _ in range(3)], [0, 0, 0]),
                      0, 0, pct=100, late=1))
    f = foveate(viewing_frame(rng, 6, 3), (-1000, -1000), (0, 0))
    f["box"] = empty_box(rng)
    out.append(hinted(f, 0, 1, pct=50, late=1))
    for f in out[-3:]:
        f["full_rate"] = 1
    # proposals at every P, the starts rounded down to a multiple of 2^P, and P set with
    # proposals off, which leaves them as they are
    for p in range(4):
        f = hinted(viewing_frame(rng, 2, 2, inside=p % 2 == 1), rng.randint(0, 0x20000),
                   rng.randint(1, 0x800), pct=rng.choice((100, 60)))
        f.update(proposal=1, p=p)
        out.append(f)
    f = hinted(viewing_frame(rng, 2, 1), rng.randint(0, 0x20000), rng.randint(1, 0x800))
    f.update(proposal=0, p=3)
    out.append(f)
    # reading off with MARGIN and DT set and hints offered by nothing: unchanged rays
    out.append(hinted(viewing_frame(rng, 2, 2), rng.randint(0, 0x1000), rng.randint(1, 0x1000),
                      read=0))
    return out


def ray_hint(rng, f, result):
    """A hint for the ray: zero, random, the largest, one that starts the ray between t_near and
    t_far, just past t_far or at the edge where d turns positive."""
    if not result["hit"]:
        return rng.randint(0, HINT_MAX)
    margin = f["margin"]
    # at DT 1 a hint whose step equals t_far + MARGIN starts the ray exactly at t_far
    if f["dt"] == 1 and (result["t_far"] + margin) & 0x3FF == 0 and result["t_far"] > result["t_near"]:
        return min(HINT_MAX, (result["t_far"] + margin) >> 10)
    style = rng.randrange(8)
    if style == 0:
        return 0
    if style == 1:
        return rng.randint(0, HINT_MAX)
    if style == 2:
        return HINT_MAX
    if style == 3:
        h = ((result["t_far"] + margin) >> 10) + rng.randint(1, 8)
    elif style == 4:
        h = ((result["t_near"] + margin) >> 10) + rng.randint(0, 1)
    else:
        h = (rng.randint(result["t_near"], result["t_far"]) + margin) >> 10
    return max(0, min(HINT_MAX, h))


def hinted_rays(rng, f, counts):
    """Rays of the frame in emission order as (ray word, hint word). counts gathers the hit rays
    that start after grid point 0, those whose start fell past t_far and those whose start the
    proposal rounding moved."""
    config = types.SimpleNamespace(margin=f["margin"], dt=f["dt"])
    out = []
    for tx, ty, r in model.work_tiles(f):
        for result, pix in model.tile_rays(f, tx, ty, r):
            h = ray_hint(rng, f, result) if f["hint_read"] else 0
            k0 = 0
            if result["hit"]:
                k0, start = ftb_model.start_point(config, h, result["t_near"], result["t_far"])
                unbounded, _ = ftb_model.start_point(config, h, result["t_near"], MASK24)
                counts["started"] += k0 > 0
                counts["past"] += unbounded > 0 and k0 == 0
                counts["at_far"] += k0 > 0 and start == result["t_far"]
                rounded, start = model.proposal_start(k0, result["t_near"], f["dt"],
                                                      f["proposal"], f["p"])
                counts["rounded"] += rounded != k0
                counts["rounded_zero"] += rounded == 0 and k0 > 0
                k0 = rounded
                result = dict(result, t_near=start)
            # MARGIN at 0xFFFFFF and DT at its largest leave every ray at grid point 0
            assert k0 == 0 or (f["margin"] != MASK24 and f["dt"] != MASK24)
            out.append((model.pack_ray(result, 0, pix), (k0 << 16) | h))
    return out


def near_rounding_frames():
    """Column 7 of row 9 runs along z with an odd reciprocal, and the origin
    sits k cells of 2^-19 before the entry face, k inv = 1 (mod 2^16), once
    looking along +z and once along -z."""
    w = 1 << 20
    while True:
        y, j = model.rsqrt(w * w)
        d = model.sat_s24(model.shift(w * y, 6 - j))
        if d >= (1 << 22) and model.recip(d) % 2 == 1:
            break
        w -= 1
    inv = model.recip(d)
    k = pow(inv, -1, 1 << 16)
    out = []
    for sign, face in ((1, 0), (-1, 16 * model.CELL)):
        rot = [[ONE_ROT, 0, 0], [0, ONE_ROT, 0], [0, 0, sign * 4 * w]]
        eye = [ONE_ORG // 2, ONE_ORG // 3, face - sign * k]
        f = frame(1, 1, 16 * 7 + 8, 16 * 9 + 8, 1 << 16, 1 << 14, rot, eye)
        r = model.ray(f, 7, 9)
        entry = k * abs(r["inv"][2])
        assert r["hit"] and entry % (1 << 16) == 1 and r["t_near"] == (entry >> 16) + 1
        out.append(f)
    return out


def rates_of(f):
    return {r for _, _, r in model.work_tiles(f)}


def region_d2(f, rx, ry):
    gx, gy = f["gaze"]
    x0, y0 = model.REGION_DIM * rx, model.REGION_DIM * ry
    dx = gx - model.clamp(gx, x0, x0 + model.REGION_DIM - 1)
    dy = gy - model.clamp(gy, y0, y0 + model.REGION_DIM - 1)
    return dx * dx + dy * dy


def foveated_frames(rng):
    out = []
    # all three rates around a gaze inside the image, at full rate to show that the region
    # rates keep up with the walk
    f = foveate(viewing_frame(rng, 20, 12), (100 + rng.randint(-8, 8), 96 + rng.randint(-8, 8)),
                (40, 90))
    f["full_rate"] = 1
    assert rates_of(f) == {1, 2, 4}
    out.append(f)
    # every region at rate 4, back to back
    f = foveate(viewing_frame(rng, 12, 4), (-1000, -1000), (0, 0))
    f["full_rate"] = 1
    assert rates_of(f) == {4}
    out.append(f)
    # gaze at each corner of an image that the regions overhang
    f = foveate(viewing_frame(rng, 9, 6), (0, 0), (64, 128))
    f["ready"], f["grant"] = 70, 60
    assert rates_of(f) == {1, 2, 4}
    out.append(f)
    f = foveate(viewing_frame(rng, 9, 6), (16 * 9 - 1, 16 * 6 - 1), (20, 60))
    assert rates_of(f) == {1, 2, 4}
    out.append(f)
    # gaze far outside, the radii between the distances of the regions
    for gaze in ((-32768, 32767), (32767, -32768), (-32768, -32768)):
        f = foveate(viewing_frame(rng, 8, 7), gaze, (0, 0))
        d2 = sorted({region_d2(f, rx, ry) for rx in range(2) for ry in range(2)})
        f["radii"] = [math.isqrt(d2[0] - 1) + 1, math.isqrt(d2[-1] - 1) + 1]
        assert rates_of(f) == {1, 2}
        out.append(f)
    # R1 = R2 = 0: only the region that holds the gaze is at rate 1
    f = foveate(viewing_frame(rng, 8, 8), (64 + rng.randint(0, 63), 64 + rng.randint(0, 63)), (0, 0))
    assert [t for t in model.work_tiles(f) if t[2] == 1] == [(4 + i, 4 + j, 1) for j in range(4)
                                                            for i in range(4)]
    out.append(f)
    # R2 below R1 leaves no region at rate 2
    f = foveate(viewing_frame(rng, 16, 16), (100, 90), (60, 30))
    assert rates_of(f) == {1, 4}
    out.append(f)
    # a region exactly at R1 or R2 and the one beside it one unit beyond, the gaze beyond the
    # right edge of region column 0 and then before the left edge of region column 1
    a = rng.randint(20, 60)
    for gaze, exact, beyond in (((63 + a, 64), (0, 1), (0, 0)), ((64 - a, 127), (1, 1), (1, 2))):
        for radii, rate in (((a, 0), 1), ((0, a), 2)):
            f = foveate(viewing_frame(rng, 8, 12), gaze, radii)
            assert region_d2(f, *exact) == a * a and region_d2(f, *beyond) == a * a + 1
            assert model.region_rate(f, *exact) == rate and model.region_rate(f, *beyond) == 4
            out.append(f)
    # the image of 17 x 13 tiles, regions cut by both edges at each rate
    for gaze, radii in (((16 * 17 - 1, 16 * 13 - 1), (40, 120)), ((0, 0), (60, 100)),
                        ((16 * 17 - 70, 40), (60, 200))):
        f = foveate(viewing_frame(rng, 17, 13), gaze, radii)
        f["ready"] = rng.choice((100, 80))
        out.append(f)
    # foveation off with a gaze set, and a region walk at rate 1 over several region rows
    f = foveate(viewing_frame(rng, 6, 5), (40, 40), (10, 20), enable=0)
    assert rates_of(f) == {1}
    out.append(f)
    # random gaze and radii under back pressure
    for _ in range(4):
        w, h = rng.randint(1, 9), rng.randint(1, 9)
        f = foveate(viewing_frame(rng, w, h),
                    (rng.randint(-300, 16 * w + 300), rng.randint(-300, 16 * h + 300)),
                    (rng.randint(0, 200), rng.randint(0, 300)))
        f["ready"], f["grant"] = rng.choice((100, 60)), rng.choice((100, 40))
        out.append(f)
    # a foveated frame of zero height
    out.append(foveate(frame(2, 0, 0, 0, 1, 1, fixed_rot(rotation(0, 0, 0)), [0, 0, 0]),
                       (10, 10), (5, 5)))
    return out


def tile_word(tile):
    tx, ty, r = tile
    return (tx << 16) | (ty << 8) | (r.bit_length() - 1)


def frame_words(f):
    words = [f["w"], f["h"], f["cx"], f["cy"], f["inv_fx"], f["inv_fy"]]
    words += [f["rot"][i][j] & MASK24 for i in range(3) for j in range(3)]
    words += [t & MASK24 for t in f["trans"]]
    words += [f["ready"], f["grant"], f["full_rate"]]
    words += [f["box"]["empty"]] + f["box"]["lo"] + f["box"]["hi"]
    words += [f["fov_enable"], f["gaze"][0] & 0xFFFF, f["gaze"][1] & 0xFFFF]
    words += f["radii"] + [len(model.work_tiles(f))]
    words += [f["hint_read"], f["margin"], f["dt"], f["hint_pct"], f["hint_late"]]
    words += [f["proposal"], f["p"]]
    return words


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--spec", help="check the seed tables against this document")
    args = parser.parse_args()

    check_bounds()
    if args.spec:
        rsqrt, recip = appendix_tables(args.spec)
        assert rsqrt == [model.RSQRT_SEED[i] for i in range(16, 64)], "RSQRT_SEED"
        assert recip == model.RECIP_SEED, "RECIP_SEED"

    rng = random.Random(args.seed)
    hint_rng = random.Random(args.seed + 1000)
    os.makedirs(args.out, exist_ok=True)
    all_frames = frames(rng)
    total = 0
    hits = 0
    digits = (model.RAY_BITS + 3) // 4
    rates = {1: 0, 2: 0, 4: 0}
    outside = 0
    counts = {"started": 0, "past": 0, "at_far": 0, "rounded": 0, "rounded_zero": 0}
    with open(os.path.join(args.out, "frames.hex"), "w", encoding="ascii") as fh, \
            open(os.path.join(args.out, "tiles.hex"), "w", encoding="ascii") as th, \
            open(os.path.join(args.out, "rays.hex"), "w", encoding="ascii") as rh, \
            open(os.path.join(args.out, "hints.hex"), "w", encoding="ascii") as hh:
        for f in all_frames:
            fh.write(" ".join(f"{w:08x}" for w in frame_words(f)) + "\n")
            for tile in model.work_tiles(f):
                th.write(f"{tile_word(tile):08x}\n")
                rates[tile[2]] += 1
            for word, hint_word in hinted_rays(hint_rng, f, counts):
                rh.write(f"{word:0{digits}x}\n")
                hh.write(f"{hint_word:010x}\n")
                outside += (word >> (model.RAY_BITS - 12)) & 1
                hits += (word >> (model.RAY_BITS - 13)) & 1
                total += 1
    print(f"{len(all_frames)} frames, {total} rays, {hits} hits, {outside} outside, "
          f"work tiles at rate 1, 2, 4: {rates[1]}, {rates[2]}, {rates[3 + 1]}, "
          f"{counts['started']} hit rays started after grid point 0, {counts['past']} fell back "
          f"from a start past t_far, {counts['at_far']} started exactly at t_far, "
          f"{counts['rounded']} moved by the proposal rounding, {counts['rounded_zero']} of them "
          f"to grid point 0")
    assert counts["started"] > 0 and counts["past"] > 0 and counts["at_far"] > 0
    assert counts["rounded"] > 0 and counts["rounded_zero"] > 0


if __name__ == "__main__":
    main()

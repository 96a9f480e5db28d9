"""Integer model of the work tile walk, the camera, the normalization and the slab test against the
occupied box."""

import math

FIX_W = 24
INV_W = 30
TILE_DIM = 16
REGION_TILES = 4
REGION_DIM = REGION_TILES * TILE_DIM
CELL = 1 << 15
WHOLE_GRID = {"empty": 0, "lo": [0, 0, 0], "hi": [15, 15, 15]}


def _rsqrt_seed_entry(i):
    # floor(2^16 / sqrt((i + 0.5) / 16) + 0.5) in integers, the largest s
    # with (2s - 1)^2 (2i + 1) <= 2^39
    target = 1 << 39
    s = int(2 ** 16 / math.sqrt((i + 0.5) / 16) + 0.5) + 2
    while (2 * s - 1) ** 2 * (2 * i + 1) > target:
        s -= 1
    return s


def _recip_seed_entry(k):
    # floor(2^16 / (1 + (k + 0.5) / 64) + 0.5) in integers
    return (2 ** 24 + 129 + 2 * k) // (2 * (129 + 2 * k))


RSQRT_SEED = {i: _rsqrt_seed_entry(i) for i in range(16, 64)}
RECIP_SEED = [_recip_seed_entry(k) for k in range(64)]


def shift(x, s):
    return x << s if s >= 0 else x >> -s


def bitlen(x):
    return x.bit_length()


def clamp(x, lo, hi):
    return max(lo, min(hi, x))


def sat_s24(x):
    return clamp(x, -(1 << 23), (1 << 23) - 1)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def rsqrt(n2):
    e = bitlen(n2) - 1
    j = e >> 1
    m = shift(n2, 14 - 2 * j)
    assert (1 << 14) <= m < (1 << 16)
    y = RSQRT_SEED[m >> 10]
    for _ in range(2):
        a = (y * y) >> 16
        b = (m * a) >> 14
        c = 3 * 2 ** 16 - b
        y = (y * c) >> 17
    return y, j


def recip(d):
    a = abs(d)
    e = bitlen(a) - 1
    m = shift(a, 15 - e)
    assert (1 << 15) <= m < (1 << 16)
    y = RECIP_SEED[(m >> 9) & 63]
    for _ in range(2):
        b = (m * y) >> 15
        c = 2 ** 17 - b
        y = (y * c) >> 16
    inv = shift(y, 22 - e)
    return -inv if d < 0 else inv


def region_rate(cfg, rx, ry):
    """Rate of region (rx, ry) from the squared distance of the gaze to its rectangle."""
    if not cfg.get("fov_enable"):
        return 1
    gx, gy = cfg["gaze"]
    r1, r2 = cfg["radii"]
    x0 = REGION_DIM * rx
    y0 = REGION_DIM * ry
    x1 = x0 + REGION_DIM - 1
    y1 = y0 + REGION_DIM - 1
    dx = gx - clamp(gx, x0, x1)
    dy = gy - clamp(gy, y0, y1)
    d2 = dx * dx + dy * dy
    if d2 <= r1 * r1:
        return 1
    if d2 <= r2 * r2:
        return 2
    return 4


def work_tiles(cfg):
    """Work tiles in walk order as (tx, ty, r), regions and their work tiles in raster order."""
    width, height = cfg["w"], cfg["h"]
    tiles = []
    for ry in range(-(-height // REGION_TILES)):
        for rx in range(-(-width // REGION_TILES)):
            r = region_rate(cfg, rx, ry)
            for j in range(REGION_TILES // r):
                for i in range(REGION_TILES // r):
                    tx = REGION_TILES * rx + r * i
                    ty = REGION_TILES * ry + r * j
                    if tx < width and ty < height:
                        tiles.append((tx, ty, r))
    return tiles


MISS = {"outside": 0, "hit": 0, "t_near": 0, "org": [0, 0, 0], "dir": [0, 0, 0],
        "inv": [0, 0, 0], "parallel": [0, 0, 0], "t_far": 0}


def tile_rays(cfg, tx, ty, r):
    """The 256 rays of a work tile in block order, each with its block index."""
    rays = []
    for by in range(TILE_DIM):
        for bx in range(TILE_DIM):
            x0 = TILE_DIM * tx + r * bx
            y0 = TILE_DIM * ty + r * by
            if x0 >= TILE_DIM * cfg["w"] or y0 >= TILE_DIM * cfg["h"]:
                rays.append((dict(MISS, outside=1), TILE_DIM * by + bx))
            else:
                rays.append((ray(cfg, x0, y0, r), TILE_DIM * by + bx))
    return rays


def ray(cfg, x0, y0, r=1):
    """Ray of the r x r block with top-left pixel (x0, y0) as a dict of signed field values."""
    rot = cfg["rot"]
    org = cfg["trans"]
    u = 16 * x0 + 8 * r - cfg["cx"]
    v = 16 * y0 + 8 * r - cfg["cy"]
    xc = sat_s24((u * cfg["inv_fx"]) >> 12)
    yc = sat_s24((v * cfg["inv_fy"]) >> 12)
    zc = 1 << 20
    dw = [(rot[i][0] * xc + rot[i][1] * yc + rot[i][2] * zc) >> 22 for i in range(3)]
    n2 = sum(w * w for w in dw)
    miss = dict(MISS)
    if n2 == 0:
        return miss
    y, j = rsqrt(n2)
    d = [sat_s24(shift(w * y, 6 - j)) for w in dw]

    box = cfg.get("box", WHOLE_GRID)
    box_lo = [CELL * b for b in box["lo"]]
    box_hi = [CELL * (b + 1) for b in box["hi"]]
    inv = [0, 0, 0]
    parallel = [0, 0, 0]
    lo = [0, 0, 0]
    hi = [0, 0, 0]
    missed = bool(box["empty"])
    for i in range(3):
        if abs(d[i]) < (1 << 10):
            parallel[i] = 1
            lo[i] = -math.inf
            hi[i] = math.inf
            if not box_lo[i] <= org[i] < box_hi[i]:
                missed = True
            continue
        inv[i] = recip(d[i])
        ta = (box_lo[i] - org[i]) * inv[i]
        tb = (box_hi[i] - org[i]) * inv[i]
        lo[i] = -((-min(ta, tb)) >> 16)
        hi[i] = max(ta, tb) >> 16
    t_near = max(0, lo[0], lo[1], lo[2])
    t_far = min((1 << 24) - 1, hi[0], hi[1], hi[2])
    if missed or t_near > t_far:
        return miss
    return {"outside": 0, "hit": 1, "t_near": t_near, "org": list(org), "dir": d,
            "inv": inv, "parallel": parallel, "t_far": t_far}


def pack_ray(r, ctx, pix):
    """ray_t of ftb_pkg as an integer, fields from the most significant end."""
    fields = [
        (ctx, 3), (pix, 8), (r["outside"], 1), (r["hit"], 1), (r["t_near"], FIX_W),
        (r["org"][2], FIX_W), (r["org"][1], FIX_W), (r["org"][0], FIX_W),
        (r["dir"][2], FIX_W), (r["dir"][1], FIX_W), (r["dir"][0], FIX_W),
        (r["inv"][2], INV_W), (r["inv"][1], INV_W), (r["inv"][0], INV_W),
        (r["parallel"][2], 1), (r["parallel"][1], 1), (r["parallel"][0], 1),
        (r["t_far"], FIX_W),
    ]
    word = 0
    for value, width in fields:
        assert -(1 << width) < value < (1 << width)
        word = (word << width) | (value & ((1 << width) - 1))
    return word


RAY_BITS = 3 + 8 + 1 + 1 + FIX_W + 3 * FIX_W + 3 * FIX_W + 3 * INV_W + 3 + FIX_W


def proposal_start(k0, t_near, dt, proposal, p):
    """(k0, t_start) of a hinted start with CONTACT.PROPOSAL and P: with PROPOSAL set, k0 is
    rounded down to a multiple of S = 2^P after the t_far check, and t_start follows it"""
    if proposal:
        k0 &= ~((1 << p) - 1)
    return k0, t_near + k0 * max(dt, 1)

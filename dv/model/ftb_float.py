import numpy as np

import fp16
import mlp
from ftb_model import FEAT_OFFSET

TOLERANCE = 2.0 ** -8
TARGET = 0.99


def occupancy(image):
    """64^3 occupancy indexed [x, y, z] and the occupied coarse box, or None"""
    coarse = np.zeros((16, 16, 16), dtype=bool)
    fine = np.zeros((64, 64, 64), dtype=bool)
    words = np.frombuffer(image, dtype="<u8", count=4096, offset=0x1000)
    for c in np.nonzero(np.unpackbits(np.frombuffer(image, dtype=np.uint8, count=512),
                                      bitorder="little"))[0]:
        cx, cy, cz = c % 16, (c // 16) % 16, c // 256
        coarse[cx, cy, cz] = True
        word = int(words[c])
        for bit in range(64):
            if word >> bit & 1:
                fine[4 * cx + bit % 4, 4 * cy + (bit // 4) % 4, 4 * cz + bit // 16] = True
    if not coarse.any():
        return fine, None
    cells = np.nonzero(coarse)
    box = ([int(axis.min()) for axis in cells], [int(axis.max()) for axis in cells])
    return fine, box


def rates(config):
    """rate of every pixel from the real distance of its 64 x 64 region to the gaze"""
    rows, cols = 16 * config.height, 16 * config.width
    py, px = np.meshgrid(np.arange(rows), np.arange(cols), indexing="ij")
    if not config.fov_enable:
        return np.ones((rows, cols), dtype=np.int64)
    gx, gy = config.gaze
    left, top = px - px % 64, py - py % 64
    dx = np.maximum(np.maximum(left - gx, gx - (left + 63)), 0)
    dy = np.maximum(np.maximum(top - gy, gy - (top + 63)), 0)
    distance = np.hypot(dx, dy)
    return np.where(distance <= config.radii[0], 1, np.where(distance <= config.radii[1], 2, 4))


def blocks_of(config):
    """top-left pixels and rates of the inside blocks, and the block of every pixel"""
    rate = rates(config)
    rows, cols = rate.shape
    py, px = np.meshgrid(np.arange(rows), np.arange(cols), indexing="ij")
    corner = (px % rate == 0) & (py % rate == 0)
    number = np.full((rows, cols), -1, dtype=np.int64)
    number[corner] = np.arange(int(corner.sum()))
    source = number[py - py % rate, px - px % rate]
    return {"x0": px[corner], "y0": py[corner], "rate": rate[corner], "source": source.ravel()}


def generate_rays(config, box, blocks):
    """rays through the centers of the inside blocks"""
    half = blocks["rate"] / 2.0
    xc = (blocks["x0"] + half - config.cx / 16.0) * (config.inv_fx * 2.0 ** -28)
    yc = (blocks["y0"] + half - config.cy / 16.0) * (config.inv_fy * 2.0 ** -28)
    rotation = np.array(config.rot, dtype=np.float64) * 2.0 ** -22
    camera = np.stack([xc, yc, np.ones_like(xc)])
    direction = rotation @ camera
    norm = np.sqrt(np.sum(direction * direction, axis=0))
    direction = direction / np.where(norm > 0, norm, 1.0)
    origin = np.array(config.trans, dtype=np.float64) * 2.0 ** -19

    t_near = np.zeros(len(xc))
    t_far = np.full(len(xc), (2.0 ** 24 - 1) * 2.0 ** -19)
    miss = (norm == 0) | (box is None)
    if box is None:
        box = ([0] * 3, [15] * 3)
    with np.errstate(divide="ignore", invalid="ignore"):
        for i in range(3):
            d = direction[i]
            low, high = box[0][i] / 16.0, (box[1][i] + 1) / 16.0
            parallel = d == 0
            if not low <= origin[i] < high:
                miss = miss | parallel
            ta = (low - origin[i]) / d
            tb = (high - origin[i]) / d
            t_near = np.where(parallel, t_near, np.maximum(t_near, np.minimum(ta, tb)))
            t_far = np.where(parallel, t_far, np.minimum(t_far, np.maximum(ta, tb)))
    hit = ~miss & (t_near <= t_far)
    return hit, t_near, t_far, direction, origin


def dequantized(image, level, scale):
    """(8, 4096) real values of the two features of an INT8 level, q S 2^-8"""
    start = FEAT_OFFSET + 32 * 2048 * level
    data = np.frombuffer(image, dtype=np.int8, count=32 * 2048, offset=start)
    # bytes of word i of bank b: feature 0 and 1 of entry i, then of entry i + 2048
    data = data.reshape(2048, 8, 4).transpose(1, 2, 0).astype(np.float64)
    step = fp16.to_float(scale) * 2.0 ** -8
    feature0 = np.concatenate([data[:, 0], data[:, 2]], axis=1) * step
    feature1 = np.concatenate([data[:, 1], data[:, 3]], axis=1) * step
    return feature0, feature1


def encode(config, scene, pos):
    n = pos.shape[1]
    out = np.empty((n, 32))
    k0, k1, k2 = config.hash_k
    for level, (res, dense) in enumerate(config.levels):
        xs = pos * res
        cell = np.floor(xs).astype(np.int64)
        frac = xs - cell
        half = (res + 2) >> 1
        if config.int8[level]:
            mask = 0xFFF
            table0, table1 = dequantized(scene.image, level, config.scale[level])
        else:
            mask = 0x7FF
            table0, table1 = scene.feat0[level], scene.feat1[level]
        sum0 = np.zeros(n)
        sum1 = np.zeros(n)
        for c in range(8):
            b = [(c >> i) & 1 for i in range(3)]
            x = [cell[i] + b[i] for i in range(3)]
            bank = (x[0] & 1) + 2 * (x[1] & 1) + 4 * (x[2] & 1)
            h = [x[i] >> 1 for i in range(3)]
            if dense:
                index = h[0] + half * (h[1] + half * h[2])
            else:
                index = ((h[0] * k0) ^ (h[1] * k1) ^ (h[2] * k2)) & mask
            w = np.ones(n)
            for i in range(3):
                w = w * (frac[i] if b[i] else 1.0 - frac[i])
            sum0 += w * table0[bank, index]
            sum1 += w * table1[bank, index]
        out[:, 2 * level] = sum0
        out[:, 2 * level + 1] = sum1
    return out


def surface_hints(config, surface, blocks):
    """hint of every block's ray from a hint surface, one ray at a time"""
    hints = np.zeros(len(blocks["x0"]), dtype=np.int64)
    if not config.hint_read:
        return hints
    width, height = config.width, config.height
    words = np.frombuffer(bytes(surface), dtype="<u2", count=16 * width * height)
    reach = min(config.dilate, 4)
    codes = {1: 0, 2: 1, 4: 2}
    for ray, (x0, y0, rate) in enumerate(zip(blocks["x0"], blocks["y0"], blocks["rate"])):
        home_x, home_y = int(x0) // 4, int(y0) // 4
        if config.refresh:
            period = 2 ** config.refresh
            if (home_x + home_y) % period == config.phase % period:
                continue
        least = None
        for block_y in range(home_y - reach, home_y + reach + 1):
            for block_x in range(home_x - reach, home_x + reach + 1):
                if not (0 <= block_x < 4 * width and 0 <= block_y < 4 * height):
                    continue
                tile = width * (block_y // 4) + block_x // 4
                word = int(words[16 * tile + 4 * (block_y % 4) + block_x % 4])
                if word % 4 > codes[int(rate)]:
                    least = 0
                    break
                least = word // 4 if least is None else min(least, word // 4)
            if least == 0:
                break
        hints[ray] = least or 0
    return hints


def first_points(config, hints, t_near, t_far, dt):
    """grid point each ray starts at: the last one at least MARGIN in front of its hint"""
    front = hints * 2.0 ** -9 - config.margin * 2.0 ** -19
    ahead = front - t_near
    skip = np.where((hints > 0) & (ahead > 0), np.floor(ahead / dt), 0.0)
    skip = np.where(t_near + skip * dt > t_far, 0.0, skip)
    return skip.astype(np.int64)


def alphas(config, sigma, delta):
    """1 - exp(-sigma delta), with ALPHA_FLOOR on sigma delta log2(e) in Q6.16"""
    with np.errstate(invalid="ignore", over="ignore"):
        alpha = np.where(np.isnan(sigma) | (sigma <= 0), 0.0, -np.expm1(-sigma * delta))
        alpha = np.where(sigma * delta * np.log2(np.e) < config.alpha_floor * 2.0 ** -16, 0.0,
                         alpha)
    return np.where(np.isposinf(sigma), 1.0, alpha)


def main_points(config, scene, owner, k, pos, dt, rays, counts=None):
    """the occupied points the main pass samples, from float64 proposal weights, and their deltas

    Interval j holds grid points j S to j S + S - 1. Its proposal sample lies on
    its first occupied point, w = T_P alpha, and its count is 2^m for the
    largest m up to P with w >= WMIN 2^-16 2^m, or 0 below WMIN 2^-16.
    """
    size = 1 << config.p
    largest = (2.0 ** 24 - 1) * 2.0 ** -19
    number = k // size
    new = np.ones(len(k), dtype=bool)
    new[1:] = (owner[1:] != owner[:-1]) | (number[1:] != number[:-1])
    anchor = np.nonzero(new)[0]
    sigma = mlp.evaluate_float(encode(config, scene, pos[:, anchor]), mlp.PROPOSAL)[:, 0]
    alpha = alphas(config, sigma, min(size * dt, largest))
    weight = np.zeros(len(anchor))
    trans = np.ones(rays)
    a_owner = owner[anchor]
    rank = np.arange(len(anchor)) - np.searchsorted(a_owner, a_owner)
    for m in range(int(rank.max(initial=-1)) + 1):
        index = np.nonzero(rank == m)[0]
        weight[index] = trans[a_owner[index]] * alpha[index]
        trans[a_owner[index]] *= 1.0 - alpha[index]
    floor = config.wmin * 2.0 ** -16
    code = np.zeros(len(anchor), dtype=np.int64)
    for m in range(config.p + 1):
        code = np.where(weight >= floor * 2.0 ** m, m + 1, code)
    spacing = np.where(code > 0, size >> np.maximum(code - 1, 0), 0)
    of_point = np.cumsum(new) - 1
    step = spacing[of_point]
    chosen = (step > 0) & ((k - k[anchor][of_point]) % np.maximum(step, 1) == 0)
    if counts is not None:
        counts["codes"] = code
        counts["intervals"] = len(anchor)
    return np.nonzero(chosen)[0], np.minimum(step[chosen] * dt, largest)


def render(config, scene, chunk=1 << 16, prev_surface=None, counts=None):
    """float64 RGBA in [0, 1] and depth per pixel, in raster order

    With the frame's read flag set, every ray starts at the grid point its hint
    from prev_surface gives. counts, when given, receives the rays started
    late and the grid points skipped.
    """
    fine, box = occupancy(scene.image)
    blocks = blocks_of(config)
    hit, t_near, t_far, direction, origin = generate_rays(config, box, blocks)
    dt = config.dt * 2.0 ** -19
    hit_index = np.nonzero(hit)[0]
    points = np.floor((t_far[hit_index] - t_near[hit_index]) / dt).astype(np.int64) + 1
    skip = np.zeros(len(hit_index), dtype=np.int64)
    if config.hint_read:
        hints = surface_hints(config, prev_surface, blocks)[hit_index]
        skip = np.minimum(first_points(config, hints, t_near[hit_index], t_far[hit_index], dt),
                          points - 1)
    size = 1 << config.p if config.proposal else 1
    skip = skip - skip % size
    if counts is not None:
        counts["hinted"] = int(np.count_nonzero(skip))
        counts["hint_skipped"] = int(skip.sum())
    walked = points - skip
    first = np.concatenate([[0], np.cumsum(walked)[:-1]]).astype(np.int64)
    owner = np.repeat(np.arange(len(hit_index)), walked)
    k = np.arange(int(walked.sum())) - first[owner] + skip[owner]
    t = t_near[hit_index][owner] + k * dt
    pos = origin[:, None] + t[None, :] * direction[:, hit_index][:, owner]
    pos = np.clip(pos, 0.0, 1.0 - 2.0 ** -24)
    cell = np.minimum((pos * 64).astype(np.int64), 63)
    keep = np.nonzero(fine[cell[0], cell[1], cell[2]])[0]
    owner, k, t, pos = owner[keep], k[keep], t[keep], pos[:, keep]
    delta = np.full(len(t), dt)
    if config.proposal:
        chosen, delta = main_points(config, scene, owner, k, pos, dt, len(hit_index), counts)
        owner, t, pos = owner[chosen], t[chosen], pos[:, chosen]
    count = np.bincount(owner, minlength=len(hit_index))
    offset = np.concatenate([[0], np.cumsum(count)[:-1]]).astype(np.int64)

    result = np.empty((len(t), 4))
    for start in range(0, len(t), chunk):
        stop = min(len(t), start + chunk)
        result[start:stop] = mlp.evaluate_float(encode(config, scene, pos[:, start:stop]))

    alpha = alphas(config, result[:, 0], delta)
    colors = np.clip(np.nan_to_num(result[:, 1:4], nan=0.0, posinf=1.0, neginf=0.0), 0.0, 1.0)

    rays = len(hit_index)
    threshold = config.t_thresh * 2.0 ** -23
    trans = np.ones(rays)
    color = np.zeros((rays, 3))
    depth = np.zeros(rays)
    live = np.arange(rays)
    ended = np.zeros(rays, dtype=bool)
    step = 0
    while True:
        live = live[(count[live] > step) & ~ended[live]]
        if not len(live):
            break
        index = offset[live] + step
        w = trans[live] * alpha[index]
        trans[live] = trans[live] * (1.0 - alpha[index])
        color[live] += w[:, None] * colors[index]
        depth[live] += w * t[index]
        ended[live] = trans[live] < threshold
        step += 1

    pixels = len(hit)
    out = np.zeros((pixels, 4))
    all_trans = np.ones(pixels)
    all_trans[hit_index] = trans
    out[hit_index, :3] = color
    background = np.array([min(b, 0x8000) for b in config.bg]) * 2.0 ** -15
    out[:, :3] = np.minimum(out[:, :3] + all_trans[:, None] * background[None, :], 1.0)
    out[:, 3] = 1.0 - all_trans
    out_depth = np.zeros(pixels)
    out_depth[hit_index] = np.minimum(0xFFFF, depth * config.depth_scale)
    return out[blocks["source"]], out_depth[blocks["source"]]


def compare(frame, reference, limit=20, out=print):
    """share of pixels whose four channels agree within 2^-8, misses printed"""
    model = fp16.DECODE[frame.rgba]
    error = np.abs(model - reference)
    good = np.all(error <= TOLERANCE, axis=1)
    share = float(np.mean(good))
    width = 16 * frame.config.width
    misses = np.nonzero(~good)[0]
    for pixel in misses[:limit]:
        y, x = divmod(int(pixel), width)
        bit = " ".join(f"{value:.5f}" for value in model[pixel])
        real = " ".join(f"{value:.5f}" for value in reference[pixel])
        out(f"miss pixel ({x}, {y}) model {bit} float {real}")
    if len(misses) > limit:
        out(f"{len(misses) - limit} further misses not printed")
    out(f"agreement within 2^-8: {100 * share:.3f}% of {len(good)} pixels, "
        f"{len(misses)} misses, max error {error.max():.6f}, "
        f"target {100 * TARGET:.0f}% {'met' if share >= TARGET else 'NOT met'}")
    return share

import numpy as np

import fp16
from ftb_model import FEAT_OFFSET, LEVEL_RESET, OFFSETS, SCENE_BYTES

SEED = 20240

SCENE_BASE = 0x01_0020_0000
RGBA_BASE = 0x01_8000_0000
DEPTH_BASE = 0x01_C000_0000

HASH_RESET = (0x00000001, 0x9E3779B1, 0x30025795)
DENSE = 1 << 16


class Field:
    """a few soft blobs with two color parameters"""

    def __init__(self, blobs):
        self.blobs = blobs

    def evaluate(self, points):
        """density, color a and color b at (N, 3) points"""
        density = np.zeros(len(points))
        a = np.zeros(len(points))
        b = np.zeros(len(points))
        for center, radius, color_a, color_b in self.blobs:
            r2 = ((points[:, 0] - center[0]) ** 2 + (points[:, 1] - center[1]) ** 2
                  + (points[:, 2] - center[2]) ** 2) * (1.0 / radius ** 2)
            inside = np.nonzero(r2 < 1.0)[0]
            weight = (1.0 - r2[inside]) ** 2
            density[inside] += weight
            a[inside] += weight * color_a
            b[inside] += weight * color_b
        scale = 1.0 / np.maximum(density, 1e-12)
        return np.minimum(density, 1.0), a * scale, b * scale


def blob_field(rng, count=5):
    blobs = []
    for _ in range(count):
        center = rng.uniform(0.25, 0.75, size=3)
        radius = rng.uniform(0.12, 0.22)
        blobs.append((tuple(center), radius, rng.uniform(-1, 1), rng.uniform(-1, 1)))
    return Field(blobs)


def corner_field():
    return Field([((0.02, 0.02, 0.02), 0.05, 0.8, -0.6)])


def occupancy(field):
    """coarse grid bytes and fine grid bytes"""
    grid = np.arange(65) / 64.0
    x, y, z = np.meshgrid(grid, grid, grid, indexing="ij")
    density = field.evaluate(np.stack([x.ravel(), y.ravel(), z.ravel()], axis=1))[0]
    corner = density.reshape(65, 65, 65) > 0
    fine = np.zeros((64, 64, 64), dtype=bool)
    for dx in range(2):
        for dy in range(2):
            for dz in range(2):
                fine |= corner[dx:dx + 64, dy:dy + 64, dz:dz + 64]
    # fine[x, y, z] to the word of coarse cell c, bit fx + 4 fy + 16 fz
    cells = fine.reshape(16, 4, 16, 4, 16, 4).transpose(4, 2, 0, 5, 3, 1)
    cells = cells.reshape(4096, 64)
    weights = np.array([1 << bit for bit in range(64)], dtype=np.uint64)
    words = (cells.astype(np.uint64) * weights).sum(axis=1, dtype=np.uint64)
    coarse_bits = cells.any(axis=1)
    coarse = np.packbits(coarse_bits.reshape(512, 8), axis=1, bitorder="little")
    return coarse.tobytes(), words.astype("<u8").tobytes()


def level_vertices(res, rng, limit=1 << 18):
    """integer vertex coordinates to fill a level with, (N, 3)"""
    side = res + 1
    if side ** 3 <= limit:
        axis = np.arange(side)
        x, y, z = np.meshgrid(axis, axis, axis, indexing="ij")
        return np.stack([x.ravel(), y.ravel(), z.ravel()], axis=1)
    return rng.integers(0, side, size=(limit, 3))


def entry_of(vertices, res, dense, hash_k):
    x = vertices.astype(np.int64)
    bank = (x[:, 0] & 1) + 2 * (x[:, 1] & 1) + 4 * (x[:, 2] & 1)
    h = x >> 1
    if dense:
        half = (res + 2) >> 1
        index = h[:, 0] + half * (h[:, 1] + half * h[:, 2])
    else:
        k = [value & 0x7FF for value in hash_k]
        index = ((h[:, 0] * k[0]) ^ (h[:, 1] * k[1]) ^ (h[:, 2] * k[2])) & 0x7FF
    return bank, index


def feature_tables(field, levels, hash_k, rng, control=None, opacity=1.0, sigma=None):
    """(16, 2048, 8) feature 0 and feature 1 values in float64

    opacity scales the level 0 density; a given sigma replaces every density
    feature by a constant that the MLP turns into that sigma.
    """
    feat0 = np.zeros((16, 2048, 8))
    feat1 = np.zeros((16, 2048, 8))
    for level, (res, dense) in enumerate(levels):
        vertices = level_vertices(res, rng)
        density, a, b = field.evaluate(vertices / float(res))
        if level == 0:
            values = (opacity * density, a)
        elif level == 1:
            values = (density, b)
        elif level == 15:
            values = (0.1 * density, np.zeros_like(density))
        else:
            values = (density, 0.5 * a)
        if sigma is not None:
            flat = np.full(len(vertices), (sigma + 2.0) / 16.0 if level == 0 else 0.0)
            values = (flat, values[1])
        if level == 15 and control is not None:
            values = control(vertices)
        bank, index = entry_of(vertices, res, dense, hash_k)
        slot = index * 8 + bank
        hits = np.bincount(slot, minlength=2048 * 8)
        for table, value in ((feat0, values[0]), (feat1, values[1])):
            total = np.bincount(slot, weights=value, minlength=2048 * 8)
            table[level] = (total / np.maximum(hits, 1)).reshape(2048, 8)
    return feat0, feat1


def scene_image(field, levels, hash_k, rng, control=None, empty=False, occupied=None,
                **features):
    """occupied, when given, is the field whose support is marked in the grids"""
    image = bytearray(SCENE_BYTES)
    if empty:
        return bytes(image)
    coarse, fine = occupancy(occupied or field)
    image[0:len(coarse)] = coarse
    image[0x1000:0x1000 + len(fine)] = fine
    feat0, feat1 = feature_tables(field, levels, hash_k, rng, control, **features)
    words = fp16.vfrom_float(feat0) | (fp16.vfrom_float(feat1) << 16)
    image[FEAT_OFFSET:] = words.astype("<u4").tobytes()
    return bytes(image)


# camera

def look_at(eye, target):
    """POSE words mapping camera space to box coordinates"""
    eye = np.array(eye, dtype=float)
    forward = np.array(target, dtype=float) - eye
    forward /= np.linalg.norm(forward)
    right = np.cross([0.0, 1.0, 0.0], forward)
    right /= np.linalg.norm(right)
    down = np.cross(forward, right)
    rotation = np.stack([right, down, forward], axis=1)
    words = []
    for i in range(3):
        for j in range(3):
            words.append(int(round(rotation[i, j] * (1 << 22))) & 0xFFFFFF)
        words.append(int(round(eye[i] * (1 << 19))) & 0xFFFFFF)
    return words


def camera_registers(width, height, eye, target, half_angle):
    """registers of a camera framing half_angle radians across half the width"""
    pixels_x = 16 * width
    focal = (pixels_x / 2.0) / np.tan(half_angle)
    inv_f = int(round((1 << 28) / focal))
    regs = [
        ("IMG_TILES", width | (height << 8)),
        ("PRINCIPAL", (8 * pixels_x) | ((8 * 16 * height) << 16)),
        ("INV_FX", inv_f),
        ("INV_FY", inv_f),
    ]
    regs += [(f"POSE{i}", word) for i, word in enumerate(look_at(eye, target))]
    return regs


def level_registers(levels):
    return [(f"LEVEL{l}", word) for l, word in enumerate(levels)]


def reset_levels():
    return [LEVEL_RESET[l] | (DENSE if l < 2 else 0) for l in range(16)]


def effective_levels(words):
    out = []
    for word in words:
        res = (word & 0xFFF) or 1
        out.append((res, bool(word & DENSE) and res <= 23))
    return out


def bg_registers(red, green, blue):
    return [("BG_RG", red | (green << 16)), ("BG_B", blue)]


def base_registers():
    return [
        ("IRQ_ENABLE", 0x3),
        ("SCENE_BASE_LO", SCENE_BASE & 0xFFFFF000),
        ("SCENE_BASE_HI", SCENE_BASE >> 32),
        ("RGBA_BASE_LO", RGBA_BASE & 0xFFFFF000),
        ("RGBA_BASE_HI", RGBA_BASE >> 32),
        ("DEPTH_BASE_LO", DEPTH_BASE & 0xFFFFF000),
        ("DEPTH_BASE_HI", DEPTH_BASE >> 32),
    ]


FRONT_EYE = (0.5 + 1.5 * np.sin(0.5) * np.cos(0.3), 0.5 - 1.5 * np.sin(0.3),
             0.5 - 1.5 * np.cos(0.5) * np.cos(0.3))
CENTER = (0.5, 0.5, 0.5)


def control_regions(vertices):
    """level 15 control features by vertex, for the special values case"""
    x, y = vertices[:, 0], vertices[:, 1]
    sigma_control = np.select([x <= 1, x <= 3], [2000.0, -2000.0], -700.0)
    color_control = np.select([y <= 1, y == 2], [2000.0, -2000.0], 0.0)
    return sigma_control, color_control


CONTENT_OPACITY = 3.0


def content_registers(width, height):
    regs = base_registers()
    regs += camera_registers(width, height, FRONT_EYE, CENTER, 0.42)
    regs += [("DT", 0x4000), ("DEPTH_SCALE", 0x1000)]
    regs += bg_registers(0x0CCD, 0x0CCD, 0x1999)
    regs += [(f"HASH_K{i}", k) for i, k in enumerate(HASH_RESET)]
    return regs + level_registers(reset_levels())


def content_image(rng):
    levels = effective_levels(reset_levels())
    return scene_image(blob_field(rng), levels, HASH_RESET, rng, opacity=CONTENT_OPACITY)


def case_content(rng, width=16, height=16):
    return content_image(rng), content_registers(width, height)


def case_small(rng):
    return case_content(rng, 2, 2)


def case_empty(rng):
    regs = content_registers(16, 16) + bg_registers(0x2000, 0x4000, 0x6000)
    return scene_image(None, None, None, rng, empty=True), regs


def sparse_field(rng):
    blobs = []
    for center in ((0.3, 0.62, 0.55), (0.66, 0.35, 0.4), (0.58, 0.7, 0.72)):
        blobs.append((center, rng.uniform(0.05, 0.08), rng.uniform(-1, 1), rng.uniform(-1, 1)))
    return Field(blobs)


def case_sparse(rng):
    regs = content_registers(4, 4)
    image = scene_image(sparse_field(rng), effective_levels(reset_levels()), HASH_RESET, rng,
                        opacity=CONTENT_OPACITY)
    return image, regs


# a ball inside brick (1, 1, 1), which spans [0.25, 0.5) on every axis
BRICK_CENTER = (0.375, 0.375, 0.375)


def case_onebrick(rng):
    levels = reset_levels()
    regs = base_registers()
    eye = np.array(BRICK_CENTER) + 0.6 * np.array([-0.6, 0.64, 0.48])
    regs += camera_registers(2, 2, tuple(eye), BRICK_CENTER, 0.2)
    regs += [("DT", 0x1000), ("DEPTH_SCALE", 0x2000)]
    regs += bg_registers(0x1000, 0x1000, 0x1000)
    regs += level_registers(levels)
    field = Field([(BRICK_CENTER, 0.1, 0.8, -0.6)])
    image = scene_image(field, effective_levels(levels), HASH_RESET, rng, opacity=0.3)
    return image, regs


def case_miss(rng):
    regs = base_registers()
    regs += camera_registers(2, 2, (0.5, 0.5, -1.0), (0.5, 0.5, -2.0), 0.5)
    regs += bg_registers(0x8000, 0x4000, 0x0100)
    return content_image(rng), regs


def case_specials(rng):
    levels = reset_levels()
    levels[15] = 4 | DENSE
    regs = base_registers()
    regs += camera_registers(2, 2, FRONT_EYE, CENTER, 0.42)
    regs += [("DT", 0x4000)]
    regs += bg_registers(0x0CCD, 0x0CCD, 0x1999)
    regs += level_registers(levels)
    image = scene_image(blob_field(rng), effective_levels(levels), HASH_RESET, rng,
                        control=control_regions)
    return image, regs


def case_segments(rng):
    levels = reset_levels()
    levels[1] = 23 | DENSE
    levels[2] = 0
    levels[3] = 300 | DENSE
    levels[15] = 4095
    hash_k = (0x00000EC3, 0x12345679, 0xFFFFF801)
    regs = base_registers()
    regs += camera_registers(3, 2, FRONT_EYE, CENTER, 0.45)
    regs += [("DT", 0x1000), ("SEG_TABLE0", 0x0F1F5F23), ("SEG_TABLE1", 0x9A0B3C71),
             ("CONTACT", 0xF), ("DEPTH_SCALE", 0xA000), ("T_THRESH", 0x010000)]
    regs += bg_registers(0xFFFF, 0x8001, 0x7FFF)
    regs += [(f"HASH_K{i}", k) for i, k in enumerate(hash_k)]
    regs += level_registers(levels)
    image = scene_image(blob_field(rng), effective_levels(levels), hash_k, rng)
    return image, regs


# A ball of constant sigma, so every ray that enters it composites the same
# transmittance sequence. At DT 0x2000 a sigma of ln 2 / DT halves T at each
# sample, and T after sample k is 2^-(k+1).
TERM_DT = 0x2000
HALVING_SIGMA = np.log(2.0) * (1 << 19) / TERM_DT


def constant_ball(rng, sigma=HALVING_SIGMA, control=None):
    levels = reset_levels()
    if control is not None:
        levels[15] = 4 | DENSE
    regs = base_registers()
    regs += camera_registers(2, 2, FRONT_EYE, CENTER, 0.3)
    regs += [("DT", TERM_DT), ("DEPTH_SCALE", 0x1000)]
    regs += bg_registers(0x0CCD, 0x0CCD, 0x1999)
    regs += level_registers(levels)
    ball = Field([(CENTER, 0.3, 0.6, -0.4), ((0.45, 0.55, 0.5), 0.12, -0.7, 0.9)])
    image = scene_image(ball, effective_levels(levels), HASH_RESET, rng, control=control,
                        sigma=sigma)
    return image, regs


def case_term_first(rng):
    # segments of four, T falls below the threshold at sample 4
    image, regs = constant_ball(rng)
    return image, regs + [("SEG_TABLE0", 0x44444444), ("SEG_TABLE1", 0x44444444),
                          ("CONTACT", 0), ("T_THRESH", 0x060000)]


def case_term_middle(rng):
    image, regs = constant_ball(rng)
    return image, regs + [("SEG_TABLE0", 0x88888888), ("SEG_TABLE1", 0x88888888),
                          ("CONTACT", 0), ("T_THRESH", 0x060000)]


def case_term_last(rng):
    # the first segment closes four samples after its contact sample, T falls below
    # the threshold at sample 3
    image, regs = constant_ball(rng)
    return image, regs + [("SEG_TABLE0", 0x88888888), ("SEG_TABLE1", 0x88888888),
                          ("CONTACT", 4), ("T_THRESH", 0x0C0000)]


def infinite_control(vertices):
    return np.full(len(vertices), 2000.0), np.zeros(len(vertices))


def nan_control(vertices):
    # vertices 0 and 1 spoil every cell below x = 0.5
    x = vertices[:, 0]
    return np.where(x <= 1, np.nan, 0.0), np.zeros(len(vertices))


def case_term_inf(rng):
    return constant_ball(rng, control=infinite_control)


def case_term_nan(rng):
    return constant_ball(rng, control=nan_control)


# foveation

def fov_registers(gaze, radii, enable=1):
    gx, gy = gaze
    r1, r2 = radii
    return [("FOV_CTRL", enable), ("FOV_GAZE", (gx & 0xFFFF) | ((gy & 0xFFFF) << 16)),
            ("FOV_RADII", r1 | (r2 << 16))]


def foveated(case, gaze, radii, enable=1):
    def build_case(rng):
        image, regs = case(rng)
        return image, regs + fov_registers(gaze, radii, enable)
    return build_case


# the content scene on 8 x 8 tiles at four times the sample spacing
def case_fov_small(rng):
    image, regs = case_content(rng, 8, 8)
    return image, regs + [("DT", 0x10000)]


# 17 x 13 tiles, so the last region column and row hold one tile each
def case_fov_odd_scene(rng):
    image, regs = case_content(rng, 17, 13)
    return image, regs + [("DT", 0x10000)]


def case_empty_720(rng):
    regs = content_registers(80, 45) + bg_registers(0x2000, 0x4000, 0x6000)
    return scene_image(None, None, None, rng, empty=True), regs


# gaze and radii (R1, R2) in pixels of the foveated cases
FOVEATION = {
    "fov_content": (case_content, (96, 96), (40, 100)),
    "fov_content_r1all": (case_content, (128, 128), (400, 600)),
    # ENABLE clear, gaze and radii that would make every region rate 4
    "fov_small_off": (case_fov_small, (-3000, 5000), (0, 0)),
    "fov_corner": (case_fov_small, (127, 127), (40, 70)),
    "fov_far": (case_fov_small, (-32768, -32768), (1000, 46340)),
    "fov_zero": (case_fov_small, (70, 30), (0, 0)),
    "fov_r2_below": (case_fov_small, (20, 20), (50, 20)),
    # nearest points at exactly R1 and R2 and one unit of d2 beyond each
    "fov_exact": (case_fov_small, (-20, 64), (20, 84)),
    # fov_corner with another gaze, and with other radii, for the late gaze writes
    "fov_gaze_b": (case_fov_small, (100, 20), (40, 70)),
    "fov_radii_b": (case_fov_small, (127, 127), (20, 100)),
    "fov_odd": (case_fov_odd_scene, (230, 170), (10, 70)),
    "fov_empty_720": (case_empty_720, (700, 400), (150, 400)),
}


CASES = {
    "content": case_content,
    "content_b": case_content,
    "small": case_small,
    "empty": case_empty,
    "onebrick": case_onebrick,
    "miss": case_miss,
    "specials": case_specials,
    "segments": case_segments,
    "sparse": case_sparse,
    "term_first": case_term_first,
    "term_middle": case_term_middle,
    "term_last": case_term_last,
    "term_inf": case_term_inf,
    "term_nan": case_term_nan,
}
for _name, (_case, _gaze, _radii) in FOVEATION.items():
    CASES[_name] = foveated(_case, _gaze, _radii, 0 if _name.endswith("_off") else 1)


# cases that take their own seed: the content scene drawn a second time
CASE_SEEDS = {"content_b": 61027}


def case_seed(name, seed=SEED):
    return CASE_SEEDS.get(name, seed)


def build(name, seed=SEED):
    """scene image bytes and the register writes (offset, value) of a case"""
    rng = np.random.default_rng(case_seed(name, seed))
    image, regs = CASES[name](rng)
    writes = []
    for reg, value in regs:
        offset = OFFSETS[reg]
        writes = [w for w in writes if w[0] != offset]
        writes.append((offset, value))
    return image, writes

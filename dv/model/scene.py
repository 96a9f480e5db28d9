import numpy as np

import fp16
from ftb_model import (FEAT_OFFSET, LEVEL_FP16_MASK, LEVEL_INT8, LEVEL_RESET, LEVEL_SCALE_SHIFT,
                       OFFSETS, SCENE_BYTES)

SEED = 20240

SCENE_BASE = 0x01_0020_0000
RGBA_BASE = 0x01_8000_0000
DEPTH_BASE = 0x01_C000_0000

HASH_RESET = (0x00000001, 0x9E3779B1, 0x30025795)
DENSE = 1 << 16
INT8 = LEVEL_INT8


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
    return grid_bytes(fine)


def grid_bytes(fine):
    """coarse and fine grid bytes of fine cells indexed [x, y, z]"""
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


def entry_of(vertices, res, dense, hash_k, mask=0x7FF):
    """bank and index of (N, 3) vertices, with the 12-bit hash for mask 0xFFF"""
    x = vertices.astype(np.int64)
    bank = (x[:, 0] & 1) + 2 * (x[:, 1] & 1) + 4 * (x[:, 2] & 1)
    h = x >> 1
    if dense:
        half = (res + 2) >> 1
        index = h[:, 0] + half * (h[:, 1] + half * h[:, 2])
    else:
        k = [value & mask for value in hash_k]
        index = ((h[:, 0] * k[0]) ^ (h[:, 1] * k[1]) ^ (h[:, 2] * k[2])) & mask
    return bank, index


def feature_tables(field, levels, hash_k, rng, control=None, opacity=1.0, sigma=None, wide=(),
                   shape=None):
    """(16, 4096, 8) feature 0 and feature 1 values in float64

    opacity scales the level 0 density; a given sigma replaces every density
    feature by a constant that the MLP turns into that sigma. The levels in
    wide take 4,096 entries a bank by the 12-bit hash. Every other level is
    built for 2,048 entries, which entries 2048 and up repeat. shape, when
    given, maps a level, its vertices and values to the values to store.
    """
    feat0 = np.zeros((16, 4096, 8))
    feat1 = np.zeros((16, 4096, 8))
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
        if shape is not None:
            values = shape(level, vertices, values)
        entries = 4096 if level in wide and not dense else 2048
        bank, index = entry_of(vertices, res, dense, hash_k, entries - 1)
        slot = index * 8 + bank
        hits = np.bincount(slot, minlength=entries * 8)
        for table, value in ((feat0, values[0]), (feat1, values[1])):
            total = np.bincount(slot, weights=value, minlength=entries * 8)
            average = (total / np.maximum(hits, 1)).reshape(entries, 8)
            table[level] = average if entries == 4096 else np.concatenate([average, average])
    return feat0, feat1


# INT8 levels

def level_word(res, dense=False, scale=None):
    """a LEVEL word, INT8 with the 15-bit scale pattern when scale is given"""
    word = res | (DENSE if dense else 0)
    if scale is not None:
        word |= INT8 | (scale << LEVEL_SCALE_SHIFT)
    return word


def choose_scale(values, top=127):
    """the smallest SCALE that maps the largest magnitude to at most top, exponent 1 to 30"""
    largest = float(np.max(np.abs(np.nan_to_num(values)), initial=0.0))
    if largest == 0.0:
        return 0x3C00
    pattern = fp16.from_float(largest * 256.0 / top)
    if fp16.to_float(pattern) * top / 256.0 < largest:
        pattern += 1
    return min(max(pattern, 0x0400), 0x7BFF)


def quantize(values, scale):
    """q = round(value / (S 2^-8)), saturated to -128..127"""
    step = fp16.to_float(scale) * 2.0 ** -8
    return np.clip(np.rint(np.nan_to_num(values) / step), -128, 127).astype(np.int64)


def int8_words(q0, q1, dense):
    """(4096, 8) entries to (2048, 8) words, entry i + 2048 in the high half of word i

    A dense level reads the low halves only, so its high halves hold the
    negated entries, which a wrong half select would then show.
    """
    entry = (q0 & 0xFF) | ((q1 & 0xFF) << 8)
    low = entry[:2048]
    if dense:
        negated0 = np.clip(-q0[:2048], -128, 127) & 0xFF
        negated1 = np.clip(-q1[:2048], -128, 127) & 0xFF
        return low | ((negated0 | (negated1 << 8)) << 16)
    return low | (entry[2048:] << 16)


def scene_image(field, levels, hash_k, rng, control=None, empty=False, occupied=None,
                scales=None, top=127, shape=None, cells=None, **features):
    """occupied, when given, is the field whose support is marked in the grids

    cells, when given, are the occupied fine cells themselves, indexed [x, y, z].

    scales, when given, lists per level None for FP16, a 15-bit SCALE
    pattern, or "auto" for the scale that maps the level's largest
    magnitude to top; it returns the chosen scales beside the image then.
    """
    image = bytearray(SCENE_BYTES)
    if empty:
        return bytes(image)
    coarse, fine = grid_bytes(cells) if cells is not None else occupancy(occupied or field)
    image[0:len(coarse)] = coarse
    image[0x1000:0x1000 + len(fine)] = fine
    wide = [] if scales is None else [level for level, scale in enumerate(scales)
                                      if scale is not None]
    feat0, feat1 = feature_tables(field, levels, hash_k, rng, control, wide=wide, shape=shape,
                                  **features)
    words = fp16.vfrom_float(feat0[:, :2048]) | (fp16.vfrom_float(feat1[:, :2048]) << 16)
    if scales is None:
        image[FEAT_OFFSET:] = words.astype("<u4").tobytes()
        return bytes(image)
    chosen = list(scales)
    for level in wide:
        if chosen[level] == "auto":
            chosen[level] = choose_scale(np.concatenate([feat0[level], feat1[level]]), top)
        q0 = quantize(feat0[level], chosen[level])
        q1 = quantize(feat1[level], chosen[level])
        words[level] = int8_words(q0, q1, levels[level][1])
    image[FEAT_OFFSET:] = words.astype("<u4").tobytes()
    return bytes(image), chosen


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


# INT8 scenes

def int8_content(rng, width, height, scales=None, **options):
    """the content scene and view with INT8 levels, every level by default"""
    words = reset_levels()
    levels = effective_levels(words)
    if scales is None:
        scales = ["auto"] * 16
    image, chosen = scene_image(blob_field(rng), levels, HASH_RESET, rng,
                                opacity=CONTENT_OPACITY, scales=scales, **options)
    words = [level_word(word & 0xFFF, bool(word & DENSE), scale)
             for word, scale in zip(words, chosen)]
    regs = content_registers(width, height) + level_registers(words)
    return image, regs


def case_int8_content(rng):
    return int8_content(rng, 16, 16)


def case_int8_small(rng):
    return int8_content(rng, 2, 2)


def case_int8_small_fp16(rng):
    # the registers of a ring below version 2, which reads no INT8 or SCALE bit
    image, regs = case_int8_small(rng)
    return image, [(name, value & LEVEL_FP16_MASK if name.startswith("LEVEL") else value)
                   for name, value in regs]


# even levels FP16, odd levels INT8, with an INT8 level dense at 23 and one hashed at 24
MIXED_RESOLUTIONS = [16, 23, 30, 24, 58, 80, 111, 153, 212, 294, 406, 561, 776, 1072, 1482, 2048]
MIXED_TOP = 160


def mixed_shape(level, vertices, values):
    # the color feature of the hashed INT8 levels stretched to span both ends
    if level % 2 and level > 1 and level < 15:
        return values[0], 3.0 * values[1]
    return values


def case_int8_mixed(rng):
    words = [level_word(res, level < 4) for level, res in enumerate(MIXED_RESOLUTIONS)]
    levels = effective_levels(words)
    scales = [None if level % 2 == 0 else "auto" for level in range(16)]
    # the largest magnitudes map beyond the INT8 range, so the extremes saturate at -128 and 127
    image, chosen = scene_image(blob_field(rng), levels, HASH_RESET, rng, opacity=CONTENT_OPACITY,
                                scales=scales, top=MIXED_TOP, shape=mixed_shape)
    words = [level_word(word & 0xFFF, bool(word & DENSE), scale)
             for word, scale in zip(words, chosen)]
    regs = content_registers(2, 2) + level_registers(words)
    return image, regs


# INT8 levels at the ends of the scale range: exponent field 1, where a scaled sum
# lies below 2^-14 unless its magnitude exceeds 128, and exponent field 30, where
# the entries are kept to a few steps so that the features stay finite and the
# MLP's control limit of 1024 is not reached
SMALLEST_SCALES = {2: 0x07FF, 3: 0x0400}
LARGEST_SCALES = {4: 0x7BFF, 5: 0x7800}


def scale_ends_shape(level, vertices, values):
    density, color = values
    scale = SMALLEST_SCALES.get(level, LARGEST_SCALES.get(level))
    if scale is None:
        return values
    step = fp16.to_float(scale) * 2.0 ** -8
    if level == 2:
        # feature 0 at -128 and feature 1 at 127 in every entry
        return np.full(len(vertices), -128.0 * step), np.full(len(vertices), 127.0 * step)
    if level in LARGEST_SCALES:
        return (np.clip(np.rint(4.0 * density), 0, 3) * step,
                np.clip(np.rint(4.0 * color), -2, 2) * step)
    return values


def case_int8_scale_ends(rng):
    words = reset_levels()
    scales = [None] * 16
    for level, scale in {**SMALLEST_SCALES, **LARGEST_SCALES}.items():
        scales[level] = scale
    levels = effective_levels(words)
    image, chosen = scene_image(blob_field(rng), levels, HASH_RESET, rng, opacity=CONTENT_OPACITY,
                                scales=scales, shape=scale_ends_shape)
    words = [level_word(word & 0xFFF, bool(word & DENSE), scale)
             for word, scale in zip(words, chosen)]
    return image, content_registers(2, 2) + level_registers(words)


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
    "int8_content": case_int8_content,
    "int8_mixed": case_int8_mixed,
    "int8_scale_ends": case_int8_scale_ends,
    "int8_small": case_int8_small,
    "int8_small_fp16": case_int8_small_fp16,
}
for _name, (_case, _gaze, _radii) in FOVEATION.items():
    CASES[_name] = foveated(_case, _gaze, _radii, 0 if _name.endswith("_off") else 1)


# proposal pass

CONTACT_RESET = 0x7
PROPOSAL_ON = 1 << 4


def contact_word(p, wmin, contact=CONTACT_RESET):
    return contact | PROPOSAL_ON | (p << 5) | (wmin << 16)


def own_contact(regs):
    """the CONTACT value a case writes, or its reset value"""
    values = [value for name, value in regs if name == "CONTACT"]
    return values[-1] & 0xF if values else CONTACT_RESET


def with_proposal(case, p, wmin, extra=()):
    def build_case(rng):
        image, regs = case(rng)
        return image, regs + list(extra) + [("CONTACT", contact_word(p, wmin, own_contact(regs)))]
    return build_case


def case_soft(rng):
    return soft_medium_image(rng), soft_medium_registers()


# thin sheets one fine cell thick across the view, at a grid spacing of 3/4 of a
# cell, so that each sheet holds one or two grid points of a ray and their place in
# an interval changes from sheet to sheet and across the image
SHEET_CELLS = tuple(10 + 7 * i for i in range(8))
SHEET_DT = 0x1800
SHEET_SIGMA = 9.0


def sheet_cells(layers=SHEET_CELLS):
    cells = np.zeros((64, 64, 64), dtype=bool)
    for z in layers:
        cells[:, :, z] = True
    # an occupied cell at the origin takes the box, and so grid point 0, to z = 0
    cells[0, 0, 0] = True
    return cells


def case_sheets(rng, layers=SHEET_CELLS):
    levels = effective_levels(reset_levels())
    field = Field([((0.3, 0.4, 0.5), 0.5, 0.7, -0.2), ((0.7, 0.6, 0.5), 0.5, -0.5, 0.6)])
    image = scene_image(field, levels, HASH_RESET, rng, sigma=SHEET_SIGMA,
                        cells=sheet_cells(layers))
    regs = base_registers()
    regs += camera_registers(2, 2, (0.5, 0.5, -0.05), (0.5, 0.5, 1.0), 0.2)
    regs += [("DT", SHEET_DT), ("DEPTH_SCALE", 0x1000)]
    regs += bg_registers(0x0CCD, 0x0CCD, 0x1999)
    return image, regs + level_registers(reset_levels())


def case_dt_saturated(rng):
    # S dt reaches 2^24 at P = 3, so the proposal delta saturates at 2^24 - 1; every ray
    # has grid point 0 only, which a sheet on the entry face of the box holds
    image, regs = case_sheets(rng, (0,) + SHEET_CELLS)
    return image, regs + [("DT", 0x200000)]


def proposal_control(value):
    """level 15 feature 1 at value below x = 0.5, where the proposal head gives +inf or NaN"""
    def control(vertices):
        x = vertices[:, 0]
        return np.zeros(len(vertices)), np.where(x <= 1, value, 0.0)
    return control


def case_proposal_inf(rng):
    return constant_ball(rng, control=proposal_control(700.0))


def case_proposal_nan(rng):
    return constant_ball(rng, control=proposal_control(-700.0))


def case_proposal_term(rng):
    # segments of eight: a ray terminates at its fourth main sample, inside its first
    # proposal segment, with occupied intervals left
    image, regs = constant_ball(rng)
    return image, regs + [("SEG_TABLE0", 0x88888888), ("SEG_TABLE1", 0x88888888),
                          ("CONTACT", 0), ("T_THRESH", 0x060000)]


# P, WMIN of the three settings whose figures are printed
PROPOSAL_SETTINGS = {"a": (1, 0x0400), "b": (2, 0x0100), "c": (3, 0x0040)}

for _p in range(4):
    CASES[f"proposal_content_w0_p{_p}"] = with_proposal(case_content, _p, 0)
    CASES[f"proposal_soft_w0_p{_p}"] = with_proposal(case_soft, _p, 0)
    CASES[f"proposal_sheets_p{_p}"] = with_proposal(case_sheets, _p, 0x0100)
for _key, (_p, _wmin) in PROPOSAL_SETTINGS.items():
    CASES[f"proposal_content_{_key}"] = with_proposal(case_content, _p, _wmin)
    CASES[f"proposal_soft_{_key}"] = with_proposal(case_soft, _p, _wmin)
CASES.update({
    "proposal_small_b": with_proposal(case_small, 2, 0x0100),
    "proposal_sheets_w0": with_proposal(case_sheets, 2, 0),
    # main segments of one sample, so that many end on the last occupied grid point of
    # an interval with grid points left to test, and the next one has n = 0
    "proposal_sheets_n0": with_proposal(case_sheets, 3, 0x0100,
                                        (("SEG_TABLE0", 0x11111111), ("SEG_TABLE1", 0x11111111))),
    "proposal_wmax_p0": with_proposal(case_small, 0, 0xFFFF),
    "proposal_wmax_p3": with_proposal(case_small, 3, 0xFFFF),
    "proposal_soft_wmax": with_proposal(case_soft, 0, 0xFFFF),
    "proposal_onebrick": with_proposal(case_onebrick, 2, 0x0100),
    "proposal_dt_sat": with_proposal(case_dt_saturated, 3, 0x0100),
    "proposal_dt_sat_wmax": with_proposal(case_dt_saturated, 3, 0xFFFF),
    "proposal_inf": with_proposal(case_proposal_inf, 2, 0x0100),
    "proposal_nan": with_proposal(case_proposal_nan, 2, 0x0100),
    "proposal_term": with_proposal(case_proposal_term, 1, 0x0100),
    "proposal_stop": with_proposal(constant_ball, 0, 0x2000,
                               (("SEG_TABLE0", 0x88888888), ("SEG_TABLE1", 0x88888888),
                                ("T_THRESH", 0))),
})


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


# hints from the previous frame

HINT_BASES = (0x01_E000_0000, 0x01_E010_0000)
HINT_MARGIN_RESET = 0x008000


def hint_ctrl(read=True, write=True, dilate=1, refresh=0, phase=0):
    return int(read) | (int(write) << 1) | (dilate << 4) | (refresh << 8) | (phase << 16)


def hint_surfaces(k):
    """HINT_BASE and PREV_HINT_BASE registers of frame k, the two surfaces alternating"""
    write, read = HINT_BASES[k % 2], HINT_BASES[(k + 1) % 2]
    return [("HINT_BASE_LO", write & 0xFFFFFFFF), ("HINT_BASE_HI", write >> 32),
            ("PREV_HINT_BASE_LO", read & 0xFFFFFFFF), ("PREV_HINT_BASE_HI", read >> 32)]


class Sequence:
    """frames of one view: the scene, the registers of every frame and a preloaded surface

    frames[0] holds every register write before the scene load, frames[k]
    the registers that frame k sets on top of those of frame k - 1.
    """

    def __init__(self, image, frames, preload=None):
        self.image = image
        self.frames = frames
        self.preload = preload


def sequence(first, count, read_first=False, each=None, **ctrl):
    """frames 0 to count - 1 with reading on after frame 0 and writing on throughout

    each, when given, maps a frame number to further registers of that frame.
    """
    frames = []
    for k in range(count):
        regs = list(first) if k == 0 else []
        fields = dict(ctrl)
        if callable(fields.get("phase")):
            fields["phase"] = fields["phase"](k)
        regs += [("HINT_CTRL", hint_ctrl(read=k > 0 or read_first, **fields))]
        regs += hint_surfaces(k)
        if each is not None:
            regs += each(k)
        frames.append(regs)
    return frames


# a soft medium in front of an opaque wall, seen along +z; at DT 0x400 a grid point
# is 1/512 of the box, so the medium rises from grid point 64, holds x = 0.5 a sample
# from 96 to 192 and the wall starts at grid point 288 on the axis ray; MARGIN is 16
# grid points
SOFT_DT = 0x400
SOFT_SIGMA = 0.5 * (1 << 19) / SOFT_DT / np.log2(np.e)
WALL_SIGMA = 60000.0


def soft_medium_shape(level, vertices, values):
    z = vertices[:, 2] / float(level_resolution(level))
    if level == 0:
        index = vertices[:, 2]
        sigma = np.where((index >= 3) & (index <= 6), SOFT_SIGMA,
                         np.where(index >= 9, WALL_SIGMA, 0.0))
        return (sigma + 2.0) / 16.0, np.where(z < 0.5, 0.6, -0.6)
    return np.zeros(len(vertices)), np.where(z < 0.5, -0.3, 0.5) if level == 1 else values[1]


def level_resolution(level):
    return LEVEL_RESET[level]


def soft_medium_cells():
    cells = np.zeros((64, 64, 64), dtype=bool)
    cells[:, :, 8:28] = True
    cells[:, :, 36:44] = True
    # one empty cell at the origin takes the box, and so grid point 0, to z = 0
    cells[0, 0, 0] = True
    return cells


def soft_medium_registers(width=2, height=2):
    regs = base_registers()
    regs += camera_registers(width, height, (0.5, 0.5, -0.05), (0.5, 0.5, 1.0), 0.2)
    regs += [("DT", SOFT_DT), ("DEPTH_SCALE", 0x1000), ("MARGIN", 16 * SOFT_DT)]
    regs += bg_registers(0x0CCD, 0x0CCD, 0x1999)
    return regs + level_registers(reset_levels())


def soft_medium_image(rng):
    levels = effective_levels(reset_levels())
    return scene_image(Field([]), levels, HASH_RESET, rng, sigma=0.0, shape=soft_medium_shape,
                       cells=soft_medium_cells())


# a pole one fine cell (1/64) across in front of a wall, about 2 pixels wide in a
# 64 x 64 image and centered on pixel column 32, between the centers of the rate-4
# rays at columns 30 and 34
POLE_X = 32.5 / 64
POLE_Z = 20.5 / 64
POLE_HALF_ANGLE = 0.25
POLE_EYE_Z = POLE_Z - 1.0 / (4.0 * np.tan(POLE_HALF_ANGLE))


def pole_cells():
    cells = np.zeros((64, 64, 64), dtype=bool)
    cells[32, :, 20] = True
    cells[:, :, 40:42] = True
    return cells


def pole_image(rng):
    levels = effective_levels(reset_levels())
    field = Field([((POLE_X, 0.5, POLE_Z), 0.2, 0.8, -0.5), ((0.5, 0.5, 0.64), 0.6, -0.6, 0.7)])
    return scene_image(field, levels, HASH_RESET, rng, sigma=2000.0, cells=pole_cells())


def pole_registers():
    regs = base_registers()
    regs += camera_registers(4, 4, (POLE_X, 0.5, POLE_Z - 1.0 / (4.0 * np.tan(POLE_HALF_ANGLE))),
                             (POLE_X, 0.5, 1.0), POLE_HALF_ANGLE)
    regs += [("DT", 0x800), ("DEPTH_SCALE", 0x1000)]
    regs += bg_registers(0x0CCD, 0x0CCD, 0x1999)
    return regs + level_registers(reset_levels())


# the content scene framed closely, so that most blocks and their windows hold a front
HINT_HALF_ANGLE = 0.15


def hint_content(rng, width=2, height=2, dt=0x1000):
    image, regs = case_content(rng, width, height)
    regs = regs + camera_registers(width, height, FRONT_EYE, CENTER, HINT_HALF_ANGLE)
    return image, regs + [("DT", dt)]


# pose sequences: the eye turns about the scene's vertical axis through its center
TURN_RATES = {"turn10": 10.0, "turn30": 30.0, "turn100": 100.0}
FRAME_RATE = 30.0
TURN_FRAMES = 6
TURN_DT = 0x1000


def orbit_eye(degrees):
    angle = np.radians(degrees)
    x, y, z = (np.array(FRONT_EYE) - np.array(CENTER))
    turned = (x * np.cos(angle) + z * np.sin(angle), y, -x * np.sin(angle) + z * np.cos(angle))
    return tuple(np.array(CENTER) + np.array(turned))


def orbit_pose(degrees):
    return [(f"POSE{i}", word) for i, word in enumerate(look_at(orbit_eye(degrees), CENTER))]


def turn_sequence(rate, width=4, height=4, **ctrl):
    def build_sequence(rng):
        image, regs = hint_content(rng, width, height, TURN_DT)
        step = rate / FRAME_RATE
        return Sequence(image, sequence(regs, TURN_FRAMES,
                                        each=lambda k: orbit_pose(k * step), **ctrl))
    return build_sequence


def static_sequence(count=10, width=2, height=2, floor=0, **ctrl):
    def build_sequence(rng):
        image, regs = hint_content(rng, width, height)
        return Sequence(image, sequence(regs + [("ALPHA_FLOOR", floor)], count,
                                        **ctrl))
    return build_sequence


def seq_soft(rng):
    return Sequence(soft_medium_image(rng), sequence(soft_medium_registers(), 10))


def seq_soft_floor(rng):
    # ALPHA_FLOOR above the medium's x of 0x8000 a sample makes the medium transparent, so the
    # fronts lie on the wall and the hinted rays skip the medium's samples
    regs = soft_medium_registers() + [("ALPHA_FLOOR", 0x9000)]
    return Sequence(soft_medium_image(rng), sequence(regs, 4))


def gaze_near():
    return fov_registers((32, 32), (40, 100))


def gaze_far():
    return fov_registers((-3000, -3000), (0, 0))


def seq_pole_gaze(rng):
    # rate 1, rate 4 reading rate-1 hints, rate 1 reading rate-4 hints (all refused),
    # rate 1 reading rate-1 hints
    gazes = [gaze_near(), gaze_far(), gaze_near(), gaze_near()]
    return Sequence(pole_image(rng), sequence(pole_registers(), 4, each=lambda k: gazes[k]))


def seq_pole_static(rng):
    return Sequence(pole_image(rng), sequence(pole_registers(), 3))


def fov_switch(first_fov):
    def build_sequence(rng):
        image, regs = hint_content(rng, 8, 8, 0x2000)
        on, off = fov_registers((40, 40), (30, 70)), fov_registers((40, 40), (30, 70), 0)
        states = [on, off] if first_fov else [off, on]
        return Sequence(image, sequence(regs, 2, each=lambda k: states[k]))
    return build_sequence


def seq_empty(rng):
    image, regs = case_empty(rng)
    regs = regs + [("IMG_TILES", 0x0202)]
    return Sequence(image, sequence(regs, 2))


def seq_empty_full(rng):
    image, regs = case_empty(rng)
    return Sequence(image, sequence(regs, 2))


def seq_miss(rng):
    image, regs = case_miss(rng)
    return Sequence(image, sequence(regs, 2))


def seq_margin_max(rng):
    image, regs = hint_content(rng)
    return Sequence(image, sequence(regs, 2,
                                    each=lambda k: [("MARGIN", 0xFFFFFF if k else
                                                     HINT_MARGIN_RESET)]))


def content_pair(width, height, **ctrl):
    def build_sequence(rng):
        image, regs = hint_content(rng, width, height)
        return Sequence(image, sequence(regs, 2, **ctrl))
    return build_sequence


def border_sequence(dilate):
    def build_sequence(rng):
        # the view turns by 3 degrees, so rays at the image border read moved fronts
        image, regs = hint_content(rng)
        return Sequence(image, sequence(regs, 2, dilate=dilate,
                                        each=lambda k: orbit_pose(3.0 * k)))
    return build_sequence


def far_hints(width, height):
    """a surface of rate-1 blocks whose hint is the largest, 0x3FFF"""
    word = (0x3FFF << 2).to_bytes(2, "little")
    return word * (16 * width * height)


def seq_past_far(rng):
    # every ray reads the largest hint, so with MARGIN 0 its start falls past t_far
    image, regs = hint_content(rng)
    frames = sequence(regs + [("MARGIN", 0)], 1, read_first=True)
    return Sequence(image, frames, preload=far_hints(2, 2))


# a cube of dense matter filling a 1x1 tile in a box of 2x2x2 coarse cells, so that at
# DT 0 a ray has at most about 113,000 grid points and terminates within about 80 samples
CUBE_CENTER = (0.34375, 0.34375, 0.34375)


def cube_sequence(dt):
    def build_sequence(rng):
        cells = np.zeros((64, 64, 64), dtype=bool)
        cells[20:24, 20:24, 20:24] = True
        # a lone cell off the rays' path widens the box toward the eye, so the rays
        # cross empty grid points before the cube
        cells[16, 27, 27] = True
        levels = reset_levels()
        field = Field([(CUBE_CENTER, 0.2, 0.7, -0.4)])
        image = scene_image(field, effective_levels(levels), HASH_RESET, rng, sigma=60000.0,
                            cells=cells)
        eye = np.array(CUBE_CENTER) + 0.2 * np.array([-0.6, 0.64, 0.48])
        regs = base_registers() + camera_registers(1, 1, tuple(eye), CUBE_CENTER, 0.08)
        regs += [("DT", dt), ("MARGIN", 0), ("DEPTH_SCALE", 0x2000)]
        regs += bg_registers(0x1000, 0x1000, 0x1000) + level_registers(levels)
        return Sequence(image, sequence(regs, 2))
    return build_sequence


def seq_first_sample(rng):
    # opaque samples and MARGIN 0: a hinted ray starts on or just before its front and
    # terminates on the first sample it takes
    image, regs = case_term_inf(rng)
    return Sequence(image, sequence(regs + [("MARGIN", 0), ("DT", 0x400)], 2))


def seq_content(rng):
    # the content case, whose seed it shares, rendered again from the hints of its first frame
    image, regs = case_content(rng)
    return Sequence(image, sequence(regs, 2))


def proposal_sequence(p, wmin, count=10):
    def build_sequence(rng):
        regs = soft_medium_registers() + [("CONTACT", contact_word(p, wmin))]
        return Sequence(soft_medium_image(rng), sequence(regs, count))
    return build_sequence


def seq_after_termination(rng):
    # rays of every slot terminate in frame 0, and frame 1 renders with proposals on
    image, regs = case_term_first(rng)
    off = [("HINT_CTRL", hint_ctrl(read=False, write=False))]
    frames = [regs + off + hint_surfaces(0),
              [("CONTACT", contact_word(1, 0x0100, 0))] + off + hint_surfaces(1)]
    return Sequence(image, frames)


SEQUENCES = {
    "proposal_hint_soft": proposal_sequence(2, 0x0100),
    "proposal_hint_soft_w0": proposal_sequence(2, 0),
    "proposal_after_term": seq_after_termination,
    "hint_content": seq_content,
    "hint_static": static_sequence(),
    "hint_static_floor": static_sequence(floor=0x1000),
    "hint_static_d0": static_sequence(count=3, dilate=0),
    "hint_static_refresh": static_sequence(count=4, refresh=2, phase=lambda k: k),
    "hint_soft": seq_soft,
    "hint_soft_floor": seq_soft_floor,
    "hint_pole_gaze": seq_pole_gaze,
    "hint_pole_static": seq_pole_static,
    "hint_fov_to_full": fov_switch(True),
    "hint_full_to_fov": fov_switch(False),
    "hint_empty": seq_empty,
    "hint_empty_full": seq_empty_full,
    "hint_miss": seq_miss,
    "hint_margin_max": seq_margin_max,
    "hint_edge_1x1": content_pair(1, 1),
    "hint_edge_wide": content_pair(4, 1),
    "hint_edge_tall": content_pair(1, 4),
    "hint_border_d0": border_sequence(0),
    "hint_border_d4": border_sequence(4),
    "hint_past_far": seq_past_far,
    "hint_dt0": cube_sequence(0),
    "hint_dt_max": cube_sequence(0xFFFFFF),
    "hint_first_sample": seq_first_sample,
}
for _name, _rate in TURN_RATES.items():
    SEQUENCES[f"hint_{_name}"] = turn_sequence(_rate)
    SEQUENCES[f"hint_{_name}_d4"] = turn_sequence(_rate, dilate=4)
    SEQUENCES[f"hint_{_name}_refresh"] = turn_sequence(_rate, refresh=2, phase=lambda k: k)


def register_writes(regs):
    """(offset, value) of named registers, the last write of each kept"""
    writes = []
    for reg, value in regs:
        offset = OFFSETS[reg]
        writes = [w for w in writes if w[0] != offset]
        writes.append((offset, value))
    return writes


def build_sequence(name, seed=SEED):
    """the Sequence of a hint case, with its frames as (offset, value) writes"""
    rng = np.random.default_rng(case_seed(name, seed))
    found = SEQUENCES[name](rng)
    found.frames = [register_writes(regs) for regs in found.frames]
    return found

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
                scales=None, top=127, shape=None, **features):
    """occupied, when given, is the field whose support is marked in the grids

    scales, when given, lists per level None for FP16, a 15-bit SCALE
    pattern, or "auto" for the scale that maps the level's largest
    magnitude to top; it returns the chosen scales beside the image then.
    """
    image = bytearray(SCENE_BYTES)
    if empty:
        return bytes(image)
    coarse, fine = occupancy(occupied or field)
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

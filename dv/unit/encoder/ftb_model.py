"""Exact integer model of the FP16 arithmetic and the hash-grid encoding."""

import functools

QUIET_NAN = 0x7E00
POS_INF = 0x7C00
NUM_LEVELS = 16
NUM_BANKS = 8
BANK_ENTRIES = 2048


def _fields(h):
    return (h >> 15) & 1, (h >> 10) & 0x1F, h & 0x3FF


def is_nan(h):
    _, e, m = _fields(h)
    return e == 31 and m != 0


def is_inf(h):
    _, e, m = _fields(h)
    return e == 31 and m == 0


def is_zero(h):
    # a zero exponent field reads as zero, subnormals included
    return _fields(h)[1] == 0


def _significand(h):
    """Value of a normal number as (integer, power of two)."""
    _, e, m = _fields(h)
    return 1024 + m, e - 25


def round_value(sign, num, exp2):
    """Round sign * num * 2^exp2 (num > 0) to FP16 with flush and overflow."""
    assert num > 0
    width = num.bit_length()
    if width > 11:
        drop = width - 11
        kept = num >> drop
        rest = num - (kept << drop)
        half = 1 << (drop - 1)
        if rest > half or (rest == half and kept & 1):
            kept += 1
        if kept == 2048:
            kept = 1024
            drop += 1
        exp2 += drop
    else:
        kept = num << (11 - width)
        exp2 -= 11 - width
    # kept * 2^exp2 with kept in [2^10, 2^11)
    biased = exp2 + 10 + 15
    if biased < 1:
        return sign << 15
    if biased >= 31:
        return (sign << 15) | POS_INF
    return (sign << 15) | (biased << 10) | (kept - 1024)


@functools.lru_cache(maxsize=1 << 20)
def fp16_mul(a, b):
    sa, sb = a >> 15, b >> 15
    sign = sa ^ sb
    if is_nan(a) or is_nan(b):
        return QUIET_NAN
    if (is_inf(a) and is_zero(b)) or (is_zero(a) and is_inf(b)):
        return QUIET_NAN
    if is_inf(a) or is_inf(b):
        return (sign << 15) | POS_INF
    if is_zero(a) or is_zero(b):
        return sign << 15
    ma, ea = _significand(a)
    mb, eb = _significand(b)
    return round_value(sign, ma * mb, ea + eb)


@functools.lru_cache(maxsize=1 << 20)
def fp16_add(a, b):
    sa, sb = a >> 15, b >> 15
    if is_nan(a) or is_nan(b):
        return QUIET_NAN
    if is_inf(a) and is_inf(b):
        return a if sa == sb else QUIET_NAN
    if is_inf(a):
        return a
    if is_inf(b):
        return b
    if is_zero(a) and is_zero(b):
        return (sa & sb) << 15
    # exact sum in units of 2^-24
    total = 0
    for h in (a, b):
        if is_zero(h):
            continue
        m, e = _significand(h)
        value = m << (e + 24)
        total += -value if h >> 15 else value
    if total == 0:
        return 0
    sign = 1 if total < 0 else 0
    return round_value(sign, abs(total), -24)


def int8_to_fp16(byte):
    """The two's complement byte as FP16; every value up to 128 in magnitude is exact."""
    value = byte & 0xFF
    if value == 0:
        return 0
    sign = value >> 7
    magnitude = 256 - value if sign else value
    width = magnitude.bit_length()
    # magnitude * 2^0 with the leading one at bit 10
    return (sign << 15) | ((width - 1 + 15) << 10) | ((magnitude << (11 - width)) & 0x3FF)


def fp16_mulscale(a, scale):
    """a times the positive FP16 scale (bits 14:0) times 2^-8, one rounding."""
    _, e, _ = _fields(scale)
    assert 1 <= e <= 30, "scale exponent field %d" % e
    if is_nan(a):
        return QUIET_NAN
    sign = a >> 15
    if is_inf(a):
        return (sign << 15) | POS_INF
    if is_zero(a):
        return sign << 15
    ma, ea = _significand(a)
    ms, es = _significand(scale)
    return round_value(sign, ma * ms, ea + es - 8)


def fp16_from_fixed(x, frac):
    if x == 0:
        return 0
    return round_value(0, x, -frac)


def fp16_to_float(h):
    s, e, m = _fields(h)
    sign = -1.0 if s else 1.0
    if e == 31:
        return float("nan") if m else sign * float("inf")
    if e == 0:
        return sign * 0.0
    return sign * (1024 + m) * 2.0 ** (e - 25)


def level_scale(res):
    return res if res != 0 else 1


def level_fields(level_cfg):
    """(res, dense, int8, scale) of a level given as (res, dense) or with int8 and scale."""
    if len(level_cfg) == 2:
        return level_cfg[0], level_cfg[1], 0, 0x3C00
    return tuple(level_cfg)


def corner_index(level_cfg, hash_k, h):
    res, dense, int8, _ = level_fields(level_cfg)
    s = level_scale(res)
    if dense and s <= 23:
        size = (s + 2) >> 1
        return h[0] + size * (h[1] + size * h[2])
    mask = 0xFFF if int8 else 0x7FF
    k = [value & 0xFFF for value in hash_k]
    return ((h[0] * k[0]) ^ (h[1] * k[1]) ^ (h[2] * k[2])) & mask


def corner_features(level_cfg, table, bank, index):
    """(f0, f1) FP16 of one corner; table[bank][word] is the FP16 pair (bits 15:0, 31:16)."""
    _, _, int8, _ = level_fields(level_cfg)
    low, high = table[bank][index % BANK_ENTRIES]
    if not int8:
        return low, high
    half = high if index >= BANK_ENTRIES else low
    return int8_to_fp16(half & 0xFF), int8_to_fp16(half >> 8)


def encode_level(pos, level_cfg, hash_k, table):
    """Two features of one level. table[bank][word] is the word's (bits 15:0, bits 31:16)."""
    _, _, int8, scale = level_fields(level_cfg)
    s = level_scale(level_cfg[0])
    cell = []
    weights = []
    for axis in range(3):
        xs = pos[axis] * s
        cell.append(xs >> 24)
        frac = (xs >> 8) & 0xFFFF
        weights.append((fp16_from_fixed(65536 - frac, 16), fp16_from_fixed(frac, 16)))
    p0 = []
    p1 = []
    for corner in range(8):
        b = [(corner >> axis) & 1 for axis in range(3)]
        x = [cell[axis] + b[axis] for axis in range(3)]
        bank = (x[0] & 1) + 2 * (x[1] & 1) + 4 * (x[2] & 1)
        h = [v >> 1 for v in x]
        index = corner_index(level_cfg, hash_k, h)
        f0, f1 = corner_features(level_cfg, table, bank, index)
        w = fp16_mul(fp16_mul(weights[0][b[0]], weights[1][b[1]]), weights[2][b[2]])
        p0.append(fp16_mul(w, f0))
        p1.append(fp16_mul(w, f1))

    def tree(p):
        return fp16_add(fp16_add(fp16_add(p[0], p[1]), fp16_add(p[2], p[3])),
                        fp16_add(fp16_add(p[4], p[5]), fp16_add(p[6], p[7])))

    if int8:
        return fp16_mulscale(tree(p0), scale), fp16_mulscale(tree(p1), scale)
    return tree(p0), tree(p1)


def encode(pos, levels, hash_k, tables):
    """All 32 features of one sample; levels[l] is (res, dense) or (res, dense, int8, scale)."""
    features = []
    for level in range(NUM_LEVELS):
        features.extend(encode_level(pos, levels[level], hash_k, tables[level]))
    return features

import numpy as np

POS_INF = 0x7C00
NEG_INF = 0xFC00
NAN = 0x7E00


def bitlen(x):
    return x.bit_length()


def shift(x, s):
    return x << s if s >= 0 else x >> -s


def is_nan(h):
    return (h & 0x7C00) == 0x7C00 and (h & 0x3FF) != 0


def is_inf(h):
    return (h & 0x7FFF) == 0x7C00


def is_zero(h):
    return (h & 0x7C00) == 0


def sign_of(h):
    return (h >> 15) & 1


def significand(h):
    """(m, e) with value m * 2^e for a normal input"""
    return 1024 + (h & 0x3FF), ((h >> 10) & 0x1F) - 25


def round_exact(sign, n, e):
    """round sign * n * 2^e (n > 0) to FP16 with flush and overflow"""
    length = n.bit_length()
    if length > 11:
        drop = length - 11
        q = n >> drop
        rest = n & ((1 << drop) - 1)
        half = 1 << (drop - 1)
        if rest > half or (rest == half and q & 1):
            q += 1
        e += drop
        if q == 2048:
            q = 1024
            e += 1
    else:
        q = n << (11 - length)
        e -= 11 - length
    if e < -24:
        return sign << 15
    if e >= 6:
        return (sign << 15) | 0x7C00
    return (sign << 15) | ((e + 25) << 10) | (q - 1024)


def from_fixed(x, frac):
    """fp16(x, F) of an unsigned fixed-point value x * 2^-F"""
    if x == 0:
        return 0
    return round_exact(0, x, -frac)


def from_signed(x, frac):
    """signed variant, +0 for zero"""
    if x == 0:
        return 0
    return round_exact(1 if x < 0 else 0, abs(x), -frac)


def mul(a, b):
    if is_nan(a) or is_nan(b):
        return NAN
    sign = sign_of(a) ^ sign_of(b)
    if is_inf(a) or is_inf(b):
        if is_zero(a) or is_zero(b):
            return NAN
        return (sign << 15) | 0x7C00
    if is_zero(a) or is_zero(b):
        return sign << 15
    ma, ea = significand(a)
    mb, eb = significand(b)
    return round_exact(sign, ma * mb, ea + eb)


def add(a, b):
    if is_nan(a) or is_nan(b):
        return NAN
    if is_inf(a) and is_inf(b):
        return a if sign_of(a) == sign_of(b) else NAN
    if is_inf(a):
        return a & 0xFC00
    if is_inf(b):
        return b & 0xFC00
    za, zb = is_zero(a), is_zero(b)
    if za and zb:
        return 0x8000 if sign_of(a) and sign_of(b) else 0
    terms = []
    for h, z in ((a, za), (b, zb)):
        if not z:
            m, e = significand(h)
            terms.append((-m if sign_of(h) else m, e))
    low = min(e for _, e in terms)
    n = sum(m << (e - low) for m, e in terms)
    if n == 0:
        return 0
    return round_exact(1 if n < 0 else 0, abs(n), low)


def from_int8(byte):
    """int8(v): the two's complement byte as an exact FP16 pattern, 0 as +0"""
    value = byte - 256 if byte & 0x80 else byte
    if value == 0:
        return 0
    return round_exact(1 if value < 0 else 0, abs(value), 0)


def mulscale(a, scale):
    """a S 2^-8 rounded once, S the 15-bit pattern of a positive normal FP16"""
    exponent = (scale >> 10) & 0x1F
    if not 1 <= exponent <= 30:
        raise ValueError(f"scale {scale:#x} has exponent field {exponent}")
    if is_nan(a):
        return NAN
    sign = sign_of(a)
    if is_inf(a):
        return (sign << 15) | 0x7C00
    if is_zero(a):
        return sign << 15
    ma, ea = significand(a)
    ms, es = significand(scale)
    return round_exact(sign, ma * ms, ea + es - 8)


def to_float(h):
    """value of an FP16 pattern with subnormals flushed"""
    if is_nan(h):
        return float("nan")
    sign = -1.0 if sign_of(h) else 1.0
    if is_inf(h):
        return sign * float("inf")
    if is_zero(h):
        return sign * 0.0
    m, e = significand(h)
    return sign * float(m) * 2.0 ** e


# vector forms hold FP16 values in float64 arrays, where every product and
# sum of two FP16 values is exact, and round once

def _decode_table():
    table = np.array([to_float(h) for h in range(65536)], dtype=np.float64)
    return table


DECODE = _decode_table()


_MAGNITUDE = np.int64(0x7FFFFFFFFFFFFFFF)
_SIGN = ~_MAGNITUDE
_KEEP = np.int64(~((1 << 42) - 1))
_HALF = np.int64((1 << 41) - 1)
_SMALLEST = np.float64(2.0 ** -14).view(np.int64)
_LARGEST = np.float64(65536.0).view(np.int64)
_INF = np.float64(np.inf).view(np.int64)


def vround(x):
    # ties-to-even on the float64 pattern: add half minus one plus the kept
    # lsb, then clear the 42 dropped bits; a carry moves into the exponent
    bits = np.asarray(x, dtype=np.float64).view(np.int64)
    bits = (bits + (((bits >> 42) & 1) + _HALF)) & _KEEP
    magnitude = bits & _MAGNITUDE
    small = magnitude < _SMALLEST
    large = magnitude >= _LARGEST
    if small.any():
        bits = np.where(small, bits & _SIGN, bits)
    if large.any():
        bits = np.where(large & (magnitude <= _INF), (bits & _SIGN) | _INF, bits)
    return bits.view(np.float64)


def vmul(a, b):
    with np.errstate(invalid="ignore"):
        return vround(a * b)


def vadd(a, b):
    with np.errstate(invalid="ignore"):
        return vround(a + b)


def vmulscale(a, scale):
    """mulscale of float64 arrays holding FP16 values; a S is exact in float64"""
    with np.errstate(invalid="ignore"):
        return vround(np.asarray(a, dtype=np.float64) * DECODE[scale & 0x7FFF] * 2.0 ** -8)


def vbits(y):
    """FP16 patterns of float64 arrays holding FP16 values"""
    y = np.asarray(y, dtype=np.float64)
    sign = np.signbit(y).astype(np.int64) << 15
    magnitude = np.abs(y)
    finite = np.isfinite(magnitude) & (magnitude > 0)
    mantissa, exponent = np.frexp(np.where(finite, magnitude, 1.0))
    q = (mantissa * 2048.0).astype(np.int64)
    bits = ((exponent.astype(np.int64) + 14) << 10) | (q - 1024)
    bits = np.where(finite, bits, 0)
    bits = np.where(np.isinf(magnitude), 0x7C00, bits)
    bits = sign | bits
    return np.where(np.isnan(y), NAN, bits).astype(np.int64)


def vfrom_fixed(x, frac):
    """fp16(x, F) of integer arrays, as float64 values"""
    return vround(np.ldexp(np.asarray(x, dtype=np.float64), -frac))


def from_float(value):
    """nearest FP16 of a float64 (ties to even, flushed), as a pattern"""
    return int(vbits(vround(np.float64(value))))


def vfrom_float(values):
    return vbits(vround(np.asarray(values, dtype=np.float64)))


def vbitlen(n):
    """bit length of non-negative int64 arrays"""
    n = np.asarray(n, dtype=np.int64)
    length = np.frexp(n.astype(np.float64))[1].astype(np.int64)
    # the float conversion can round up to the next power of two
    over = (length > 0) & ((n >> np.maximum(length - 1, 0)) == 0)
    return length - over


def vshift(x, s):
    """x << s for s >= 0, else x >> -s, on int64 arrays"""
    x = np.asarray(x, dtype=np.int64)
    s = np.asarray(s, dtype=np.int64)
    left = x << np.clip(s, 0, 62)
    right = x >> np.clip(-s, 0, 63)
    return np.where(s >= 0, left, right)


def vfrom_signed(x, frac):
    """FP16 patterns of signed int64 arrays x * 2^-F, +0 for zero"""
    x = np.asarray(x, dtype=np.int64)
    sign = (x < 0).astype(np.int64) << 15
    n = np.abs(x)
    drop = vbitlen(n) - 11
    cut = np.maximum(drop, 0)
    q = n >> cut
    rest = n & ((np.int64(1) << cut) - 1)
    half = np.where(cut > 0, np.int64(1) << np.maximum(cut - 1, 0), 1 << 62)
    q = q + ((rest > half) | ((rest == half) & ((q & 1) == 1)))
    carry = q == 2048
    q = np.where(carry, 1024, q)
    q = np.where(drop < 0, n << np.maximum(-drop, 0), q)
    e = drop + carry - frac
    bits = ((e + 25) << 10) | (q - 1024)
    bits = np.where(e < -24, 0, bits)
    bits = np.where(e >= 6, 0x7C00, bits)
    return np.where(n == 0, 0, sign | bits)

#!/usr/bin/env python3
"""Writes the FP16 unit test vectors from the exact model, checked against two other models."""

import argparse
import os
import random
import sys

import numpy as np

import ftb_model as model

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import fp16  # noqa: E402

# from_fixed parameter sets instantiated by the testbench, (InWidth, Frac)
FIXED_SETS = ((17, 16), (24, 23), (8, 20), (20, 0))

SPECIALS = (
    0x0000, 0x8000, 0x0001, 0x8001, 0x03FF, 0x83FF, 0x0200,
    0x0400, 0x8400, 0x0401, 0x07FF, 0x3C00, 0xBC00, 0x3C01, 0xBBFF,
    0x3BFF, 0x4000, 0xC000, 0x3800, 0x1400, 0x1000, 0x7BFF, 0xFBFF,
    0x7BFE, 0x5BFF, 0x5C00, 0x7C00, 0xFC00, 0x7C01, 0xFC01, 0x7E00,
    0xFE00, 0x7FFF, 0x2000, 0x2400, 0x0800, 0x8800, 0x4C00, 0x6000,
)

NANS = (0x7C01, 0xFC01, 0x7E00, 0xFE00, 0x7DFF, 0x7FFF, 0xFFFF, 0x7C10)
INFS = (0x7C00, 0xFC00)
LARGEST = (0x7BFF, 0xFBFF, 0x7BFE, 0xFBFE)


def tie_mul(a, b):
    if model.is_zero(a) or model.is_zero(b) or (a >> 10) & 31 == 31 or (b >> 10) & 31 == 31:
        return False
    prod = (1024 + (a & 0x3FF)) * (1024 + (b & 0x3FF))
    drop = prod.bit_length() - 11
    return (prod & ((1 << drop) - 1)) == 1 << (drop - 1)


def tie_add(a, b):
    if model.is_zero(a) or model.is_zero(b) or (a >> 10) & 31 == 31 or (b >> 10) & 31 == 31:
        return False
    total = 0
    for h in (a, b):
        value = (1024 + (h & 0x3FF)) << (((h >> 10) & 31) - 1)
        total += -value if h >> 15 else value
    total = abs(total)
    drop = total.bit_length() - 11
    return drop > 0 and (total & ((1 << drop) - 1)) == 1 << (drop - 1)


def binary_pairs(rng, count):
    pairs = [(a, b) for a in SPECIALS for b in SPECIALS]

    # rounding ties of both operations
    ties_mul = []
    ties_add = []
    while len(ties_mul) < 2000 or len(ties_add) < 2000:
        a = rng.getrandbits(16)
        b = rng.getrandbits(16)
        if len(ties_mul) < 2000 and tie_mul(a, b):
            ties_mul.append((a, b))
        b = (b & 0x83FF) | ((max(1, ((a >> 10) & 31) - rng.randint(0, 12)) & 31) << 10)
        if len(ties_add) < 2000 and tie_add(a, b):
            ties_add.append((a, b))
    pairs += ties_mul + ties_add

    # products and sums near the flush and overflow limits
    for _ in range(4000):
        ea = rng.randint(1, 30)
        eb = 15 - ea + rng.choice((-1, 0, 1)) + rng.choice((0, 31 - 15))
        eb = min(max(eb, 1), 30)
        a = (rng.getrandbits(1) << 15) | (ea << 10) | rng.getrandbits(10)
        b = (rng.getrandbits(1) << 15) | (eb << 10) | rng.getrandbits(10)
        pairs.append((a, b))
    for _ in range(4000):
        e = rng.choice((1, 2, 3, 29, 30))
        a = (rng.getrandbits(1) << 15) | (e << 10) | rng.getrandbits(10)
        b = (rng.getrandbits(1) << 15) | (e << 10) | rng.getrandbits(10)
        pairs.append((a, b))
    for _ in range(4000):
        a = rng.choice((0x7BFF, 0xFBFF, 0x7BFE, 0x0400, 0x8400, 0x0401))
        b = (a & 0x8000) | (rng.randint(1, 20) << 10) | rng.getrandbits(10)
        if rng.getrandbits(1):
            b ^= 0x8000
        pairs.append((a, b))

    # cancellation: close exponents and opposite signs
    for _ in range(count // 4):
        a = rng.getrandbits(16) & 0x7FFF
        e = max(1, min(30, ((a >> 10) & 31) + rng.randint(-2, 2)))
        b = 0x8000 | (e << 10) | rng.getrandbits(10)
        if rng.getrandbits(1):
            a, b = b ^ 0x8000, a ^ 0x8000
        pairs.append((a, b))

    # NaN, infinite, subnormal and largest operands against any other operand
    for group in (NANS, INFS, LARGEST):
        for _ in range(1500):
            a = rng.choice(group)
            b = rng.getrandbits(16)
            pairs.append((a, b) if rng.getrandbits(1) else (b, a))
    for _ in range(3000):
        a = (rng.getrandbits(1) << 15) | rng.randint(1, 0x3FF)
        b = rng.getrandbits(16)
        pairs.append((a, b) if rng.getrandbits(1) else (b, a))

    # products just below 2^-14, the upper part rounding up to it, and sums below it
    for _ in range(3000):
        a = (rng.getrandbits(1) << 15) | (rng.randint(1, 30) << 10) | rng.getrandbits(10)
        target = (1 << 21) - rng.randint(1, 1024)
        ma, ea = fp16.significand(a)
        mb = -(-target // ma) if rng.getrandbits(1) else target // ma
        eb = -35 - ea
        while mb >= 2048:
            mb >>= 1
            eb += 1
        if 1 <= eb + 25 <= 30:
            pairs.append((a, (rng.getrandbits(1) << 15) | ((eb + 25) << 10) | (mb - 1024)))
    for _ in range(3000):
        e = rng.randint(1, 3)
        a = (e << 10) | rng.getrandbits(10)
        b = 0x8000 | (rng.randint(1, e) << 10) | rng.getrandbits(10)
        pairs.append((a, b) if rng.getrandbits(1) else (b ^ 0x8000, a ^ 0x8000))

    # sums and products just past the largest finite value, with ties on the edge
    for _ in range(3000):
        a = rng.choice(LARGEST)
        b = (a & 0x8000) | (rng.randint(17, 20) << 10) | rng.choice((0, 0x3FF, rng.getrandbits(10)))
        pairs.append((a, b) if rng.getrandbits(1) else (b, a))
        a = (rng.getrandbits(1) << 15) | (rng.randint(16, 30) << 10) | rng.getrandbits(10)
        b = (rng.getrandbits(1) << 15) | ((46 - ((a >> 10) & 31) + rng.randint(-1, 0)) << 10) \
            | rng.getrandbits(10)
        pairs.append((a, b))

    # exact cancellation
    for _ in range(2000):
        a = (rng.getrandbits(1) << 15) | (rng.randint(1, 30) << 10) | rng.getrandbits(10)
        pairs.append((a, a ^ 0x8000))

    # uniform bit patterns and same-range values
    for _ in range(count // 2):
        pairs.append((rng.getrandbits(16), rng.getrandbits(16)))
    for _ in range(count // 4):
        e = rng.randint(1, 30)
        a = (rng.getrandbits(1) << 15) | (e << 10) | rng.getrandbits(10)
        e = max(1, min(30, e + rng.randint(-12, 12)))
        b = (rng.getrandbits(1) << 15) | (e << 10) | rng.getrandbits(10)
        pairs.append((a, b))
    return pairs


def fixed_inputs(rng, width, count):
    top = 1 << width
    if top <= 1 << 17:
        return list(range(top))
    values = {0, 1, top - 1, top - 2}
    for shift in range(width):
        for low in (0, 1, (1 << shift) - 1):
            values.add(((1 << shift) | low) & (top - 1))
        # halfway cases below 11 significant bits
        if shift >= 11:
            base = rng.getrandbits(11) | 1024
            values.add(((base << (shift - 10)) | (1 << (shift - 11))) & (top - 1))
            values.add((((base & ~1) << (shift - 10)) | (1 << (shift - 11))) & (top - 1))
    values.update(range(65504 - 40, 65536 + 40))
    while len(values) < count:
        bits = rng.randint(1, width)
        values.add(rng.getrandbits(bits))
    return sorted(v for v in values if v < top)


def cross_check(what, got, other):
    wrong = np.nonzero(np.asarray(got, dtype=np.int64) != np.asarray(other, dtype=np.int64))[0]
    if len(wrong):
        sys.exit(f"gen_fp16: {what}: models disagree at {len(wrong)} vectors, first index {wrong[0]}")


def finite_nonzero(h):
    return not fp16.is_zero(h) and (h & 0x7C00) != 0x7C00


def binary_groups(pairs, mul, add):
    """vectors of each operand and result case, by the exact value

    A sum below 2^-14 is a multiple of 2^-24 with at most ten significant bits, so no sum rounds up
    to 2^-14 and that case has no group.
    """
    groups = {
        "NaN operand": 0, "infinite operand": 0, "subnormal operand": 0, "largest operand": 0,
        "product overflows": 0, "sum overflows": 0, "product flushed": 0, "sum flushed": 0,
        "product rounded up to 2^-14": 0, "sum cancels": 0,
        "sum loses over 5 bits": 0,
    }
    for (a, b), y, z in zip(pairs, mul, add):
        groups["NaN operand"] += fp16.is_nan(a) or fp16.is_nan(b)
        groups["infinite operand"] += fp16.is_inf(a) or fp16.is_inf(b)
        groups["subnormal operand"] += any(h & 0x7C00 == 0 and h & 0x3FF for h in (a, b))
        groups["largest operand"] += a in LARGEST or b in LARGEST
        if not (finite_nonzero(a) and finite_nonzero(b)):
            continue
        ma, ea = fp16.significand(a)
        mb, eb = fp16.significand(b)
        product = ma * mb * 2.0 ** (ea + eb)
        groups["product overflows"] += fp16.is_inf(y)
        groups["product flushed"] += fp16.is_zero(y)
        groups["product rounded up to 2^-14"] += product < 2.0 ** -14 and y & 0x7FFF == 0x0400
        low = min(ea, eb)
        total = abs(((-ma if a >> 15 else ma) << (ea - low)) + ((-mb if b >> 15 else mb) << (eb - low)))
        groups["sum overflows"] += fp16.is_inf(z)
        groups["sum cancels"] += total == 0
        groups["sum flushed"] += total != 0 and fp16.is_zero(z)
        groups["sum loses over 5 bits"] += total != 0 and total.bit_length() + low < max(ea, eb) + 11 - 5
    return groups


def write_words(path, words, digits):
    with open(path, "w") as handle:
        handle.write("%0*x\n" % (digits, len(words)))
        for word in words:
            handle.write("%0*x\n" % (digits, word))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=200000)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)

    # expected values of the project model, checked against the float64 form and the encoder's model
    pairs = binary_pairs(rng, args.count)
    mul = [fp16.mul(a, b) for a, b in pairs]
    add = [fp16.add(a, b) for a, b in pairs]
    a_values = fp16.DECODE[np.array([a for a, _ in pairs])]
    b_values = fp16.DECODE[np.array([b for _, b in pairs])]
    cross_check("mul, float64 form", mul, fp16.vbits(fp16.vmul(a_values, b_values)))
    cross_check("add, float64 form", add, fp16.vbits(fp16.vadd(a_values, b_values)))
    cross_check("mul, encoder model", mul, [model.fp16_mul(a, b) for a, b in pairs])
    cross_check("add, encoder model", add, [model.fp16_add(a, b) for a, b in pairs])

    empty = []
    for name, count in binary_groups(pairs, mul, add).items():
        print(f"{name}: {count}")
        if count == 0:
            empty.append(name)
    words = [(a << 48) | (b << 32) | (y << 16) | z for (a, b), y, z in zip(pairs, mul, add)]
    write_words(os.path.join(args.out, "fp16_binary.hex"), words, 16)

    for width, frac in FIXED_SETS:
        inputs = fixed_inputs(rng, width, args.count // 2)
        converted = [fp16.from_fixed(x, frac) for x in inputs]
        what = "from_fixed %d %d" % (width, frac)
        cross_check(what + ", float64 form", converted, fp16.vbits(fp16.vfrom_fixed(inputs, frac)))
        cross_check(what + ", encoder model", converted, [model.fp16_from_fixed(x, frac) for x in inputs])
        flushed = sum(x != 0 and y == 0 for x, y in zip(inputs, converted))
        infinite = sum(y == fp16.POS_INF for y in converted)
        print(f"{what}: {flushed} flushed, {infinite} infinite")
        words = [(x << 16) | y for x, y in zip(inputs, converted)]
        write_words(os.path.join(args.out, "fp16_fixed_%d_%d.hex" % (width, frac)), words, 12)

    if empty:
        sys.exit("gen_fp16: no vectors for " + ", ".join(empty))


if __name__ == "__main__":
    main()

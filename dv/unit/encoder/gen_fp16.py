#!/usr/bin/env python3
"""Writes the FP16 unit test vectors from the exact model."""

import argparse
import os
import random

import ftb_model as model

# from_fixed parameter sets instantiated by the testbench, (InWidth, Frac)
FIXED_SETS = ((17, 16), (24, 23), (8, 20), (20, 0))

SPECIALS = (
    0x0000, 0x8000, 0x0001, 0x8001, 0x03FF, 0x83FF, 0x0200,
    0x0400, 0x8400, 0x0401, 0x07FF, 0x3C00, 0xBC00, 0x3C01, 0xBBFF,
    0x3BFF, 0x4000, 0xC000, 0x3800, 0x1400, 0x1000, 0x7BFF, 0xFBFF,
    0x7BFE, 0x5BFF, 0x5C00, 0x7C00, 0xFC00, 0x7C01, 0xFC01, 0x7E00,
    0xFE00, 0x7FFF, 0x2000, 0x2400, 0x0800, 0x8800, 0x4C00, 0x6000,
)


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

    words = []
    for a, b in binary_pairs(rng, args.count):
        words.append((a << 48) | (b << 32) | (model.fp16_mul(a, b) << 16) | model.fp16_add(a, b))
    write_words(os.path.join(args.out, "fp16_binary.hex"), words, 16)

    for width, frac in FIXED_SETS:
        words = [(x << 16) | model.fp16_from_fixed(x, frac)
                 for x in fixed_inputs(rng, width, args.count // 2)]
        write_words(os.path.join(args.out, "fp16_fixed_%d_%d.hex" % (width, frac)), words, 12)


if __name__ == "__main__":
    main()

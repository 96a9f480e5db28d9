#!/usr/bin/env python3
"""Writes the level engine unit test: phases of one level setup each, bank tables, positions and features."""

import argparse
import os
import random

import ftb_model as model
from gen_encoder import POS_MAX, random_feature, special_axis_values

NUM_TABLES = 4
SAMPLES_PER_PHASE = 240
RANDOM_PHASES = 16

# phase modes read by the testbench
MODE_GAPS = 0
MODE_STREAM = 1

# table kinds: FP16 features, INT8 bytes, INT8 bytes mostly at the ends of the range
TABLE_FP16 = 0
TABLE_INT8 = 1
TABLE_EXTREMES = 2
TABLE_FP16_SMALL = 3

K_RESET = (0x001, 0x9B1, 0x795)
K_HIGH = (0x801, 0xFFF, 0x800)

# (res, dense, int8, scale, hash constants, table); None scale means an FP16 level
DIRECTED = [
    (23, 1, 0, None, K_RESET, TABLE_FP16),
    (24, 1, 0, None, K_HIGH, TABLE_FP16),
    (16, 1, 0, None, K_RESET, TABLE_FP16_SMALL),
    (2048, 0, 0, None, K_HIGH, TABLE_FP16),
    (0, 0, 0, None, K_RESET, TABLE_FP16),
    (4095, 1, 0, None, K_HIGH, TABLE_FP16_SMALL),
    (23, 1, 1, 0x3C00, K_RESET, TABLE_INT8),
    (24, 1, 1, 0x3C00, K_RESET, TABLE_INT8),
    (22, 1, 1, 0x2D1F, K_HIGH, TABLE_INT8),
    (2, 1, 1, 0x5C01, K_HIGH, TABLE_INT8),
    (300, 0, 1, 0x3E67, K_HIGH, TABLE_INT8),
    (2048, 0, 1, 0x0400, K_RESET, TABLE_EXTREMES),
    (1482, 0, 1, 0x07FF, K_HIGH, TABLE_EXTREMES),
    (561, 0, 1, 0x7BFF, K_RESET, TABLE_EXTREMES),
    (4095, 0, 1, 0x7800, K_HIGH, TABLE_INT8),
    (1, 1, 1, 0x7BFE, K_RESET, TABLE_EXTREMES),
]


def random_int8_word(rng, extremes):
    if not extremes:
        return rng.getrandbits(32)
    word = 0
    for byte in range(4):
        roll = rng.random()
        if roll < 0.7:
            value = 0x80
        elif roll < 0.85:
            value = 0x7F
        elif roll < 0.95:
            value = rng.choice((0x00, 0xFF, 0x01, 0x81))
        else:
            value = rng.getrandbits(8)
        word |= value << (8 * byte)
    return word


def small_feature(rng):
    return (rng.getrandbits(1) << 15) | (rng.randint(10, 16) << 10) | rng.getrandbits(10)


def make_table(rng, kind):
    """table[bank][word] = (bits 15:0, bits 31:16)"""
    table = []
    for _ in range(model.NUM_BANKS):
        bank = []
        for _ in range(model.BANK_ENTRIES):
            if kind == TABLE_FP16:
                bank.append((random_feature(rng), random_feature(rng)))
            elif kind == TABLE_FP16_SMALL:
                bank.append((small_feature(rng), small_feature(rng)))
            else:
                word = random_int8_word(rng, kind == TABLE_EXTREMES)
                bank.append((word & 0xFFFF, word >> 16))
        table.append(bank)
    return table


def random_setup(rng):
    res = rng.choice((rng.randint(0, 30), rng.randint(0, 4095)))
    dense = rng.getrandbits(1)
    int8 = rng.getrandbits(1)
    scale = ((rng.randint(1, 30) << 10) | rng.getrandbits(10)) if int8 else None
    hash_k = tuple(rng.getrandbits(12) for _ in range(3))
    table = rng.choice((TABLE_INT8, TABLE_EXTREMES)) if int8 else TABLE_FP16
    return res, dense, int8, scale, hash_k, table


def positions(rng, res, count):
    specials = special_axis_values([(res, 0)])
    out = []
    for _ in range(count):
        if rng.random() < 0.3:
            out.append([rng.choice(specials) for _ in range(3)])
        else:
            out.append([rng.randint(0, POS_MAX) for _ in range(3)])
    return out


def level_word(res, dense, int8, scale):
    return res | (int8 << 15) | (dense << 16) | ((scale or 0) << 17)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)

    kinds = (TABLE_FP16, TABLE_INT8, TABLE_EXTREMES, TABLE_FP16_SMALL)
    tables = [make_table(rng, kind) for kind in kinds]
    with open(os.path.join(args.out, "le_tables.hex"), "w") as handle:
        for table in tables:
            for index in range(model.BANK_ENTRIES):
                word = 0
                for bank in range(model.NUM_BANKS):
                    low, high = table[bank][index]
                    word |= ((high << 16) | low) << (32 * bank)
                handle.write("%064x\n" % word)

    setups = DIRECTED + [random_setup(rng) for _ in range(RANDOM_PHASES)]
    phases = []
    for number, (res, dense, int8, scale, hash_k, table) in enumerate(setups):
        mode = MODE_STREAM if number % 3 == 0 else MODE_GAPS
        samples = positions(rng, res, SAMPLES_PER_PHASE)
        level = (res, dense, int8, scale if int8 else 0x3C00)
        expect = [model.encode_level(pos, level, hash_k, tables[kinds.index(table)])
                  for pos in samples]
        phases.append((res, dense, int8, scale, hash_k, kinds.index(table), mode, samples, expect))

    with open(os.path.join(args.out, "le_phases.hex"), "w") as handle:
        handle.write("%08x\n" % len(phases))
        for res, dense, int8, scale, hash_k, table, mode, samples, _ in phases:
            handle.write("%08x\n" % len(samples))
            handle.write("%08x\n" % mode)
            handle.write("%08x\n" % table)
            handle.write("%08x\n" % level_word(res, dense, int8, scale))
            for k in hash_k:
                handle.write("%08x\n" % k)

    with open(os.path.join(args.out, "le_samples.hex"), "w") as sample_file, \
            open(os.path.join(args.out, "le_expect.hex"), "w") as expect_file:
        for number, phase in enumerate(phases):
            res, dense, int8, scale = phase[:4]
            for pos, (f0, f1) in zip(phase[7], phase[8]):
                sample_file.write("%018x\n" % ((pos[2] << 48) | (pos[1] << 24) | pos[0]))
                expect_file.write("%08x\n" % ((f1 << 16) | f0))
            flushed = sum(1 for f in phase[8] for h in f if (h & 0x7FFF) == 0)
            print("phase %2d: res %4d dense %d %s, %d samples, %d zero features" % (
                number, res, dense, "INT8 scale %04x" % scale if int8 else "FP16", len(phase[7]),
                flushed))


if __name__ == "__main__":
    main()

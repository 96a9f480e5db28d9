#!/usr/bin/env python3
"""Writes the encoder unit test: configurations, feature tables, samples and expected features."""

import argparse
import multiprocessing
import os
import random
import sys

import ftb_model as model

POS_MAX = (1 << 24) - 1
NUM_SLOTS = 1024
DEFAULT_RES = (16, 22, 30, 42, 58, 80, 111, 153, 212, 294, 406, 561, 776, 1072, 1482, 2048)
DEFAULT_K = (0x00000001 & 0x7FF, 0x9E3779B1 & 0x7FF, 0x30025795 & 0x7FF)

# phase modes read by the testbench
MODE_RANDOM = 0
MODE_STREAM = 1
NO_RESET = 0xFFFF
NO_COVER = 0xFFFF

# level of phase 0 whose eight banks must be read at every address
COVER_LEVEL = 12
FINEST_LEVEL = 15

CONFIG_A = [
    (23, 1), (16, 1), (0, 1), (24, 1), (1, 0), (2, 0), (7, 1), (22, 1),
    (100, 0), (511, 0), (1024, 0), (2047, 0), (2048, 0), (3000, 1), (4095, 0), (4094, 0),
]


def random_feature(rng):
    roll = rng.random()
    sign = rng.getrandbits(1) << 15
    if roll < 0.90:
        return sign | (rng.randint(5, 25) << 10) | rng.getrandbits(10)
    if roll < 0.93:
        return sign
    if roll < 0.95:
        return sign | rng.randint(1, 0x3FF)
    if roll < 0.98:
        return sign | (rng.randint(28, 30) << 10) | rng.getrandbits(10)
    if roll < 0.99:
        return sign | 0x7C00
    return sign | 0x7C00 | rng.randint(1, 0x3FF)


def reach_sets(level_cfg, hash_k):
    """Indices reachable by hashing, per bank, from the vertex range of the level."""
    s = model.level_scale(level_cfg[0])
    products = []
    for axis in range(3):
        per_parity = []
        for parity in range(2):
            top = (s - parity) // 2
            per_parity.append({(h * hash_k[axis]) & 0x7FF for h in range(top + 1)})
        products.append(per_parity)
    sets = []
    for bank in range(8):
        a = products[0][bank & 1]
        b = products[1][(bank >> 1) & 1]
        c = products[2][(bank >> 2) & 1]
        ab = set()
        for x in a:
            ab.update(x ^ y for y in b)
            if len(ab) == 2048:
                break
        abc = set()
        for z in c:
            abc.update(x ^ z for x in ab)
            if len(abc) == 2048:
                break
        sets.append(abc)
    return sets


def position_for_cells(rng, s, cells):
    """A position whose scaled cell is the given one on every axis."""
    pos = []
    for cell in cells:
        low = -(-(cell << 24) // s)
        high = min(POS_MAX, -(-((cell + 1) << 24) // s) - 1)
        pos.append(rng.randint(low, high))
    return pos


def corner_indices(pos, level_cfg, hash_k):
    s = model.level_scale(level_cfg[0])
    cells = [(p * s) >> 24 for p in pos]
    out = {}
    for corner in range(8):
        x = [cells[axis] + ((corner >> axis) & 1) for axis in range(3)]
        bank = (x[0] & 1) + 2 * (x[1] & 1) + 4 * (x[2] & 1)
        out[bank] = model.corner_index(level_cfg, hash_k, [v >> 1 for v in x])
    return out


def cover_samples(rng, level_cfg, hash_k):
    """Positions that together read every address of every bank of one hashed level."""
    s = model.level_scale(level_cfg[0])
    by_product = {}
    for parity in range(2):
        for h in range((s - parity) // 2 + 1):
            by_product.setdefault((parity, (h * hash_k[0]) & 0x7FF), []).append(h)
    seen = [set() for _ in range(8)]
    positions = []
    for bank in range(8):
        parity = [(bank >> axis) & 1 for axis in range(3)]
        for target in range(2048):
            if target in seen[bank]:
                continue
            for _ in range(10000):
                h = [0, rng.randint(0, (s - parity[1]) // 2), rng.randint(0, (s - parity[2]) // 2)]
                need = target ^ ((h[1] * hash_k[1]) & 0x7FF) ^ ((h[2] * hash_k[2]) & 0x7FF)
                choices = by_product.get((parity[0], need))
                if choices:
                    h[0] = rng.choice(choices)
                    break
            else:
                sys.exit("address %d of bank %d is not reachable" % (target, bank))
            cells = []
            for axis in range(3):
                vertex = 2 * h[axis] + parity[axis]
                options = [c for c in (vertex, vertex - 1) if 0 <= c <= s - 1]
                cells.append(rng.choice(options))
            pos = position_for_cells(rng, s, cells)
            indices = corner_indices(pos, level_cfg, hash_k)
            assert indices[bank] == target
            for b, index in indices.items():
                seen[b].add(index)
            positions.append(pos)
    return positions


def special_axis_values(levels):
    values = {0, 1, 0xFF, 0x100, 0x7FFFFF, 0x800000, 0xFFFF00, POS_MAX - 1, POS_MAX}
    for res, _ in levels:
        s = model.level_scale(res)
        for cell in (0, 1, s // 2, s - 1):
            base = -(-(cell << 24) // s)
            for offset in (0, 1, 0xFF, 0x100, 0x8000, 0xFFFF):
                if base + offset <= POS_MAX:
                    values.add(base + offset)
    return sorted(values)


def make_sample(rng, pos, dead_slots, force_live=False):
    slot = rng.randrange(NUM_SLOTS)
    while force_live and slot in dead_slots:
        slot = rng.randrange(NUM_SLOTS)
    return {
        "slot": slot,
        "idx": rng.getrandbits(3),
        "head": rng.getrandbits(1),
        "pos": pos,
        "t": rng.getrandbits(24),
        "delta": rng.getrandbits(24),
        "dead": slot in dead_slots,
    }


def build_phases(rng):
    phases = []

    # phase 0: custom levels, address coverage, directed and random positions, squashes
    dead = set(rng.sample(range(NUM_SLOTS), 64))
    samples = []
    specials = special_axis_values(CONFIG_A)
    for _ in range(600):
        pos = [rng.choice(specials) for _ in range(3)]
        samples.append(make_sample(rng, pos, dead))
    for pos in cover_samples(rng, CONFIG_A[COVER_LEVEL], DEFAULT_K):
        samples.append(make_sample(rng, pos, dead, force_live=True))
    for _ in range(800):
        samples.append(make_sample(rng, [rng.randint(0, POS_MAX) for _ in range(3)], dead))
    rng.shuffle(samples)
    phases.append({"levels": CONFIG_A, "hash_k": DEFAULT_K, "dead": dead, "samples": samples,
                   "mode": MODE_RANDOM, "reset_at": NO_RESET, "cover": COVER_LEVEL})

    # phase 1: same setup streamed at full rate
    dead = set(rng.sample(range(NUM_SLOTS), 16))
    samples = [make_sample(rng, [rng.randint(0, POS_MAX) for _ in range(3)], dead)
               for _ in range(600)]
    phases.append({"levels": CONFIG_A, "hash_k": DEFAULT_K, "dead": dead, "samples": samples,
                   "mode": MODE_STREAM, "reset_at": NO_RESET, "cover": NO_COVER})

    # phase 2: reset levels with random constants, reset in mid-traffic
    levels = [(res, 1 if level < 2 else 0) for level, res in enumerate(DEFAULT_RES)]
    hash_k = tuple(rng.getrandbits(11) | 1 for _ in range(3))
    dead = set(rng.sample(range(NUM_SLOTS), 100))
    specials = special_axis_values(levels)
    samples = []
    for _ in range(1200):
        if rng.random() < 0.3:
            pos = [rng.choice(specials) for _ in range(3)]
        else:
            pos = [rng.randint(0, POS_MAX) for _ in range(3)]
        samples.append(make_sample(rng, pos, dead))
    phases.append({"levels": levels, "hash_k": hash_k, "dead": dead, "samples": samples,
                   "mode": MODE_RANDOM, "reset_at": 400, "cover": NO_COVER})

    # phase 3: random levels and constants, heavy backpressure
    levels = []
    for _ in range(16):
        res = rng.choice((rng.randint(0, 30), rng.randint(0, 4095)))
        levels.append((res, rng.getrandbits(1)))
    hash_k = tuple(rng.getrandbits(11) for _ in range(3))
    dead = set(rng.sample(range(NUM_SLOTS), 200))
    specials = special_axis_values(levels)
    samples = []
    for _ in range(1000):
        if rng.random() < 0.3:
            pos = [rng.choice(specials) for _ in range(3)]
        else:
            pos = [rng.randint(0, POS_MAX) for _ in range(3)]
        samples.append(make_sample(rng, pos, dead))
    phases.append({"levels": levels, "hash_k": hash_k, "dead": dead, "samples": samples,
                   "mode": MODE_RANDOM, "reset_at": NO_RESET, "cover": NO_COVER})
    return phases


def check_reach(levels, hash_k, label, cover_level):
    """Reports the hashed levels whose banks miss addresses; the cover level must miss none."""
    full = True
    for level, cfg in enumerate(levels):
        s = model.level_scale(cfg[0])
        if cfg[1] and s <= 23:
            continue
        sets = reach_sets(cfg, hash_k)
        missing = sum(2048 - len(x) for x in sets)
        if level == cover_level and missing:
            full = False
        print("%s level %2d res %4d: %5d of 16384 bank addresses unreachable" % (label, level, s, missing))
    return full


_TABLES = None


def _encode_job(job):
    pos, levels, hash_k = job
    return model.encode(pos, levels, hash_k, _TABLES)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)

    reset_levels = [(res, 1 if level < 2 else 0) for level, res in enumerate(DEFAULT_RES)]
    if not check_reach(reset_levels, DEFAULT_K, "reset", FINEST_LEVEL):
        sys.exit("the finest reset level cannot reach every address")
    if not check_reach(CONFIG_A, DEFAULT_K, "phase 0", COVER_LEVEL):
        sys.exit("the cover level cannot reach every address")

    # tables[level][bank][index] = (f0, f1)
    tables = [[[(random_feature(rng), random_feature(rng)) for _ in range(2048)]
               for _ in range(8)] for _ in range(16)]
    with open(os.path.join(args.out, "enc_tables.hex"), "w") as handle:
        for level in range(16):
            for index in range(2048):
                word = 0
                for bank in range(8):
                    f0, f1 = tables[level][bank][index]
                    word |= ((f1 << 16) | f0) << (32 * bank)
                handle.write("%064x\n" % word)

    phases = build_phases(rng)

    with open(os.path.join(args.out, "enc_phases.hex"), "w") as handle:
        handle.write("%08x\n" % len(phases))
        for phase in phases:
            handle.write("%08x\n" % len(phase["samples"]))
            handle.write("%08x\n" % phase["mode"])
            handle.write("%08x\n" % phase["reset_at"])
            handle.write("%08x\n" % phase["cover"])
            for k in phase["hash_k"]:
                handle.write("%08x\n" % k)
            for res, dense in phase["levels"]:
                handle.write("%08x\n" % ((dense << 16) | res))
            for word in range(NUM_SLOTS // 32):
                bits = 0
                for bit in range(32):
                    if 32 * word + bit in phase["dead"]:
                        bits |= 1 << bit
                handle.write("%08x\n" % bits)

    # expected features of the live samples, computed in worker processes
    jobs = [(sample["pos"], phase["levels"], phase["hash_k"])
            for phase in phases for sample in phase["samples"] if not sample["dead"]]
    global _TABLES
    _TABLES = tables
    with multiprocessing.get_context("fork").Pool() as pool:
        results = iter(pool.map(_encode_job, jobs, chunksize=64))

    with open(os.path.join(args.out, "enc_samples.hex"), "w") as sample_file, \
            open(os.path.join(args.out, "enc_expect.hex"), "w") as expect_file:
        for number, phase in enumerate(phases):
            for sample in phase["samples"]:
                word = (((sample["slot"] << 3) | sample["idx"]) << 1) | sample["head"]
                for axis in (2, 1, 0):
                    word = (word << 24) | sample["pos"][axis]
                word = (word << 24) | sample["t"]
                word = (word << 24) | sample["delta"]
                sample_file.write("%034x\n" % word)
                expect = 0
                if not sample["dead"]:
                    for j, feature in enumerate(next(results)):
                        expect |= feature << (16 * j)
                expect_file.write("%0128x\n" % expect)
            print("phase %d: %d samples, %d dead" % (
                number, len(phase["samples"]), sum(s["dead"] for s in phase["samples"])))

if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Writes frames, previous hint surfaces and expected reads and hints for the hint reader testbench.

The cases file is read line by line by tb_hint. A frame starts with the line

  frame W H FOV GX GY R1 R2 READ DILATE REFRESH PHASE BASE TILES BURSTS ERRORS READY LOW HIGH

with GX and GY as 16-bit two's complement, BASE the 40-bit surface base in
hexadecimal, TILES the work tiles handed over, BURSTS the read bursts, ERRORS
the bursts with a failing beat, READY the percentage of cycles in which a lane
takes a hint and LOW and HIGH the range of the read latency in cycles. Then follow W H
lines of the previous surface (the beat in hexadecimal and a flag that makes
every read of the beat answer SLVERR), BURSTS lines of address and length,
and 64 TILES lines of the four lanes' hints in hexadecimal.

The walk and the hints come from the system model (work_tiles and
work_tile_hints); the bursts are formed here from the reading rule of the
hint reader in the specification.
"""

import argparse
import collections
import os
import random
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import ftb_model  # noqa: E402

PAGE = 4096
BEAT = 32


def config_of(frame):
    values = collections.defaultdict(int)
    values[0x040] = frame["w"] | frame["h"] << 8
    values[0x0B0] = frame["fov"]
    values[0x0B4] = (frame["gx"] & 0xFFFF) | (frame["gy"] & 0xFFFF) << 16
    values[0x0B8] = frame["r1"] | frame["r2"] << 16
    values[0x014] = (frame["read"] | frame["dilate"] << 4 | frame["refresh"] << 8
                     | frame["phase"] << 16)
    values[0x0AC] = frame["base"] & 0xFFFFFFFF
    values[0x0BC] = frame["base"] >> 32
    return ftb_model.FrameConfig(values)


def bursts_of(config, tx, ty, r):
    """read bursts of a work tile: one per row of the window, cut at the 4 KiB page"""
    w, h = config.width, config.height
    first_col, last_col = max(tx - 1, 0), min(tx + r, w - 1)
    first_row, last_row = max(ty - 1, 0), min(ty + r, h - 1)
    bursts = []
    for row in range(first_row, last_row + 1):
        address = config.prev_hint_base + BEAT * (w * row + first_col)
        beats = last_col - first_col + 1
        while beats:
            room = (PAGE - address % PAGE) // BEAT
            length = min(beats, room)
            bursts.append((address, length))
            address += BEAT * length
            beats -= length
    return bursts


def random_frame(rng, index):
    shape = rng.choice(["one", "wide", "high", "small", "any", "any", "page"])
    if shape == "one":
        w, h = 1, 1
    elif shape == "wide":
        w, h = rng.randint(1, 40), 1
    elif shape == "high":
        w, h = 1, rng.randint(1, 24)
    elif shape == "small":
        w, h = rng.randint(1, 6), rng.randint(1, 6)
    elif shape == "page":
        w, h = rng.randint(100, 200), rng.randint(1, 3)
    else:
        w, h = rng.randint(1, 24), rng.randint(1, 16)
    fov = rng.random() < 0.6
    frame = {
        "w": w, "h": h, "fov": int(fov),
        "gx": rng.randint(-80, 16 * w + 80), "gy": rng.randint(-80, 16 * h + 80),
        "r1": rng.choice([0, rng.randint(0, 100)]), "r2": rng.choice([0, rng.randint(0, 300)]),
        "read": int(index == 0 or rng.random() < 0.9),
        "dilate": rng.randint(0, 7),
        "refresh": rng.choice([0, 0, rng.randint(1, 7)]),
        "phase": rng.randint(0, 127),
        "base": rng.randint(0, (1 << 28) - 1) << 12,
        "ready": rng.choice([100, 100, 70, 30]),
        "latency": (0, rng.choice([0, 20, 300, 300])),
    }
    # values kept small in some frames so that the window minimum often changes
    top = rng.choice([0x3FFF, 0x3FFF, 64])
    coarse = rng.choice([0.0, 0.1, 0.3])
    poison = rng.choice([0.0, 0.0, 0.02, 0.1])
    surface = []
    for _ in range(w * h):
        words = 0
        for block in range(16):
            code = rng.randint(0, 3) if rng.random() < coarse else rng.randint(0, 2)
            words |= (rng.randint(0, top) << 2 | code) << (16 * block)
        surface.append((words, int(rng.random() < poison)))
    return frame, surface


def write_frame(out, frame, surface):
    config = config_of(frame)
    tiles = ftb_model.work_tiles(config) if config.hint_read else []
    data = b"".join(words.to_bytes(BEAT, "little") for words, _ in surface)
    bursts = []
    errors = 0
    lanes = []
    for tx, ty, r in tiles:
        failed = False
        for address, length in bursts_of(config, tx, ty, r):
            bursts.append((address, length))
            first = (address - config.prev_hint_base) // BEAT
            bad = any(surface[first + n][1] for n in range(length))
            errors += bad
            failed |= bad
        hints = ftb_model.work_tile_hints(config, data, tx, ty, r, read_error=failed)
        for by in range(16):
            for group in range(4):
                lanes.append(hints[16 * by + 4 * group:16 * by + 4 * group + 4])
    gx, gy = frame["gx"] & 0xFFFF, frame["gy"] & 0xFFFF
    out.write(f"frame {frame['w']} {frame['h']} {frame['fov']} {gx} {gy} {frame['r1']} "
              f"{frame['r2']} {frame['read']} {frame['dilate']} {frame['refresh']} "
              f"{frame['phase']} {frame['base']:x} {len(tiles)} {len(bursts)} {errors} "
              f"{frame['ready']} {frame['latency'][0]} {frame['latency'][1]}\n")
    for words, bad in surface:
        out.write(f"{words:064x} {bad}\n")
    for address, length in bursts:
        out.write(f"{address:x} {length}\n")
    for hints in lanes:
        out.write(" ".join(f"{h:x}" for h in hints) + "\n")
    return len(tiles), len(bursts), errors


def rate_frames(rng):
    """frames at one rate throughout, every lane always ready and a fixed latency of 256 cycles

    The testbench gives their cycles per work tile, which show whether the reader keeps four
    rays a cycle.
    """
    frames = []
    for rate in (1, 2, 4):
        frame, surface = random_frame(rng, 0)
        frame.update(w=16, h=16, read=1, ready=100, latency=(256, 256), fov=int(rate != 1),
                     gx=-30000, gy=-30000, r1=0, r2=0xFFFF if rate == 2 else 0)
        surface = [(rng.getrandbits(256), 0) for _ in range(16 * 16)]
        frames.append((frame, surface))
    return frames


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--frames", type=int, default=24)
    parser.add_argument("--out", required=True)
    parser.add_argument("--rates", action="store_true",
                        help="one frame at each rate with a fixed latency of 256 cycles")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)
    totals = [0, 0, 0]
    with open(os.path.join(args.out, "cases.txt"), "w") as out:
        frames = (rate_frames(rng) if args.rates
                  else [random_frame(rng, index) for index in range(args.frames)])
        for frame, surface in frames:
            counts = write_frame(out, frame, surface)
            totals = [a + b for a, b in zip(totals, counts)]
        out.write("end\n")
    print(f"{len(frames)} frames, {totals[0]} work tiles, {totals[1]} bursts, "
          f"{totals[2]} failing bursts")


if __name__ == "__main__":
    main()

import ctypes
import importlib.util
import math
import os
import subprocess
import sys
import tempfile
import unittest

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import fp16  # noqa: E402
import ftb_float  # noqa: E402
import ftb_model  # noqa: E402
import mlp  # noqa: E402
import run_case  # noqa: E402
import scene  # noqa: E402
from ftb_model import ONE  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
MLP_C = os.path.join(HERE, "..", "tb", "ftb_mlp_func.c")

# sequences of many frames, which make regress runs and the CI leaves out for its time
long_test = unittest.skipUnless(os.environ.get("FTB_MODEL_LONG"),
                                "long sequence, run by make regress (FTB_MODEL_LONG=1)")


def h(value):
    return fp16.from_float(value)


class Fp16Test(unittest.TestCase):
    def test_known_products(self):
        self.assertEqual(fp16.mul(h(1.0), h(1.0)), 0x3C00)
        self.assertEqual(fp16.mul(h(2.0), h(3.0)), 0x4600)
        self.assertEqual(fp16.mul(h(-1.5), h(2.0)), 0xC200)
        self.assertEqual(fp16.mul(h(256.0), h(256.0)), fp16.POS_INF)
        self.assertEqual(fp16.mul(h(-256.0), h(256.0)), fp16.NEG_INF)

    def test_product_rounding(self):
        self.assertEqual(fp16.mul(0x3C01, 0x3C01), 0x3C02)
        self.assertEqual(fp16.mul(0x3C03, 0x3C01), 0x3C04)
        self.assertEqual(fp16.mul(0x3E00, 0x3C01), 0x3E02)

    def test_sum_ties_to_even(self):
        self.assertEqual(fp16.add(0x3C00, h(2.0 ** -11)), 0x3C00)
        self.assertEqual(fp16.add(0x3C01, h(2.0 ** -11)), 0x3C02)
        self.assertEqual(fp16.add(h(65504.0), h(16.0)), fp16.POS_INF)
        self.assertEqual(fp16.add(h(65504.0), h(8.0)), h(65504.0))

    def test_flush(self):
        self.assertEqual(fp16.mul(h(2.0 ** -7), h(2.0 ** -8)), 0x0000)
        self.assertEqual(fp16.mul(h(-2.0 ** -7), h(2.0 ** -8)), 0x8000)
        # 2^-14 (1 - 2^-11) is exact in 11 bits but below the normal range
        self.assertEqual(fp16.mul(h(2.0 ** -7), h(2.0 ** -7 * (1 - 2.0 ** -11))), 0x0000)
        # 1448^2 lies within half an ulp of 2^21 and rounds up to 2^-14
        self.assertEqual(fp16.mul((7 << 10) | 424, (8 << 10) | 424), 0x0400)
        self.assertEqual(fp16.add(h(2.0 ** -13), h(-1.25 * 2.0 ** -13)), 0x8000)
        self.assertEqual(fp16.add(h(2.0 ** -13), h(-1.5 * 2.0 ** -13)), 0x8400)

    def test_subnormal_inputs_are_zero(self):
        self.assertEqual(fp16.mul(0x0001, 0x3C00), 0x0000)
        self.assertEqual(fp16.mul(0x8200, 0x3C00), 0x8000)
        self.assertEqual(fp16.mul(0x0001, fp16.POS_INF), fp16.NAN)
        self.assertEqual(fp16.add(0x03FF, 0x3C00), 0x3C00)
        self.assertEqual(fp16.add(0x03FF, 0x8001), 0x0000)

    def test_specials(self):
        self.assertEqual(fp16.mul(0x7C01, 0x3C00), fp16.NAN)
        self.assertEqual(fp16.mul(fp16.POS_INF, 0x8000), fp16.NAN)
        self.assertEqual(fp16.mul(fp16.POS_INF, h(-2.0)), fp16.NEG_INF)
        self.assertEqual(fp16.add(fp16.POS_INF, fp16.NEG_INF), fp16.NAN)
        self.assertEqual(fp16.add(fp16.NEG_INF, h(5.0)), fp16.NEG_INF)
        self.assertEqual(fp16.add(0xFE00, 0x3C00), fp16.NAN)
        self.assertEqual(fp16.add(0x0000, 0x8000), 0x0000)
        self.assertEqual(fp16.add(0x8000, 0x8000), 0x8000)
        self.assertEqual(fp16.add(h(1.0), h(-1.0)), 0x0000)
        self.assertEqual(fp16.add(h(-3.0), h(3.0)), 0x0000)

    def test_from_fixed(self):
        self.assertEqual(fp16.from_fixed(0, 23), 0)
        self.assertEqual(fp16.from_fixed(ONE, 23), 0x3C00)
        self.assertEqual(fp16.from_fixed(1, 23), 0)
        self.assertEqual(fp16.from_fixed(1 << 9, 23), 0x0400)
        self.assertEqual(fp16.from_fixed(65536, 16), 0x3C00)
        self.assertEqual(fp16.from_fixed(ONE - 1, 23), 0x3C00)
        self.assertEqual(fp16.from_fixed((1 << 13) * 3 + (1 << 12), 23), h(3.5 * 2.0 ** -10))

    def test_vector_forms_match(self):
        rng = np.random.default_rng(7)
        specials = [0, 0x8000, 0x0001, 0x83FF, 0x0400, 0x7BFF, 0xFBFF, 0x7C00, 0xFC00,
                    0x7E00, 0x7C01, 0x3C00, 0xBC00, 0x3BFF]
        a = np.concatenate([rng.integers(0, 65536, 100000), np.repeat(specials, len(specials))])
        b = np.concatenate([rng.integers(0, 65536, 100000), np.tile(specials, len(specials))])
        # near-equal magnitudes exercise cancellation and ties in the sum
        b[:20000] = (a[:20000] ^ 0x8000) + rng.integers(-3, 4, 20000)
        b = b & 0xFFFF
        vmul = fp16.vbits(fp16.vmul(fp16.DECODE[a], fp16.DECODE[b]))
        vadd = fp16.vbits(fp16.vadd(fp16.DECODE[a], fp16.DECODE[b]))
        for i in range(len(a)):
            x, y = int(a[i]), int(b[i])
            self.assertEqual(int(vmul[i]), fp16.mul(x, y), (hex(x), hex(y)))
            self.assertEqual(int(vadd[i]), fp16.add(x, y), (hex(x), hex(y)))

    def test_vector_conversions_match(self):
        values = np.concatenate([np.arange(0, 1 << 17), np.arange(ONE - 5000, ONE + 1)])
        for frac in (16, 23):
            vector = fp16.vbits(fp16.vfrom_fixed(values, frac))
            for i in range(0, len(values), 7):
                self.assertEqual(int(vector[i]), fp16.from_fixed(int(values[i]), frac))


class TableTest(unittest.TestCase):
    def test_exp2(self):
        self.assertEqual(len(ftb_model.EXP2), 65)
        self.assertEqual(ftb_model.EXP2[0], 1 << 23)
        self.assertEqual(ftb_model.EXP2[64], 1 << 22)
        for k, value in enumerate(ftb_model.EXP2):
            self.assertEqual(value, math.floor(2 ** 23 * 2 ** (-k / 64) + 0.5))

    def test_seeds(self):
        for i in range(16, 64):
            self.assertEqual(ftb_model.RSQRT_SEED[i],
                             math.floor(2 ** 16 / math.sqrt((i + 0.5) / 16) + 0.5))
        for k in range(64):
            self.assertEqual(ftb_model.RECIP_SEED[k],
                             math.floor(2 ** 16 / (1 + (k + 0.5) / 64) + 0.5))

    def test_rsqrt_accuracy(self):
        rng = np.random.default_rng(3)
        values = [1, 2, 3, 4, (1 << 40), (1 << 40) - 1] + [int(v) for v in rng.integers(1, 1 << 52, 5000)]
        worst = 0.0
        for n2 in values:
            y, j = ftb_model.rsqrt(n2)
            exact = 1.0 / math.sqrt(n2)
            worst = max(worst, abs(y * 2.0 ** (-16 - j) - exact) / exact)
        self.assertLess(worst, 2.0 ** -14)
        array = np.array(values[4:], dtype=np.int64)
        y, j = ftb_model.vrsqrt(array)
        for i, n2 in enumerate(values[4:]):
            self.assertEqual((int(y[i]), int(j[i])), ftb_model.rsqrt(n2))

    def test_recip_accuracy(self):
        worst = 0.0
        values = list(range(1 << 10, 1 << 23, 997)) + [(1 << 23) - 1, 1 << 22]
        for d in values + [-v for v in values[::5]]:
            inv = ftb_model.recip(d)
            exact = (1 << 22) / d
            worst = max(worst, abs(inv * 2.0 ** -16 - exact) / abs(exact))
        self.assertLess(worst, 2.0 ** -14)
        array = np.array(values + [-v for v in values], dtype=np.int64)
        vector = ftb_model.vrecip(array)
        for i in range(0, len(array), 11):
            self.assertEqual(int(vector[i]), ftb_model.recip(int(array[i])))


class CompositeTest(unittest.TestCase):
    def test_transmittance_factor(self):
        delta = 0x4000
        self.assertEqual(ftb_model.transmittance_factor(0x0000, delta), ONE)
        self.assertEqual(ftb_model.transmittance_factor(0x8000, delta), ONE)
        self.assertEqual(ftb_model.transmittance_factor(0x0200, delta), ONE)
        self.assertEqual(ftb_model.transmittance_factor(fp16.NAN, delta), ONE)
        self.assertEqual(ftb_model.transmittance_factor(h(-5.0), delta), ONE)
        self.assertEqual(ftb_model.transmittance_factor(fp16.NEG_INF, delta), ONE)
        self.assertEqual(ftb_model.transmittance_factor(fp16.POS_INF, delta), 0)
        self.assertEqual(ftb_model.transmittance_factor(h(65504.0), delta), 0)
        table = ftb_model._transmittance_table(delta)
        for sigma in range(65536):
            self.assertEqual(int(table[sigma]), ftb_model.transmittance_factor(sigma, delta))
        for value in (0.01, 0.5, 1.0, 3.0, 20.0, 100.0):
            exact = ONE * math.exp(-value * delta * 2.0 ** -19)
            got = ftb_model.transmittance_factor(h(value), delta)
            self.assertLess(abs(got - exact), 2e-4 * ONE + 1, value)

    def composite_one(self, sigma, red):
        samples = {"count": np.array([1]), "offset": np.array([0]),
                   "t": np.array([0x80000])}
        config = type("Config", (), {"dt": 0x4000, "t_thresh": 0, "alpha_floor": 0})()
        result = np.array([[sigma, red, h(0.25), h(2.0)]])
        acc = ftb_model.composite(config, None, samples,
                                  shader=lambda index: (np.zeros((len(index), 32)), result[index]))
        return acc["trans"], acc["color"], acc["depth"], acc["trans_after"]

    def test_infinite_sigma_is_opaque(self):
        trans, color, depth, _ = self.composite_one(fp16.POS_INF, h(0.5))
        self.assertEqual(int(trans[0]), 0)
        self.assertEqual(color[0].tolist(), [ONE // 2, ONE // 4, ONE])
        self.assertEqual(int(depth[0]), 0x80000)

    def test_nan_sigma_is_empty(self):
        for sigma in (fp16.NAN, 0xFE00, h(-1.0), 0x0000, 0x0001):
            trans, color, depth, _ = self.composite_one(sigma, h(0.5))
            self.assertEqual(int(trans[0]), ONE)
            self.assertEqual(color[0].tolist(), [0, 0, 0])
            self.assertEqual(int(depth[0]), 0)

    def test_color_clamp(self):
        self.assertEqual(ftb_model.color_q23(fp16.NAN), 0)
        self.assertEqual(ftb_model.color_q23(h(-0.5)), 0)
        self.assertEqual(ftb_model.color_q23(fp16.POS_INF), ONE)
        self.assertEqual(ftb_model.color_q23(h(1.5)), ONE)
        self.assertEqual(ftb_model.color_q23(h(2.0 ** -14)), 1 << 9)
        self.assertEqual(ftb_model.color_q23(h(0.75)), 3 * ONE // 4)


def program(writes, scene_valid=True):
    registers = ftb_model.Registers()
    for name, value in writes:
        assert not registers.write(ftb_model.OFFSETS[name], value)
    if scene_valid:
        registers.load_scene()
    return registers


def camera(eye, forward_z=1):
    """identity or flipped-z pose at eye, 2x2 tiles, centre ray on pixel (15, 15)"""
    writes = [("IMG_TILES", 0x0202), ("PRINCIPAL", 248 | (248 << 16)),
              ("INV_FX", 1 << 20), ("INV_FY", 1 << 20)]
    if forward_z < 0:
        writes += [("POSE0", 0xC00000), ("POSE10", 0xC00000)]
    for i, value in enumerate(eye):
        writes.append((f"POSE{4 * i + 3}", int(value * (1 << 19)) & 0xFFFFFF))
    return writes


def grid_image(coarse_cells=(), fine_cells=()):
    """scene image with whole coarse cells and single fine cells (global 0..63) set"""
    image = bytearray(ftb_model.SCENE_BYTES)
    for cx, cy, cz in coarse_cells:
        c = cx + 16 * cy + 256 * cz
        image[c // 8] |= 1 << (c % 8)
        image[ftb_model.FINE_OFFSET + 8 * c:ftb_model.FINE_OFFSET + 8 * c + 8] = b"\xff" * 8
    for gx, gy, gz in fine_cells:
        c = gx // 4 + 16 * (gy // 4) + 256 * (gz // 4)
        bit = gx % 4 + 4 * (gy % 4) + 16 * (gz % 4)
        image[c // 8] |= 1 << (c % 8)
        image[ftb_model.FINE_OFFSET + 8 * c + bit // 8] |= 1 << (bit % 8)
    return bytes(image)


FULL = [(x, y, z) for x in range(16) for y in range(16) for z in range(16)]


def occupied_scalar(image, pos):
    """occupancy of one position read straight from the image bytes"""
    c = (pos[0] >> 20) + 16 * (pos[1] >> 20) + 256 * (pos[2] >> 20)
    f = ((pos[0] >> 18) & 3) + 4 * ((pos[1] >> 18) & 3) + 16 * ((pos[2] >> 18) & 3)
    word = int.from_bytes(image[ftb_model.FINE_OFFSET + 8 * c:ftb_model.FINE_OFFSET + 8 * c + 8],
                          "little")
    return bool(image[c // 8] >> (c % 8) & 1) and bool(word >> f & 1)


def march_scalar(config, image, rays, ray):
    """(k, contact) of the samples of one hit ray, grid point by grid point"""
    out = []
    previous = False
    t_near, t_far = int(rays["t_near"][ray]), int(rays["t_far"][ray])
    k = 0
    while t_near + k * config.dt <= t_far:
        t = t_near + k * config.dt
        pos = [min(max((config.trans[i] << 5) + ((t * int(rays["dir"][i][ray])) >> 17), 0),
                   (1 << 24) - 1) for i in range(3)]
        occupied = occupied_scalar(image, pos)
        if occupied:
            out.append((k, k == 0 or not previous))
        previous = occupied
        k += 1
    return out


def scalar_slab(config, box, rays, ray):
    """(hit, t_near, t_far) of one ray by the slab pseudo-code"""
    lo_cell, hi_cell = box
    t_near, t_far, hit = 0, ftb_model.T_MAX, True
    for i in range(3):
        d, o = int(rays["dir"][i][ray]), config.trans[i]
        box_lo, box_hi = lo_cell[i] << 15, (hi_cell[i] + 1) << 15
        if abs(d) < (1 << 10):
            hit = hit and box_lo <= o < box_hi
            continue
        inv = ftb_model.recip(d)
        ta, tb = (box_lo - o) * inv, (box_hi - o) * inv
        t_near = max(t_near, -((-min(ta, tb)) >> 16))
        t_far = min(t_far, max(ta, tb) >> 16)
    return hit and t_near <= t_far, t_near, t_far


class FrameTest(unittest.TestCase):
    def test_miss_gives_background(self):
        writes = camera((0.5, 0.5, -1.0), -1) + [("BG_RG", 0x4000 | (0xFFFF << 16)),
                                                   ("BG_B", 0x0100)]
        config = program(writes).start_frame()
        frame = ftb_model.render(config, ftb_model.Scene(grid_image(FULL)))
        self.assertEqual(frame.counts["hits"], 0)
        self.assertEqual(frame.counts["composited"], 0)
        expected = [0x3800, 0x3C00, h(2.0 ** -7), 0]
        self.assertTrue(np.all(frame.rgba == np.array(expected)))
        self.assertTrue(np.all(frame.depth == 0))

    def test_empty_grid_misses(self):
        writes = camera((0.5, 0.5, -1.0)) + [("BG_B", 0x2000)]
        config = program(writes).start_frame()
        frame = ftb_model.render(config, ftb_model.Scene(b""))
        self.assertIsNone(ftb_model.Scene(b"").box)
        self.assertEqual(frame.counts["hits"], 0)
        self.assertEqual(frame.counts["segments"], 0)
        self.assertTrue(np.all(frame.rgba == np.array([0, 0, 0x3400, 0])))

    def test_axis_ray(self):
        writes = camera((0.5, 0.5, -1.0)) + [("DT", 0x8000)]
        config = program(writes).start_frame()
        scene_full = ftb_model.Scene(grid_image(FULL))
        self.assertEqual(scene_full.box, ([0, 0, 0], [15, 15, 15]))
        rays = ftb_model.generate_rays(config, scene_full.box)
        centre = 15 * 32 + 15
        self.assertTrue(rays["hit"][centre])
        self.assertLessEqual(abs(int(rays["t_near"][centre]) - (1 << 19)), 2)
        self.assertLessEqual(abs(int(rays["t_far"][centre]) - (1 << 20)), 2)
        self.assertLessEqual(abs(int(rays["dir"][2][centre]) - (1 << 22)), 1 << 8)
        self.assertEqual(int(rays["dir"][0][centre]), 0)
        self.assertEqual(frame_rays(config, scene_full), 1024)

    def test_full_grid_is_uniform_marching(self):
        writes = camera((0.3, 0.6, -0.8)) + [("DT", 0x3000)]
        config = program(writes).start_frame()
        scene_full = ftb_model.Scene(grid_image(FULL))
        frame = ftb_model.render(config, scene_full, keep=True)
        rays, samples = frame.rays, frame.samples
        # the unit box slab test of the first build, written again here
        t_near = np.zeros(1024, dtype=np.int64)
        t_far = np.full(1024, ftb_model.T_MAX, dtype=np.int64)
        for i in range(3):
            inv = ftb_model.vrecip(np.where(rays["inv"][i] == 0, 1 << 22, rays["dir"][i]))
            o = config.trans[i]
            ta, tb = (0 - o) * inv, ((1 << 19) - o) * inv
            parallel = rays["inv"][i] == 0
            t_near = np.where(parallel, t_near, np.maximum(t_near, -((-np.minimum(ta, tb)) >> 16)))
            t_far = np.where(parallel, t_far, np.minimum(t_far, np.maximum(ta, tb) >> 16))
        hit = rays["hit"]
        self.assertTrue(np.array_equal(hit, t_near <= t_far))
        self.assertTrue(np.array_equal(rays["t_near"][hit], t_near[hit]))
        self.assertTrue(np.array_equal(rays["t_far"][hit], t_far[hit]))
        uniform = (t_far[hit] - t_near[hit]) // config.dt + 1
        self.assertTrue(np.array_equal(samples["count"], uniform))
        expected_k = np.concatenate([np.arange(n) for n in uniform])
        self.assertTrue(np.array_equal(samples["k"], expected_k))
        self.assertTrue(np.array_equal(samples["contact"], expected_k == 0))
        self.assertEqual(frame.counts["composited"], int(uniform.sum()))

    def test_one_fine_cell(self):
        cell = (21, 30, 40)
        image = grid_image(fine_cells=[cell])
        writes = camera((0.35, 0.48, -0.3)) + [("DT", 0x0400), ("INV_FX", 1 << 17),
                                                ("INV_FY", 1 << 17)]
        config = program(writes).start_frame()
        scene_one = ftb_model.Scene(image)
        self.assertEqual(scene_one.box, ([5, 7, 10], [5, 7, 10]))
        frame = ftb_model.render(config, scene_one, keep=True)
        samples = frame.samples
        self.assertGreater(len(samples["t"]), 50)
        self.assertTrue(np.all((samples["pos"] >> 18) == np.array(cell)[:, None]))
        rng = np.random.default_rng(5)
        hit_index = samples["hit_index"]
        self.assertGreater(len(hit_index), 20)
        for where in rng.choice(len(hit_index), 20, replace=False):
            first, n = int(samples["offset"][where]), int(samples["count"][where])
            got = list(zip(samples["k"][first:first + n].tolist(),
                           samples["contact"][first:first + n].tolist()))
            self.assertEqual(got, march_scalar(config, image, frame.rays, hit_index[where]))

    def test_box_clipping(self):
        cells = [(x, y, z) for x in range(5, 10) for y in range(3, 5) for z in range(7, 13)]
        image = grid_image(cells, fine_cells=[(0, 0, 0)])
        scene_box = ftb_model.Scene(image)
        self.assertEqual(scene_box.box, ([0, 0, 0], [9, 4, 12]))
        image = grid_image(cells)
        scene_box = ftb_model.Scene(image)
        self.assertEqual(scene_box.box, ([5, 3, 7], [9, 4, 12]))
        writes = camera((0.45, 0.25, -0.6)) + [("DT", 0x0800)]
        config = program(writes).start_frame()
        frame = ftb_model.render(config, scene_box, keep=True)
        rays, samples = frame.rays, frame.samples
        self.assertGreater(int(rays["hit"].sum()), 50)
        self.assertGreater(int((~rays["hit"]).sum()), 20)
        for ray in range(0, 1024, 7):
            hit, t_near, t_far = scalar_slab(config, scene_box.box, rays, ray)
            self.assertEqual(bool(rays["hit"][ray]), hit, ray)
            if hit:
                self.assertEqual((int(rays["t_near"][ray]), int(rays["t_far"][ray])),
                                 (t_near, t_far))
        # every sample lies in the box, while a grid point at either end can fall
        # just outside it because the reciprocal is approximate
        for i, (lo, hi) in enumerate(zip(*scene_box.box)):
            self.assertTrue(np.all(samples["pos"][i] >> 20 >= lo))
            self.assertTrue(np.all(samples["pos"][i] >> 20 <= hi))
        self.assertEqual(frame.counts["composited"], frame.counts["occupied"])
        self.assertGreater(frame.counts["occupied"], 0.98 * frame.counts["grid_points"])

    def test_parallel_axis_outside_box(self):
        # identity pose from below the box in x: the centre column is parallel in x
        cells = [(x, y, z) for x in range(4, 8) for y in range(16) for z in range(16)]
        config = program(camera((0.1, 0.5, -1.0))).start_frame()
        rays = ftb_model.generate_rays(config, ftb_model.Scene(grid_image(cells)).box)
        centre = 15 * 32 + 15
        self.assertEqual(int(rays["inv"][0][centre]), 0)
        self.assertFalse(rays["hit"][centre])
        rays = ftb_model.generate_rays(config, ftb_model.Scene(grid_image(FULL)).box)
        self.assertTrue(rays["hit"][centre])

    def test_threshold_above_one_terminates_at_first_sample(self):
        image, writes = scene.build("small")
        registers = ftb_model.Registers()
        for offset, value in writes:
            registers.write(offset, value)
        registers.load_scene()
        registers.write(ftb_model.OFFSETS["T_THRESH"], 0x800001)
        frame = ftb_model.render(registers.start_frame(), ftb_model.Scene(image), keep=True)
        count = frame.samples["count"]
        self.assertTrue(np.array_equal(frame.acc["used"], np.minimum(count, 1)))
        self.assertTrue(np.array_equal(frame.acc["terminated"], count > 0))
        self.assertEqual(frame.counts["terminated"], int(np.count_nonzero(count)))

    def test_threshold_zero_never_terminates(self):
        image, writes = scene.build("term_inf")
        registers = ftb_model.Registers()
        for offset, value in writes:
            registers.write(offset, value)
        registers.load_scene()
        registers.write(ftb_model.OFFSETS["T_THRESH"], 0)
        frame = ftb_model.render(registers.start_frame(), ftb_model.Scene(image), keep=True)
        self.assertEqual(frame.counts["terminated"], 0)
        self.assertEqual(frame.counts["composited"], frame.counts["occupied"])
        # every hit ray that samples the opaque ball ends at T = 0
        sampled = frame.samples["count"] > 0
        self.assertTrue(np.all(frame.acc["trans"][sampled] == 0))

    def test_termination_stops_compositing(self):
        frame = render_case("small")
        acc, samples = frame.acc, frame.samples
        self.assertGreater(int(acc["terminated"].sum()), 10)
        for ray in np.nonzero(acc["terminated"])[0][:50]:
            first, used = int(samples["offset"][ray]), int(acc["used"][ray])
            after = acc["trans_after"][first:first + used]
            self.assertLess(int(after[-1]), frame.config.t_thresh)
            self.assertTrue(np.all(after[:-1] >= frame.config.t_thresh))
            self.assertTrue(np.all(acc["trans_after"][first + used:first + int(samples["count"][ray])] == -1))

    def test_segments_follow_table(self):
        # zero features give sigma 0, so T stays 1 and every later segment is of band 0
        writes = camera((0.3, 0.6, -0.8)) + [("DT", 0x1000), ("SEG_TABLE0", 0x00005432),
                                              ("SEG_TABLE1", 0), ("CONTACT", 0)]
        config = program(writes).start_frame()
        frame = ftb_model.render(config, ftb_model.Scene(grid_image(FULL)), keep=True)
        expected = {}
        for count in frame.samples["count"].tolist():
            for length in [5, 3, 4] + [5] * count:
                if count <= 0:
                    break
                n = min(length, count)
                expected[str(n)] = expected.get(str(n), 0) + 1
                count -= n
        self.assertEqual(frame.counts["segment_samples"], expected)
        self.assertGreater(expected["5"], frame.counts["hits"])

    def test_segment_cutting(self):
        # one ray of 13 samples, contact at 0, 5 and 11, last sample on the last grid point
        contact = np.zeros(13, dtype=bool)
        contact[[0, 5, 11]] = True
        last = np.zeros(13, dtype=bool)
        last[12] = True
        samples = {"count": np.array([13]), "offset": np.array([0]), "contact": contact,
                   "last": last}
        acc = {"terminated": np.array([False]), "used": np.array([13]),
               "trans_after": np.full(13, ONE)}
        config = type("Config", (), {})()
        config.segment_length = lambda entry: [7, 8, 8, 6, 2, 8, 8, 8, 3, 3, 3, 3, 1, 1, 1, 1][entry]
        config.contact = 2
        # Entry 3 gives 6 and the contact at 0 closes after 2. Entry 0 gives 7 and the
        # contact at index 3 (sample 5) closes after 5. Entry 0 again and the contact
        # at sample 11 closes after sample 12.
        histogram, _where = ftb_model.segments(config, samples, acc)
        self.assertEqual({n: int(c) for n, c in enumerate(histogram) if c}, {2: 1, 5: 1, 6: 1})
        # the marcher looks past a full segment, so no segment of n = 0 follows
        last[12] = False
        histogram, _where = ftb_model.segments(config, samples, acc)
        self.assertEqual({n: int(c) for n, c in enumerate(histogram) if c}, {2: 1, 5: 1, 6: 1})
        # a segment that runs out of grid points before its length ends the ray
        samples["count"] = np.array([4])
        histogram, _where = ftb_model.segments(config, samples, acc)
        self.assertEqual({n: int(c) for n, c in enumerate(histogram) if c}, {2: 2})
        samples["count"] = np.array([13])
        # band 3 after a dark sample, no contact: entries 12 to 15
        config.contact = 0
        acc["trans_after"] = np.full(13, 0x100000)
        last[12] = True
        histogram, _where = ftb_model.segments(config, samples, acc)
        self.assertEqual({n: int(c) for n, c in enumerate(histogram) if c}, {1: 7, 6: 1})

    def test_policy_does_not_change_the_image(self):
        image, writes = scene.build("small")
        frames = []
        for extra in ((), (("SEG_TABLE0", 0x12345678), ("SEG_TABLE1", 0x0F9A3C21), ("CONTACT", 7)),
                      (("SEG_TABLE0", 0x11111111), ("SEG_TABLE1", 0x11111111), ("CONTACT", 0))):
            registers = ftb_model.Registers()
            for offset, value in writes:
                registers.write(offset, value)
            for name, value in extra:
                registers.write(ftb_model.OFFSETS[name], value)
            registers.load_scene()
            frames.append(ftb_model.render(registers.start_frame(), ftb_model.Scene(image)))
        for frame in frames[1:]:
            self.assertTrue(np.array_equal(frame.rgba, frames[0].rgba))
            self.assertTrue(np.array_equal(frame.depth, frames[0].depth))
            self.assertEqual(frame.counts["composited"], frames[0].counts["composited"])
        self.assertNotEqual(frames[1].counts["segments"], frames[0].counts["segments"])

def fov_config(tiles, gaze=(0, 0), radii=(0, 0), enable=1, extra=()):
    width, height = tiles
    writes = [("IMG_TILES", width | (height << 8))] + scene.fov_registers(gaze, radii, enable)
    return program(writes + list(extra)).start_frame()


def rates_of(tiles, gaze, radii, enable=1):
    return ftb_model.region_rates(fov_config(tiles, gaze, radii, enable))


def build_registers(name, extra=()):
    image, writes = scene.build(name)
    registers = ftb_model.Registers()
    for offset, value in writes:
        assert not registers.write(offset, value)
    for name_, value in extra:
        assert not registers.write(ftb_model.OFFSETS[name_], value)
    registers.load_scene()
    return image, registers


def render_with(name, extra=()):
    image, registers = build_registers(name, extra)
    return ftb_model.render(registers.start_frame(), ftb_model.Scene(image), keep=True)


class FoveationRateTest(unittest.TestCase):
    def test_nearest_point_at_r1(self):
        # region (0, 0) spans pixels 0 to 63, the gaze lies 20 to its left
        self.assertEqual(rates_of((4, 4), (-20, 30), (20, 1000))[0][0], 1)
        self.assertEqual(rates_of((4, 4), (-21, 30), (20, 1000))[0][0], 2)
        # d2 = 20^2 + 1, one unit of d2 beyond R1
        self.assertEqual(rates_of((4, 8), (-20, 64), (20, 1000))[0][0], 2)
        self.assertEqual(rates_of((4, 8), (-20, 64), (20, 1000))[1][0], 1)
        # 3 4 5 on the diagonal from the corner (63, 63)
        self.assertEqual(rates_of((8, 8), (66, 67), (5, 5))[0][0], 1)
        self.assertEqual(rates_of((8, 8), (66, 67), (4, 5))[0][0], 2)

    def test_nearest_point_at_r2(self):
        self.assertEqual(rates_of((8, 4), (150, 10), (0, 87))[0][0], 2)
        self.assertEqual(rates_of((8, 4), (151, 10), (0, 87))[0][0], 4)
        self.assertEqual(rates_of((8, 8), (150, 64), (0, 87))[0][0], 4)
        self.assertEqual(rates_of((8, 8), (150, 64), (0, 87))[1][0], 2)
        self.assertEqual(rates_of((8, 8), (150, 64), (23, 87))[1][1], 1)
        self.assertEqual(rates_of((8, 8), (150, 64), (22, 87))[1][1], 2)

    def test_exact_case_layout(self):
        # R1^2, R1^2 + 1, R2^2 and R2^2 + 1 in one walk
        config = render_case_config("fov_exact")
        self.assertEqual(config.gaze, (-20, 64))
        self.assertEqual(ftb_model.region_rates(config), [[2, 4], [1, 2]])

    def test_zero_radii(self):
        rates = rates_of((8, 8), (63, 10), (0, 0))
        self.assertEqual(rates, [[1, 4], [4, 4]])
        rates = rates_of((8, 8), (64, 64), (0, 0))
        self.assertEqual(rates, [[4, 4], [4, 1]])

    def test_r2_below_r1(self):
        rng = np.random.default_rng(3)
        for _ in range(200):
            gaze = tuple(int(g) for g in rng.integers(-300, 600, size=2))
            r2 = int(rng.integers(0, 200))
            r1 = r2 + int(rng.integers(1, 200))
            rates = rates_of((16, 16), gaze, (r1, r2))
            self.assertNotIn(2, sum(rates, []))
        self.assertEqual(rates_of((8, 8), (20, 20), (50, 20)), [[1, 1], [1, 4]])

    def test_far_gaze(self):
        for gaze in ((-32768, -32768), (32767, 32767), (-32768, 32767)):
            self.assertEqual(sum(rates_of((16, 16), gaze, (1000, 30000)), []), [4] * 16)
            # 65535^2 still fits the 32-bit square and exceeds every d2 here
            self.assertEqual(sum(rates_of((16, 16), gaze, (0, 65535)), []), [2] * 16)
        # read as unsigned, this gaze would lie 32641 pixels from region (1, 1)
        self.assertEqual(rates_of((8, 8), (-32768, -32768), (1000, 46340)), [[4, 4], [4, 4]])
        self.assertEqual(rates_of((8, 8), (32768 - 63, 32768 - 63), (1000, 46340))[1][1], 2)

    def test_gaze_at_corner(self):
        self.assertEqual(rates_of((8, 8), (127, 127), (40, 70)), [[4, 2], [2, 1]])
        self.assertEqual(rates_of((8, 8), (0, 0), (0, 0)), [[1, 4], [4, 4]])
        # just outside the top-left corner, d2 = 2
        self.assertEqual(rates_of((8, 8), (-1, -1), (1, 2))[0][0], 2)

    def test_gaze_inside(self):
        for gaze in ((64, 64), (127, 64), (100, 127)):
            self.assertEqual(rates_of((8, 8), gaze, (0, 0))[1][1], 1)
        # the rectangle is the whole region, also where the image edge cuts it
        rates = rates_of((17, 13), (300, 250), (0, 0))
        self.assertEqual(rates[3][4], 1)
        self.assertEqual(sum(rates, []).count(1), 1)

    def test_enable_clear(self):
        self.assertEqual(rates_of((8, 8), (-3000, 5000), (0, 0), enable=0), [[1, 1], [1, 1]])

    def test_float_model_layout(self):
        # the float64 model takes its rates from the real distance and fills pixels on its own
        rng = np.random.default_rng(7)
        configs = [fov_config((17, 13), (230, 170), (10, 70)), fov_config((8, 8), (-20, 64), (20, 84)),
                   fov_config((8, 8), (20, 20), (50, 20)), fov_config((5, 3), (0, 0), (0, 0), 0)]
        for _ in range(30):
            gaze = tuple(int(g) for g in rng.integers(-200, 500, size=2))
            radii = tuple(int(r) for r in rng.integers(0, 300, size=2))
            tiles = tuple(int(t) for t in rng.integers(1, 24, size=2))
            configs.append(fov_config(tiles, gaze, radii))
        for config in configs:
            ours, theirs = ftb_model.pixel_blocks(config), ftb_float.blocks_of(config)
            for key in ("x0", "y0", "rate", "source"):
                self.assertTrue(np.array_equal(ours[key], theirs[key]), key)


def render_case_config(name):
    return build_registers(name)[1].start_frame()


def expected_walk_rays(config):
    """inside rays from the clipped area of every region"""
    total = 0
    for ry, row in enumerate(ftb_model.region_rates(config)):
        for rx, r in enumerate(row):
            width = min(64, 16 * config.width - 64 * rx)
            height = min(64, 16 * config.height - 64 * ry)
            total += width * height // (r * r)
    return total


class WalkTest(unittest.TestCase):
    def test_walk_order_17x13(self):
        config = fov_config((17, 13), (230, 170), (10, 70))
        self.assertEqual(ftb_model.region_rates(config),
                         [[4, 4, 4, 4, 4], [4, 4, 2, 2, 2], [4, 4, 2, 1, 2], [4, 4, 2, 2, 2]])
        tiles = ftb_model.work_tiles(config)
        self.assertEqual(tiles[:7], [(0, 0, 4), (4, 0, 4), (8, 0, 4), (12, 0, 4), (16, 0, 4),
                                     (0, 4, 4), (4, 4, 4)])
        # region (2, 1) at rate 2, then the partial region (4, 1) loses its right column
        self.assertEqual(tiles[7:15], [(8, 4, 2), (10, 4, 2), (8, 6, 2), (10, 6, 2),
                                       (12, 4, 2), (14, 4, 2), (12, 6, 2), (14, 6, 2)])
        self.assertEqual(tiles[15:17], [(16, 4, 2), (16, 6, 2)])
        rate_one = [tile for tile in tiles if tile[2] == 1]
        self.assertEqual(rate_one, [(12 + i, 8 + j, 1) for j in range(4) for i in range(4)])
        # the bottom row keeps only its top work tiles
        self.assertEqual(tiles[-7:], [(0, 12, 4), (4, 12, 4), (8, 12, 2), (10, 12, 2),
                                      (12, 12, 2), (14, 12, 2), (16, 12, 2)])
        self.assertEqual(len(tiles), 48)
        self.assertTrue(all(tx < 17 and ty < 13 for tx, ty, _r in tiles))
        self.assertEqual(ftb_model.output_tiles(config, 16, 4, 2), [(16, 4), (16, 5)])
        self.assertEqual(ftb_model.output_tiles(config, 16, 12, 4), [(16, 12)])
        self.assertEqual(ftb_model.output_tiles(config, 8, 12, 2), [(8, 12), (9, 12)])

    def test_full_rate_walk_goes_by_region(self):
        tiles = ftb_model.work_tiles(fov_config((17, 13), enable=0))
        self.assertEqual(len(tiles), 221)
        self.assertEqual(tiles[:5], [(0, 0, 1), (1, 0, 1), (2, 0, 1), (3, 0, 1), (0, 1, 1)])
        self.assertEqual(tiles[16], (4, 0, 1))
        self.assertEqual(tiles[64], (16, 0, 1))
        self.assertEqual(tiles[65], (16, 1, 1))
        self.assertEqual(tiles[-1], (16, 12, 1))

    def test_every_output_tile_once(self):
        rng = np.random.default_rng(9)
        configs = [render_case_config(name) for name in scene.FOVEATION]
        for _ in range(40):
            tiles = tuple(int(t) for t in rng.integers(1, 30, size=2))
            gaze = tuple(int(g) for g in rng.integers(-100, 500, size=2))
            radii = tuple(int(r) for r in rng.integers(0, 200, size=2))
            configs.append(fov_config(tiles, gaze, radii))
        for config in configs:
            written = []
            for tx, ty, r in ftb_model.work_tiles(config):
                written += ftb_model.output_tiles(config, tx, ty, r)
            everything = [(tx, ty) for ty in range(config.height) for tx in range(config.width)]
            self.assertEqual(sorted(written, key=lambda t: (t[1], t[0])), everything)
            counts = ftb_model.walk_counts(config)
            self.assertEqual(counts["tiles"], config.width * config.height)
            self.assertEqual(counts["inside"], expected_walk_rays(config))
            self.assertEqual(len(ftb_model.pixel_blocks(config)["x0"]), counts["inside"])

    def test_outside_rays(self):
        config = fov_config((17, 13), (230, 170), (10, 70))
        counts = ftb_model.walk_counts(config)
        # right column 192 + 2 x 256 + 192, bottom row 192 + 192 + 256 + 256
        self.assertEqual(counts["outside"], 1792)
        self.assertEqual(counts["inside"], 256 * 48 - 1792)
        full = ftb_model.walk_counts(fov_config((17, 13), enable=0))
        self.assertEqual((full["outside"], full["inside"]), (0, 221 * 256))
        # no work tile is cut with whole regions
        self.assertEqual(ftb_model.walk_counts(fov_config((8, 8), (-20, 64), (20, 84)))["outside"], 0)

    def test_empty_image(self):
        config = fov_config((0, 5), (10, 10), (0, 0))
        self.assertEqual(ftb_model.walk_counts(config), {"work_tiles": 0, "inside": 0, "outside": 0,
                                                        "tiles": 0})


class FoveatedFrameTest(unittest.TestCase):
    def test_block_centers(self):
        # a block of rate r has the ray of the full-rate pixel at its top left with the
        # principal point moved back by 8 (r - 1) sixteenths on each axis
        frame = render_with("fov_corner")
        config = frame.config
        self.assertEqual(ftb_model.region_rates(config), [[4, 2], [2, 1]])
        cx, cy = config.cx, config.cy
        rows, cols = 16 * config.height, 16 * config.width
        for r in (1, 2, 4):
            shift = 8 * (r - 1)
            full = render_with("fov_small_off", [("PRINCIPAL", (cx - shift) | ((cy - shift) << 16))])
            for ry in range(2):
                for rx in range(2):
                    if ftb_model.region_rates(config)[ry][rx] != r:
                        continue
                    y, x = np.meshgrid(np.arange(64 * ry, 64 * ry + 64), np.arange(64 * rx, 64 * rx + 64),
                                       indexing="ij")
                    pixel = (y * cols + x).ravel()
                    block = ((y - y % r) * cols + (x - x % r)).ravel()
                    self.assertTrue(np.array_equal(frame.rgba[pixel], full.rgba[block]), r)
                    self.assertTrue(np.array_equal(frame.depth[pixel], full.depth[block]), r)
        self.assertEqual(len(frame.rgba), rows * cols)

    def test_rate_one_regions_match_full_rate(self):
        fov = render_with("fov_content")
        full = render_case("content")
        rates = np.array(ftb_model.region_rates(fov.config))
        y, x = np.divmod(np.arange(256 * 256), 256)
        one = rates[y >> 6, x >> 6] == 1
        self.assertGreater(int(one.sum()), 4 * 4096)
        self.assertTrue(np.array_equal(fov.rgba[one], full.rgba[one]))
        self.assertTrue(np.array_equal(fov.depth[one], full.depth[one]))
        self.assertFalse(np.array_equal(fov.rgba[~one], full.rgba[~one]))
        self.assertEqual(fov.counts["rays"], expected_walk_rays(fov.config))
        self.assertLess(fov.counts["composited"], full.counts["composited"])

    def test_r1_covering_the_image_is_full_rate(self):
        fov = render_with("fov_content_r1all")
        full = render_case("content")
        self.assertEqual(sum(ftb_model.region_rates(fov.config), []), [1] * 16)
        self.assertEqual(fov.rgba_surface(), full.rgba_surface())
        self.assertEqual(fov.depth_surface(), full.depth_surface())
        self.assertEqual(fov.counts, full.counts)
        # the same on the small scene, against ENABLE clear
        fov = render_with("fov_small_off", [("FOV_CTRL", 1), ("FOV_GAZE", 0), ("FOV_RADII", 200)])
        off = render_with("fov_small_off")
        self.assertEqual(fov.rgba_surface(), off.rgba_surface())
        self.assertEqual(fov.depth_surface(), off.depth_surface())

    def test_enable_clear_ignores_gaze(self):
        off = render_with("fov_small_off")
        plain = render_with("fov_small_off", [("FOV_GAZE", 0), ("FOV_RADII", 0)])
        self.assertEqual(off.rgba_surface(), plain.rgba_surface())
        self.assertEqual(off.counts["rays"], 128 * 128)

    def test_block_fills_its_pixels(self):
        frame = render_with("fov_odd")
        config = frame.config
        cols = 16 * config.width
        blocks = frame.blocks
        for tx, ty, r in ftb_model.work_tiles(config):
            for otx, oty in ftb_model.output_tiles(config, tx, ty, r):
                i, j = otx - tx, oty - ty
                y, x = np.meshgrid(np.arange(16), np.arange(16), indexing="ij")
                bx, by = (16 * i + x) // r, (16 * j + y) // r
                pixel = ((16 * oty + y) * cols + 16 * otx + x).ravel()
                x0, y0 = (16 * tx + r * bx).ravel(), (16 * ty + r * by).ravel()
                source = blocks["source"][pixel]
                self.assertTrue(np.array_equal(blocks["x0"][source], x0))
                self.assertTrue(np.array_equal(blocks["y0"][source], y0))
                self.assertTrue(np.all(blocks["rate"][source] == r))
        self.assertEqual(frame.counts["rays"], len(blocks["x0"]))

    def test_counts(self):
        expected = {
            "fov_content": (27904, 0, 109), "fov_content_r1all": (65536, 0, 256),
            "fov_small_off": (16384, 0, 64), "fov_corner": (6400, 0, 25), "fov_far": (1024, 0, 4),
            "fov_zero": (4864, 0, 19), "fov_r2_below": (12544, 0, 49), "fov_exact": (6400, 0, 25),
            "fov_odd": (10496, 1792, 48), "fov_empty_720": (251328, 4416, 999),
            "fov_gaze_b": (10240, 0, 40), "fov_radii_b": (7168, 0, 28),
        }
        self.assertEqual(sorted(expected), sorted(scene.FOVEATION))
        for name, (rays, outside, work_tiles) in expected.items():
            frame = render_with(name) if name in ("fov_far", "fov_empty_720") else None
            config = render_case_config(name)
            walk = ftb_model.walk_counts(config)
            self.assertEqual((walk["inside"], walk["outside"], walk["work_tiles"]),
                             (rays, outside, work_tiles), name)
            self.assertEqual(walk["inside"], expected_walk_rays(config), name)
            self.assertEqual(walk["tiles"], config.width * config.height, name)
            if frame is not None:
                self.assertEqual(frame.counts["rays"], rays, name)
                self.assertEqual(frame.counts["hits"] + frame.counts["misses"], rays, name)
                self.assertEqual(frame.counts["tiles"], config.width * config.height, name)


def frame_rays(config, scene_image):
    return ftb_model.render(config, scene_image).counts["rays"]


class RegisterTest(unittest.TestCase):
    def test_reset_and_access(self):
        registers = ftb_model.Registers()
        self.assertEqual(registers.read(0x000), (0x46544205, False))
        self.assertEqual(registers.read(0x0C4), (22 | (1 << 16) | (0x3C00 << 17), False))
        self.assertEqual(registers.read(0x0C8), (30 | (0x3C00 << 17), False))
        self.assertEqual(registers.read(0x064), (0x400000, False))
        self.assertEqual(registers.read(0x084), (0x13578882, False))
        self.assertEqual(registers.read(0x098), (0x86428318, False))
        self.assertEqual(registers.read(0x09C), (0x7, False))
        for offset in list(range(0x100, 0x170, 4)) + [0x200 + 0x20 * k + 4 * i
                                                         for k in range(4) for i in range(6)]:
            self.assertEqual(registers.read(offset), (0, False))
            self.assertTrue(registers.write(offset, 1))
        self.assertEqual(ftb_model.OFFSETS["PERF_BINS_EARLY"], 0x15C)
        self.assertEqual(ftb_model.OFFSETS["PERF_HINT_SKIPPED"], 0x164)
        for offset in (0x170, 0x218, 0x21C, 0x280, 0x19C, 0x1A0):
            self.assertEqual(registers.read(offset), (0, True), hex(offset))
        self.assertTrue(registers.write(0x000, 1))
        self.assertTrue(registers.write(0x022, 1))
        self.assertFalse(registers.write(0x020, 0xFFFFFFFF))
        self.assertEqual(registers.read(0x020)[0], 0xFFFFF000)
        self.assertFalse(registers.write(0x0C0, 0xFFFFFFFF, strobe=0x5))
        self.assertEqual(registers.read(0x0C0)[0], 0x78FF00FF)
        self.assertFalse(registers.write(0x0C0, 0xFFFFFFFF))
        self.assertEqual(registers.read(0x0C0)[0], 0xFFFF8FFF)
        self.assertFalse(registers.write(0x00C, 0xFFFFFFFF))
        self.assertFalse(registers.write(0x010, 0xFFFFFFFF))
        self.assertEqual(registers.read(0x010)[0], 0xFFFF)
        self.assertFalse(registers.write(0x09C, 0xFFFFFFFF))
        self.assertEqual(registers.read(0x09C)[0], 0xFFFF007F)
        self.assertFalse(registers.write(0x004, 1))
        self.assertEqual(registers.read(0x004), (0, False))

    def test_queue_registers(self):
        registers = ftb_model.Registers()
        self.assertFalse(registers.write(0x184, 0xFFFFFFFF))
        self.assertEqual(registers.read(0x184)[0], 0xFFFFFF00)
        # the ring indices never exceed DQ_SIZE
        self.assertTrue(registers.write(0x190, 1))
        self.assertFalse(registers.write(0x18C, 7))
        self.assertFalse(registers.write(0x190, 7))
        self.assertTrue(registers.write(0x194, 8))
        self.assertFalse(registers.write(0x194, 3))
        self.assertTrue(registers.write(0x18C, 6))
        self.assertFalse(registers.write(0x18C, 0x107, strobe=0x2))
        self.assertEqual(registers.read(0x18C)[0], 7)
        self.assertFalse(registers.write(0x190, 0))
        self.assertFalse(registers.write(0x194, 0))
        for offset in (0x188, 0x18C, 0x190, 0x194):
            self.assertFalse(registers.write(offset, 0xFFFF))
            self.assertEqual(registers.read(offset)[0], 0xFF)
        registers.write(0x194, 0x12)
        registers.write(0x190, 0x12)
        self.assertFalse(registers.write(0x180, 0xFB))
        self.assertEqual(registers.read(0x180)[0], 0xB)
        for offset in ftb_model.QUEUE_LOCKED:
            before = registers.read(offset)[0]
            self.assertTrue(registers.write(offset, 0))
            self.assertEqual(registers.read(offset)[0], before)
        self.assertFalse(registers.write(0x190, 0x12))
        registers.scene_valid = True
        self.assertIsNone(registers.start_frame())
        self.assertEqual(registers.read(0x00C)[0], ftb_model.IRQ_ERR_QUEUE_BUSY)
        registers.write(0x180, 0)
        self.assertFalse(registers.write(0x18C, 0x30))
        registers.frame_busy = True
        self.assertTrue(registers.write(0x18C, 0x40))
        self.assertEqual(registers.read(0x18C)[0], 0x30)

    def test_frame_start_checks(self):
        registers = ftb_model.Registers()
        self.assertIsNone(registers.start_frame())
        self.assertEqual(registers.read(0x00C)[0], 1 << 5)
        registers.write(0x00C, 1 << 5)
        registers.load_scene()
        for value, accepted in ((0x47FFFF, True), (0x480000, False),
                                (0xC00000, True), (0xBFFFFF, False)):
            registers.write(0x05C, value)
            self.assertEqual(registers.start_frame() is not None, accepted, hex(value))

    def test_foveation_registers(self):
        registers = ftb_model.Registers()
        for offset in (0x0B0, 0x0B4, 0x0B8):
            self.assertEqual(registers.read(offset), (0, False))
        self.assertFalse(registers.write(0x0B0, 0xFFFFFFFF))
        self.assertEqual(registers.read(0x0B0)[0], 1)
        self.assertFalse(registers.write(0x0B4, 0x8000FFEC))
        self.assertFalse(registers.write(0x0B8, 0xFFFF0014))
        self.assertFalse(registers.write(0x0B8, 0x00000000, strobe=0x1))
        self.assertEqual(registers.read(0x0B8)[0], 0xFFFF0000)
        registers.load_scene()
        config = registers.start_frame()
        self.assertTrue(config.fov_enable)
        self.assertEqual(config.gaze, (-20, -32768))
        self.assertEqual(config.radii, (0, 65535))
        # shadowed: a later write applies to the next frame
        registers.write(0x0B0, 0)
        registers.write(0x0B4, 0x00400030)
        self.assertTrue(config.fov_enable)
        self.assertEqual(config.gaze, (-20, -32768))
        later = registers.start_frame()
        self.assertFalse(later.fov_enable)
        self.assertEqual(later.gaze, (48, 64))

    def test_queue_format_field(self):
        registers = ftb_model.Registers()
        self.assertFalse(registers.write(0x180, 0xFFFFFFFA))
        self.assertEqual(registers.read(0x180)[0], 0xA)
        self.assertFalse(registers.queue_running())
        self.assertFalse(registers.write(0x180, 0x4))
        self.assertEqual(registers.read(0x180)[0], 4)
        # FORMAT 3 is version 3, no value is refused
        self.assertFalse(registers.write(0x180, 0x6))
        self.assertEqual(registers.read(0x180)[0], 6)
        self.assertFalse(registers.write(0x180, 0xFFFFFFFE))
        self.assertEqual(registers.read(0x180)[0], 0xE)

    def test_shadow_copy(self):
        registers = program([("DT", 0x1234), ("SEG_TABLE1", 0x9ABCDEF0), ("CONTACT", 5)])
        config = registers.start_frame()
        registers.write(ftb_model.OFFSETS["DT"], 0x5678)
        self.assertEqual(config.dt, 0x1234)
        self.assertEqual(config.seg_table[8:], [0, 15, 14, 13, 12, 11, 10, 9])
        self.assertEqual(config.seg_table[:8], [2, 8, 8, 8, 7, 5, 3, 1])
        self.assertEqual([config.segment_length(k) for k in (8, 9, 15)], [8, 8, 8])
        self.assertEqual(config.contact, 5)
        self.assertEqual(registers.start_frame().dt, 0x5678)


class MlpTest(unittest.TestCase):
    def features(self, count):
        rng = np.random.default_rng(11)
        raw = rng.integers(0, 65536, size=(count, 32))
        small = fp16.vfrom_float(rng.normal(0.0, 0.6, size=(count, 32)))
        raw[: count // 2] = small[: count // 2]
        controls = [0x7E00, 0x7C00, 0xFC00, h(1024.0), h(1023.5), h(-1024.0), h(-1023.5),
                    h(-512.0), h(-511.75), 0x0001]
        for i, value in enumerate(controls):
            raw[i, 30] = value
            raw[len(controls) + i, 31] = value
        return raw

    def test_vector_form_matches(self):
        raw = self.features(4000)
        vector = mlp.evaluate_array(raw)
        for i in range(len(raw)):
            self.assertEqual(tuple(int(x) for x in vector[i]),
                             mlp.evaluate([int(x) for x in raw[i]]))

    def test_controls(self):
        base = [0] * 32
        for value, sigma in ((0x7E00, fp16.NAN), (h(-1024.0), fp16.NAN),
                             (fp16.POS_INF, fp16.POS_INF), (h(2000.0), fp16.POS_INF),
                             (h(-600.0), 0xBC00), (h(-500.0), 0)):
            features = list(base)
            features[30] = value
            self.assertEqual(mlp.evaluate(features)[0], sigma, hex(value))
        features = list(base)
        features[31] = h(-2000.0)
        self.assertEqual(mlp.evaluate(features)[1:], (0x4000, 0xB800, 0x7C00))
        features[31] = h(2000.0)
        self.assertEqual(mlp.evaluate(features)[1:], (fp16.NAN,) * 3)
        features = list(base)
        features[0] = features[2] = h(1.0)
        self.assertEqual(mlp.evaluate(features), (h(30.0), 0x3800, 0x3800, 0x3800))

    def test_c_function_matches(self):
        with tempfile.TemporaryDirectory() as folder:
            library = os.path.join(folder, "mlp.so")
            subprocess.run(["gcc", "-O2", "-shared", "-fPIC", "-DFTB_MLP_STANDALONE",
                            "-o", library, MLP_C], check=True)
            function = ctypes.CDLL(library).ftb_mlp_eval
            raw = self.features(20000)
            words = (raw[:, 0::2] | (raw[:, 1::2] << 16)).astype(np.uint32)
            vector = mlp.evaluate_array(raw)
            feat = (ctypes.c_uint32 * 16)()
            result = (ctypes.c_uint32 * 2)()
            for i in range(len(raw)):
                feat[:] = [int(w) for w in words[i]]
                function(feat, result)
                expected = vector[i]
                got = (result[0] & 0xFFFF, result[0] >> 16, result[1] & 0xFFFF, result[1] >> 16)
                self.assertEqual(got, tuple(int(x) for x in expected), i)


def render_case(name):
    image, writes = scene.build(name)
    registers = ftb_model.Registers()
    for offset, value in writes:
        registers.write(offset, value)
    registers.load_scene()
    return ftb_model.render(registers.start_frame(), ftb_model.Scene(image), keep=True)


class CaseTest(unittest.TestCase):
    def test_onebrick_stays_in_one_brick(self):
        frame = render_case("onebrick")
        self.assertGreater(frame.counts["hits"], frame.counts["rays"] // 2)
        self.assertTrue(np.all((frame.samples["pos"] >> 22) == 1))
        self.assertGreater(frame.counts["composited"], 5000)
        self.assertGreater(int(np.count_nonzero(frame.result[:, 0] > 0)), 1000)

    def test_specials_reach_every_rule(self):
        frame = render_case("specials")
        sigma, red = frame.result[:, 0], frame.result[:, 1]
        for value in (fp16.POS_INF, fp16.NAN, 0xBC00):
            self.assertGreater(int(np.count_nonzero(sigma == value)), 100, hex(value))
        for value in (fp16.NAN, 0x4000):
            self.assertGreater(int(np.count_nonzero(red == value)), 100, hex(value))

    def test_empty_is_background(self):
        frame = render_case("empty")
        self.assertEqual(frame.counts["hits"], 0)
        self.assertTrue(np.all(frame.rgba == frame.rgba[0]))
        self.assertEqual(int(frame.rgba[0, 3]), 0)

    def test_sparse_skips_most_points(self):
        frame = render_case("sparse")
        self.assertGreater(frame.counts["misses"], frame.counts["hits"])
        self.assertLess(5 * frame.counts["occupied"], frame.counts["grid_points"])
        self.assertGreater(frame.counts["composited"], 200)

    def test_content_terminates(self):
        frame = render_case("small")
        self.assertGreater(frame.counts["terminated"], 20)
        self.assertLess(frame.counts["composited"], frame.counts["occupied"])

    def test_termination_cases(self):
        for name, position in (("term_first", "term_first"), ("term_middle", "term_middle"),
                               ("term_last", "term_last"), ("term_inf", "term_first")):
            counts = render_case(name).counts
            self.assertGreater(counts["terminated"], 300, name)
            self.assertGreater(counts[position], 0.95 * counts["terminated"], name)

    def test_infinite_sigma_terminates_at_once(self):
        frame = render_case("term_inf")
        count, used = frame.samples["count"], frame.acc["used"]
        self.assertTrue(np.array_equal(used, np.minimum(count, 1)))
        self.assertTrue(np.all(frame.acc["trans"][count > 0] == 0))

    def test_nan_sigma_is_empty_space(self):
        frame = render_case("term_nan")
        shaded = frame.result[:, 0] >= 0
        nan = shaded & (frame.result[:, 0] == fp16.NAN)
        self.assertGreater(int(nan.sum()), 1000)
        self.assertTrue(np.all((frame.samples["pos"][0][nan] >> 23) == 0))
        # a NaN sample leaves T as the previous sample of its ray left it
        index = np.nonzero(nan & (frame.acc["trans_after"] >= 0))[0]
        first = frame.samples["offset"][frame.samples["owner"][index]] == index
        before = np.where(first, ONE, frame.acc["trans_after"][np.maximum(index - 1, 0)])
        self.assertGreater(len(index), 1000)
        self.assertTrue(np.array_equal(frame.acc["trans_after"][index], before))
        self.assertGreater(frame.counts["terminated"], 100)


class CaseFileTest(unittest.TestCase):
    def test_miss_case_files(self):
        with tempfile.TemporaryDirectory() as folder:
            summary = run_case.write_case("miss", folder)
            self.assertEqual(summary["hits"], 0)
            with open(os.path.join(folder, "scene.hex")) as handle:
                lines = handle.read().split("\n")[:-1]
            self.assertEqual(len(lines), ftb_model.SCENE_BYTES // 32)
            self.assertTrue(all(len(line) == 64 for line in lines[:100]))
            layout = dict(line.split() for line in open(os.path.join(folder, "layout.txt")))
            tiles = int(layout["tiles_x"], 16) * int(layout["tiles_y"], 16)
            for name, beats in (("expected_rgba.hex", 64), ("expected_depth.hex", 16)):
                with open(os.path.join(folder, name)) as handle:
                    self.assertEqual(len(handle.read().split()), tiles * beats)
            with open(os.path.join(folder, "expected_rgba.hex")) as handle:
                first = bytes.fromhex(handle.readline().strip())[::-1]
            # background 1.0, 0.5, 2^-7 and alpha 0, little-endian
            self.assertEqual(first[:8], bytes([0x00, 0x3C, 0x00, 0x38, 0x00, 0x20, 0, 0]))
            regs = [line.split() for line in open(os.path.join(folder, "regs.txt"))]
            self.assertTrue(all(len(a) == 3 and len(b) == 8 for a, b in regs))


def load_encoder_model():
    """the scalar model of the encoder unit test, written apart from this one"""
    path = os.path.join(HERE, "..", "unit", "encoder", "ftb_model.py")
    spec = importlib.util.spec_from_file_location("encoder_model", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


ENCODER_MODEL = load_encoder_model()


def level_value(res, dense=False, scale=None):
    return scene.level_word(res, dense, scale)


def feature_image(words):
    """a scene image holding (16, 8, 2048) feature words"""
    image = bytearray(ftb_model.SCENE_BYTES)
    table = np.asarray(words, dtype=np.int64).transpose(0, 2, 1).astype("<u4")
    image[ftb_model.FEAT_OFFSET:] = table.tobytes()
    return bytes(image)


def encoder_config(levels, hash_k=scene.HASH_RESET):
    writes = [(f"HASH_K{i}", k) for i, k in enumerate(hash_k)]
    writes += [(f"LEVEL{l}", word) for l, word in enumerate(levels)]
    return program(writes).start_frame()


def random_words(rng):
    """feature words with every byte value and FP16 specials among them"""
    words = rng.integers(0, 1 << 32, size=(16, 8, 2048), dtype=np.int64)
    # most FP16 pairs of moderate size, so that the sums stay informative
    exponents = rng.integers(8, 20, size=words.shape + (2,), dtype=np.int64)
    pairs = (rng.integers(0, 2, size=exponents.shape) << 15) | (exponents << 10) \
        | rng.integers(0, 1024, size=exponents.shape)
    moderate = pairs[..., 0] | (pairs[..., 1] << 16)
    return np.where(rng.random(words.shape) < 0.8, moderate, words)


def edge_positions(rng, count):
    values = [0, 1, 0xFF, 0x100, 0x7FFFFF, 0x800000, 0xFFFF00, (1 << 24) - 2, (1 << 24) - 1]
    pos = rng.integers(0, 1 << 24, size=(3, count), dtype=np.int64)
    picks = rng.random((3, count)) < 0.2
    return np.where(picks, rng.choice(values, size=(3, count)), pos)


class Int8ArithmeticTest(unittest.TestCase):
    def test_int8_conversion(self):
        self.assertEqual(fp16.from_int8(0x80), 0xD800)
        self.assertEqual(fp16.from_int8(0x7F), 0x57F0)
        self.assertEqual(fp16.from_int8(0x00), 0x0000)
        self.assertEqual(fp16.from_int8(0xFF), 0xBC00)
        for byte in range(256):
            value = byte - 256 if byte >= 128 else byte
            self.assertEqual(fp16.to_float(fp16.from_int8(byte)), value)
            self.assertEqual(fp16.from_int8(byte), ENCODER_MODEL.int8_to_fp16(byte), byte)

    def test_mulscale_scale_ends(self):
        # exponent field 1: 128 S 2^-8 lies just below 2^-14 and flushes, 128.125 rounds up to it
        self.assertEqual(fp16.mulscale(h(128.0), 0x07FF), 0x0000)
        self.assertEqual(fp16.mulscale(h(-128.0), 0x07FF), 0x8000)
        self.assertEqual(fp16.mulscale(h(128.125), 0x07FF), 0x0400)
        self.assertEqual(fp16.mulscale(h(-128.125), 0x07FF), 0x8400)
        self.assertEqual(fp16.mulscale(h(256.0), 0x0400), 0x0400)
        self.assertEqual(fp16.mulscale(h(255.875), 0x0400), 0x0000)
        # exponent field 30: 128 times 65504 2^-8 stays finite, twice that overflows
        self.assertEqual(fp16.mulscale(h(128.0), 0x7BFF), h(32752.0))
        self.assertEqual(fp16.mulscale(h(-128.0), 0x7BFF), h(-32752.0))
        self.assertEqual(fp16.mulscale(h(256.0), 0x7BFF), 0x7BFF)
        self.assertEqual(fp16.mulscale(h(256.25), 0x7BFF), fp16.POS_INF)
        self.assertEqual(fp16.mulscale(h(512.0), 0x7800), fp16.POS_INF)
        self.assertEqual(fp16.mulscale(h(-512.0), 0x7800), fp16.NEG_INF)
        self.assertEqual(fp16.mulscale(h(511.75), 0x7800), h(65504.0))
        # SCALE 1.0 divides by 256 exactly
        self.assertEqual(fp16.mulscale(h(3.0), 0x3C00), h(3.0 / 256))

    def test_mulscale_rounding(self):
        # (1 + 2^-10)(1 + 2^-10) rounds down, 1025 and 1027 times 1.5 are ties to even
        self.assertEqual(fp16.mulscale(0x3C01, 0x5C01), 0x3C02)
        self.assertEqual(fp16.mulscale(0x3C01, 0x5E00), 0x3E02)
        self.assertEqual(fp16.mulscale(0x3C03, 0x5E00), 0x3E04)
        self.assertEqual(fp16.mulscale(0xBC03, 0x5E00), 0xBE04)
        self.assertEqual(fp16.mulscale(0x3BFF, 0x5C01), 0x3C00)

    def test_mulscale_specials(self):
        for scale in (0x0400, 0x3C00, 0x7BFF):
            self.assertEqual(fp16.mulscale(0x7E00, scale), fp16.NAN)
            self.assertEqual(fp16.mulscale(0xFC01, scale), fp16.NAN)
            self.assertEqual(fp16.mulscale(fp16.POS_INF, scale), fp16.POS_INF)
            self.assertEqual(fp16.mulscale(fp16.NEG_INF, scale), fp16.NEG_INF)
            self.assertEqual(fp16.mulscale(0x0000, scale), 0x0000)
            self.assertEqual(fp16.mulscale(0x8000, scale), 0x8000)
            # a zero exponent field is zero of its sign
            self.assertEqual(fp16.mulscale(0x0001, scale), 0x0000)
            self.assertEqual(fp16.mulscale(0x83FF, scale), 0x8000)
        for scale in (0x0000, 0x03FF, 0x7C00, 0x7FFF):
            with self.assertRaises(ValueError):
                fp16.mulscale(0x3C00, scale)

    def test_mulscale_forms_agree(self):
        rng = np.random.default_rng(13)
        specials = [0, 0x8000, 0x0001, 0x8200, 0x0400, 0x7BFF, 0xFBFF, 0x7C00, 0xFC00, 0x7E00,
                    0x7C01, 0x5800, 0x5801, 0xD800, 0x5C00, 0x5C01]
        a = np.concatenate([rng.integers(0, 65536, 40000), np.repeat(specials, 8)])
        scales = [0x0400, 0x07FF, 0x3C00, 0x7800, 0x7BFF, 0x2D1F, 0x5C01, 0x0401]
        scale = np.concatenate([(rng.integers(1, 31, 40000) << 10) | rng.integers(0, 1024, 40000),
                                np.tile(scales, len(specials))])
        for i in range(len(a)):
            x, s = int(a[i]), int(scale[i])
            expected = fp16.mulscale(x, s)
            self.assertEqual(ENCODER_MODEL.fp16_mulscale(x, s), expected, (hex(x), hex(s)))
        for s in set(scale.tolist()):
            chosen = scale == s
            vector = fp16.vbits(fp16.vmulscale(fp16.DECODE[a[chosen]], s))
            expected = [fp16.mulscale(int(x), s) for x in a[chosen]]
            self.assertEqual(vector.tolist(), expected, hex(s))


class Int8EncodeTest(unittest.TestCase):
    def test_half_select(self):
        words = np.zeros((16, 8, 2048), dtype=np.int64)
        words[3, 5, 17] = 0x7F80_01FF
        words[3, 2, 2047] = 0x0080_7F00
        words[3, 1, 5] = 0x3C00_BC00
        view = ftb_model.Scene(feature_image(words))
        table0 = view.int0[3].reshape(8, 4096)
        table1 = view.int1[3].reshape(8, 4096)
        self.assertEqual((table0[5, 17], table1[5, 17]), (-1.0, 1.0))
        self.assertEqual((table0[5, 17 + 2048], table1[5, 17 + 2048]), (-128.0, 127.0))
        self.assertEqual((table0[2, 2047], table1[2, 2047]), (0.0, 127.0))
        self.assertEqual((table0[2, 4095], table1[2, 4095]), (-128.0, 0.0))
        self.assertEqual((table0[1, 5], table1[1, 5]), (0.0, -68.0))
        self.assertEqual((table0[1, 5 + 2048], table1[1, 5 + 2048]), (0.0, 60.0))
        self.assertEqual(np.count_nonzero(table0) + np.count_nonzero(table1), 8)
        # the FP16 view of the same word
        self.assertEqual((view.feat0[3, 1, 5], view.feat1[3, 1, 5]), (-1.0, 1.0))
        reference = ftb_float.dequantized(feature_image(words), 3, 0x5C00)
        self.assertTrue(np.array_equal(reference[0], table0))
        self.assertTrue(np.array_equal(reference[1], table1))

    def test_twelve_bit_hash(self):
        hash_k = (0x00000801, 0x9E3779B1, 0x30025795)
        levels = [level_value(300, scale=0x3C00 if l % 2 else None) for l in range(16)]
        config = encoder_config(levels, hash_k)
        self.assertEqual(config.hash_k, [0x801, 0x9B1, 0x795])
        pos = edge_positions(np.random.default_rng(17), 4000)
        banks_fp16, fp16_index = ftb_model.corner_entries(config, 0, pos)
        banks_int8, int8_index = ftb_model.corner_entries(config, 1, pos)
        self.assertTrue(np.array_equal(banks_fp16, banks_int8))
        self.assertTrue(np.array_equal(int8_index & 0x7FF, fp16_index))
        self.assertLess(int(fp16_index.max()), 2048)
        high = int8_index >= 2048
        self.assertGreater(int(high.sum()), 0.4 * high.size)
        self.assertLess(int(high.sum()), 0.6 * high.size)
        # bit 11 of K0 alone reaches bit 11 of the index
        cell = (pos * 300) >> 24
        h0 = (cell[0] + 0) >> 1
        h1, h2 = cell[1] >> 1, cell[2] >> 1
        expected = ((h0 * 0x801) ^ (h1 * 0x9B1) ^ (h2 * 0x795)) & 0xFFF
        self.assertTrue(np.array_equal(int8_index[0], expected))
        k0_low = encoder_config(levels, (1, 0x9E3779B1, 0x30025795))
        self.assertTrue(np.array_equal(ftb_model.corner_entries(k0_low, 0, pos)[1], fp16_index))
        self.assertFalse(np.array_equal(ftb_model.corner_entries(k0_low, 1, pos)[1], int8_index))

    def test_dense_rule_in_both_formats(self):
        pos = edge_positions(np.random.default_rng(19), 4000)
        for scale in (None, 0x3C00):
            config = encoder_config([level_value(23, True, scale), level_value(24, True, scale)]
                                    + [level_value(16)] * 14)
            self.assertEqual(config.levels[:2], [(23, True), (24, False)])
            self.assertEqual(config.int8[:2], [scale is not None] * 2)
            banks, index = ftb_model.corner_entries(config, 0, pos)
            cell = (pos * 23) >> 24
            x = [cell[i] + 1 for i in range(3)]
            self.assertTrue(np.array_equal(index[7], (x[0] >> 1) + 12 * ((x[1] >> 1) + 12 * (x[2] >> 1))))
            self.assertLessEqual(int(index.max()), 11 + 12 * (11 + 12 * 11))
            _banks, index = ftb_model.corner_entries(config, 1, pos)
            h = [((pos[i] * 24) >> 24) >> 1 for i in range(3)]
            mask = 0x7FF if scale is None else 0xFFF
            self.assertTrue(np.array_equal(index[0], ((h[0] * 1) ^ (h[1] * 0x9B1) ^ (h[2] * 0x795)) & mask))
            if scale is not None:
                self.assertGreater(int((index >= 2048).sum()), 1000)

    def test_fp16_level_unchanged(self):
        rng = np.random.default_rng(23)
        image = feature_image(random_words(rng))
        view = ftb_model.Scene(image)
        pos = edge_positions(rng, 3000)
        plain = [level_value(res, l < 2) for l, res in enumerate(ftb_model.LEVEL_RESET)]
        base = ftb_model.encode(encoder_config(plain, (1, 0x1B1, 0x795)), view, pos)
        # SCALE bits without INT8, bit 11 of every K, and other levels INT8
        junk = [word | (0x7FFF << 17) for word in plain]
        mixed = [level_value(res, l < 2, 0x3C00) if l % 2 else plain[l]
                 for l, res in enumerate(ftb_model.LEVEL_RESET)]
        for levels in (junk, mixed):
            other = ftb_model.encode(encoder_config(levels, scene.HASH_RESET), view, pos)
            fp16_levels = [l for l in range(16) if not levels[l] & scene.INT8]
            columns = [j for l in fp16_levels for j in (2 * l, 2 * l + 1)]
            self.assertTrue(np.array_equal(other[:, columns], base[:, columns]))
        self.assertFalse(np.array_equal(other, base))

    def test_int8_matches_scalar_model(self):
        rng = np.random.default_rng(29)
        words = random_words(rng)
        view = ftb_model.Scene(feature_image(words))
        tables = [[[(int(w) & 0xFFFF, int(w) >> 16) for w in words[level, bank]] for bank in range(8)]
                  for level in range(16)]
        setups = [
            ([23, 24, 0, 1, 2, 7, 16, 22, 100, 300, 1024, 2047, 2048, 3000, 4095, 4094],
             [True, True, True, False, False, True, True, True] + [False] * 8,
             [0x0400, 0x07FF, 0x7800, 0x7BFF, 0x3C00, None, 0x2D1F, 0x5555,
              0x0401, None, 0x7BFE, 0x3C01, 0x1234, None, 0x4321, 0x6000],
             (0x00000801, 0x9E3779B1, 0x30025795)),
            (list(ftb_model.LEVEL_RESET), [True, True] + [False] * 14,
             [0x3C00 if l % 2 else None for l in range(16)], (0xFFF, 0x800, 0x7FF)),
        ]
        for resolutions, dense, scales, hash_k in setups:
            levels = [level_value(r, d, s) for r, d, s in zip(resolutions, dense, scales)]
            config = encoder_config(levels, hash_k)
            pos = edge_positions(rng, 150)
            vector = ftb_model.encode(config, view, pos)
            scalar_levels = [(res, dense_, int(int8), scale)
                             for (res, dense_), int8, scale in zip(config.levels, config.int8,
                                                                   config.scale)]
            special = 0
            for i in range(pos.shape[1]):
                expected = ENCODER_MODEL.encode([int(p) for p in pos[:, i]], scalar_levels,
                                                config.hash_k, tables)
                self.assertEqual(vector[i].tolist(), expected, i)
                special += sum(1 for f in expected if (f & 0x7C00) in (0, 0x7C00))
            self.assertGreater(special, 50)


class Int8RegisterTest(unittest.TestCase):
    def test_scale_refusal(self):
        registers = program([])
        self.assertIsNotNone(registers.start_frame())
        for scale, refused in ((0x0000, True), (0x03FF, True), (0x0400, False), (0x07FF, False),
                               (0x7BFF, False), (0x7C00, True), (0x7FFF, True)):
            registers.write(0x0C8, level_value(30, scale=scale))
            self.assertEqual(registers.start_frame() is None, refused, hex(scale))
            self.assertEqual(bool(registers.read(0x00C)[0] & ftb_model.IRQ_ERR_SCALE), refused)
            registers.write(0x00C, 0xFFFFFFFF)
        # a level with INT8 clear is not checked
        registers.write(0x0C8, 30 | (0x7C00 << 17))
        self.assertIsNotNone(registers.start_frame())
        # the origin is checked first and only the first failing check is flagged
        registers.write(0x0FC, level_value(2048, scale=0))
        registers.write(0x00C, 0xFFFF)
        registers.write(0x05C, 0x480000)
        self.assertIsNone(registers.start_frame())
        self.assertEqual(registers.read(0x00C)[0], ftb_model.IRQ_ERR_ORIGIN)
        registers.write(0x00C, 0xFFFFFFFF)
        registers.write(0x05C, 0)
        self.assertIsNone(registers.start_frame())
        self.assertEqual(registers.read(0x00C)[0], ftb_model.IRQ_ERR_SCALE)

    def descriptor(self, **fields):
        words = [0] * 64
        words[16] = 0x0202
        words[10], words[12] = 0x8000_0000, 0xC000_1000
        for i in range(12):
            row, column = divmod(i, 4)
            words[20 + i] = 0x400000 if row == column else 0
        words[40:43] = list(scene.HASH_RESET)
        words[48:64] = [ftb_model.REGISTERS[0x0C0 + 4 * l][2] for l in range(16)]
        for word, value in fields.items():
            words[int(word[1:])] = value
        return words

    def test_descriptor_versions(self):
        live = dict(ftb_model.Registers().values)
        live[0x0B4], live[0x0B8] = 0x00100020, 0x00500040
        fov = {"w1": ftb_model.DESC_FLAG_LATE_GAZE, "w44": 1, "w45": 0x00030004, "w46": 0x00090008}
        int8_word = level_value(58, scale=0x2D1F) | (1 << 14)
        words = self.descriptor(w51=int8_word, w17=0x1234, **fov)
        configs = [ftb_model.descriptor_config(words, version, live) for version in range(3)]
        self.assertEqual([c.cx for c in configs], [0x1234] * 3)
        self.assertEqual([c.fov_enable for c in configs], [False, True, True])
        self.assertEqual(configs[1].gaze, (0x20, 0x10))
        self.assertEqual(configs[1].radii, (0x40, 0x50))
        self.assertEqual([c.int8[3] for c in configs], [False, False, True])
        self.assertEqual([c.scale[3] for c in configs], [0, 0, 0x2D1F])
        self.assertEqual([c.levels[3] for c in configs], [(58, False)] * 3)
        self.assertEqual(configs[0].values[0x0CC], 58)
        self.assertEqual(configs[2].values[0x0CC], int8_word & ftb_model.LEVEL_MASK)
        without_late = self.descriptor(w44=1, w45=0x00030004, w46=0x00090008)
        self.assertEqual(ftb_model.descriptor_config(without_late, 1, live).gaze, (4, 3))
        self.assertIsNotNone(ftb_model.descriptor_config(words, 3, live))
        with self.assertRaises(ValueError):
            ftb_model.descriptor_config(words, 8, live)

    def test_descriptor_malformed(self):
        live = ftb_model.Registers().values
        bad_scale = self.descriptor(w60=level_value(1072, scale=0x7C00))
        self.assertIsNotNone(ftb_model.descriptor_config(bad_scale, 0, live))
        self.assertIsNotNone(ftb_model.descriptor_config(bad_scale, 1, live))
        self.assertIsNone(ftb_model.descriptor_config(bad_scale, 2, live))
        for scale, accepted in ((0x0400, True), (0x7BFF, True), (0x03FF, False)):
            words = self.descriptor(w49=level_value(22, True, scale))
            self.assertEqual(ftb_model.descriptor_config(words, 2, live) is not None, accepted)
        # the SCALE of a level with INT8 clear is not checked
        self.assertIsNotNone(ftb_model.descriptor_config(self.descriptor(w49=22), 2, live))
        for fields in ({"w16": 0x0200}, {"w16": 0x0002}, {"w23": 0x480000}, {"w10": 0x8000_0800},
                       {"w12": 0x0000_0001}, {"w1": ftb_model.DESC_FLAG_SCENE_LOAD, "w8": 0x10}):
            for version in range(3):
                self.assertIsNone(ftb_model.descriptor_config(self.descriptor(**fields), version,
                                                              live), (fields, version))
        self.assertIsNotNone(ftb_model.descriptor_config(self.descriptor(w8=0x10), 0, live))
        registers = ftb_model.Registers()
        registers.write(0x180, 2 << 1)
        self.assertIsNone(registers.descriptor_frame(bad_scale))
        registers.write(0x180, 1 << 1)
        self.assertIsNotNone(registers.descriptor_frame(bad_scale))


class Int8CaseTest(unittest.TestCase):
    def read_entries(self, frame, view, level):
        shaded = frame.acc["result"][:, 0] >= 0
        banks, index = ftb_model.corner_entries(frame.config, level, frame.samples["pos"][:, shaded])
        entries = banks * 4096 + index
        return index, view.int0[level][entries], view.int1[level][entries]

    def test_mixed_reads_every_corner_of_the_format(self):
        image, registers = build_registers("int8_mixed")
        config = registers.start_frame()
        frame = ftb_model.render(config, ftb_model.Scene(image), keep=True)
        view = ftb_model.Scene(image)
        self.assertEqual(config.int8, [bool(l % 2) for l in range(16)])
        self.assertEqual(config.levels[1], (23, True))
        self.assertEqual(config.levels[3], (24, False))
        for level in range(1, 16, 2):
            index, q0, q1 = self.read_entries(frame, view, level)
            q = np.concatenate([q0, q1])
            if level == 1:
                self.assertLess(int(index.max()), 2048)
            else:
                self.assertGreater(int((index >= 2048).sum()), 0.3 * index.size, level)
            self.assertGreater(int((q == 0).sum()), 100, level)
        reached = set()
        for level in (1, 3):
            index, q0, q1 = self.read_entries(frame, view, level)
            for value in (-128, 127):
                for q in (q0, q1):
                    if np.any(q == value):
                        reached.add((level, value))
                        if level == 3:
                            self.assertTrue(np.any((q == value) & (index >= 2048)), value)
        self.assertEqual(reached, {(1, -128), (1, 127), (3, -128), (3, 127)})
        # the FP16 levels give what an FP16 frame of the same words gives
        fp16_only = dict(config.values)
        for level in range(16):
            fp16_only[0x0C0 + 4 * level] &= ftb_model.LEVEL_FP16_MASK
        shaded = np.nonzero(frame.acc["result"][:, 0] >= 0)[0]
        plain = ftb_model.encode(ftb_model.FrameConfig(fp16_only), view, frame.samples["pos"][:, shaded])
        columns = [j for l in range(0, 16, 2) for j in (2 * l, 2 * l + 1)]
        self.assertTrue(np.array_equal(frame.features[shaded][:, columns], plain[:, columns]))
        self.assertFalse(np.array_equal(frame.features[shaded], plain))

    def test_content_every_level_int8(self):
        config = build_registers("int8_small")[1].start_frame()
        self.assertEqual(config.int8, [True] * 16)
        self.assertEqual([res for res, _ in config.levels], ftb_model.LEVEL_RESET)
        self.assertEqual([dense for _, dense in config.levels], [True, True] + [False] * 14)
        for scale in config.scale:
            self.assertTrue(1 <= scale >> 10 <= 30, hex(scale))
        # each level's largest entry maps near 127
        image = scene.build("int8_small")[0]
        view = ftb_model.Scene(image)
        for level in range(16):
            largest = max(np.abs(view.int0[level]).max(), np.abs(view.int1[level]).max())
            self.assertGreaterEqual(largest, 120, level)

    def test_small_fp16_reads_the_same_words(self):
        image, writes = scene.build("int8_small")
        image_fp16, writes_fp16 = scene.build("int8_small_fp16")
        self.assertEqual(image, image_fp16)
        self.assertEqual(len(writes), len(writes_fp16))
        for (offset, value), (offset_fp16, value_fp16) in zip(writes, writes_fp16):
            self.assertEqual(offset, offset_fp16)
            if 0x0C0 <= offset < 0x100:
                self.assertEqual(value_fp16, value & ftb_model.LEVEL_FP16_MASK)
                self.assertNotEqual(value_fp16, value)
            else:
                self.assertEqual(value_fp16, value)
        # a version 1 descriptor of the INT8 registers gives the frame of the FP16 registers
        registers = ftb_model.Registers()
        for offset, value in writes:
            registers.write(offset, value)
        words = [registers.values.get(4 * w, 0) for w in range(64)]
        descriptor = ftb_model.descriptor_config(words, 1, registers.values)
        direct = build_registers("int8_small_fp16")[1].start_frame()
        for key in ("levels", "int8", "scale", "hash_k"):
            self.assertEqual(getattr(descriptor, key), getattr(direct, key), key)

    def test_scale_ends(self):
        image, registers = build_registers("int8_scale_ends")
        config = registers.start_frame()
        self.assertEqual([config.scale[l] for l in range(2, 6)], [0x07FF, 0x0400, 0x7BFF, 0x7800])
        self.assertEqual([l for l in range(16) if config.int8[l]], [2, 3, 4, 5])
        frame = ftb_model.render(config, ftb_model.Scene(image), keep=True)
        shaded = frame.acc["result"][:, 0] >= 0
        features = frame.features[shaded]
        self.assertTrue(set(features[:, 4].tolist()) <= {0x8000, 0x8400, 0x8401})
        self.assertGreater(int((features[:, 4] == 0x8400).sum()), 0)
        self.assertTrue(np.all(features[:, 5] == 0))
        self.assertTrue(np.all(features[:, 6:8] & 0x7FFF == 0))
        for column in (8, 9, 10, 11):
            magnitude = fp16.DECODE[features[:, column]]
            self.assertTrue(np.all(np.abs(magnitude) < 1024), column)
            self.assertGreater(float(np.abs(magnitude).max()), 100.0, column)
        self.assertTrue(np.all(frame.result[shaded] & 0x7C00 != 0x7C00))


if __name__ == "__main__":
    unittest.main()


# hints from the previous frame

def hint_config(tiles=(2, 2), ctrl=None, extra=()):
    width, height = tiles
    writes = [("IMG_TILES", width | (height << 8))]
    if ctrl is not None:
        writes.append(("HINT_CTRL", ctrl))
    return program(writes + list(extra)).start_frame()


def surface_of(tiles, word):
    """hint surface bytes with word(BX, BY) for every image block"""
    width, height = tiles
    data = bytearray(32 * width * height)
    for by in range(4 * height):
        for bx in range(4 * width):
            offset = 32 * (width * (by // 4) + bx // 4) + 2 * (4 * (by % 4) + bx % 4)
            data[offset:offset + 2] = word(bx, by).to_bytes(2, "little")
    return bytes(data)


def expected_hint(config, surface, x0, y0, rate):
    """the hint rule of one ray, written out block by block"""
    width, height = config.width, config.height
    bx, by = x0 // 4, y0 // 4
    if not config.hint_read:
        return 0
    if config.refresh and (bx + by) % 2 ** config.refresh == config.phase % 2 ** config.refresh:
        return 0
    reach = min(config.dilate, 4)
    values = []
    for j in range(-reach, reach + 1):
        for i in range(-reach, reach + 1):
            x, y = bx + i, by + j
            if 0 <= x < 4 * width and 0 <= y < 4 * height:
                offset = 32 * (width * (y // 4) + x // 4) + 2 * (4 * (y % 4) + x % 4)
                word = surface[offset] | surface[offset + 1] << 8
                if word & 3 > {1: 0, 2: 1, 4: 2}[rate]:
                    return 0
                values.append(word >> 2)
    return min(values)


def scrambled(bx, by, code=0):
    return (((bx * 37 + by * 101) % 500 + 40) << 2) | code


class HintRuleTest(unittest.TestCase):
    def check_tile(self, config, surface, tile, rate):
        hints = ftb_model.work_tile_hints(config, surface, tile[0], tile[1], rate)
        self.assertEqual(len(hints), 256)
        for index, hint in enumerate(hints):
            x0 = 16 * tile[0] + rate * (index % 16)
            y0 = 16 * tile[1] + rate * (index // 16)
            if x0 >= 16 * config.width or y0 >= 16 * config.height:
                self.assertEqual(hint, 0, (tile, index))
            else:
                self.assertEqual(hint, expected_hint(config, surface, x0, y0, rate), (tile, index))
        return hints

    def test_window_and_border(self):
        tiles = (3, 2)
        surface = surface_of(tiles, scrambled)
        for dilate in range(8):
            config = hint_config(tiles, 0x1 | dilate << 4)
            self.assertEqual(config.dilate, dilate)
            for tile in ((0, 0), (1, 0), (2, 1)):
                self.check_tile(config, surface, tile, 1)

    def test_window_minimum_by_hand(self):
        # one block of 50 among blocks of 900: the rays whose window reaches it take 50
        tiles = (2, 2)
        surface = surface_of(tiles, lambda bx, by: (50 if (bx, by) == (3, 2) else 900) << 2)
        hints = ftb_model.work_tile_hints(hint_config(tiles, 0x11), surface, 0, 0, 1)
        self.assertEqual(hints[16 * 8 + 8], 50)     # home block (2, 2)
        self.assertEqual(hints[16 * 12 + 15], 50)   # home block (3, 3)
        self.assertEqual(hints[16 * 4 + 4], 900)    # home block (1, 1)
        self.assertEqual(hints[16 * 8 + 4], 900)    # home block (1, 2)
        right = ftb_model.work_tile_hints(hint_config(tiles, 0x11), surface, 1, 0, 1)
        self.assertEqual(right[16 * 12], 50)        # home block (4, 3)
        self.assertEqual(right[16 * 12 + 4], 900)   # home block (5, 3)
        # DILATE 5 to 7 act as 4: every ray of tile (0, 0) reaches the block, and rays with
        # home row 7 do not
        wide = ftb_model.work_tile_hints(hint_config(tiles, 0x71), surface, 0, 0, 1)
        self.assertEqual(set(wide), {50})
        wide = ftb_model.work_tile_hints(hint_config(tiles, 0x71), surface, 1, 1, 1)
        self.assertEqual(set(wide[:16 * 12]), {50})
        self.assertEqual(set(wide[16 * 12:]), {900})

    def test_coarser_code(self):
        tiles = (2, 2)
        for code in range(4):
            surface = surface_of(tiles, lambda bx, by: scrambled(bx, by, code if (bx, by) == (2, 2)
                                                                 else 0))
            config = hint_config(tiles, 0x11, [("FOV_CTRL", 1), ("FOV_GAZE", 0xF000F000)])
            for rate in (1, 2, 4):
                hints = self.check_tile(config, surface, (0, 0), rate)
                # the ray whose home block is (2, 2): zero exactly when the code is coarser
                index = (8 // rate) * 16 + 8 // rate
                self.assertEqual(hints[index] == 0, code > {1: 0, 2: 1, 4: 2}[rate], (code, rate))

    def test_refresh_stripe(self):
        tiles = (2, 2)
        surface = surface_of(tiles, scrambled)
        for refresh, phase in ((1, 0), (1, 1), (2, 3), (3, 13), (7, 0x45)):
            config = hint_config(tiles, 0x1 | refresh << 8 | phase << 16)
            hints = self.check_tile(config, surface, (1, 1), 1)
            stripe = sum(1 for index in range(256) if ((16 + index % 16) // 4 + (16 + index // 16)
                                                       // 4) % 2 ** refresh == phase % 2 ** refresh)
            self.assertEqual(hints.count(0), stripe, (refresh, phase))

    def test_read_error_and_read_flag(self):
        tiles = (2, 2)
        surface = surface_of(tiles, scrambled)
        config = hint_config(tiles, 0x11)
        self.assertEqual(set(ftb_model.work_tile_hints(config, surface, 0, 1, 1, read_error=True)),
                         {0})
        self.assertNotIn(0, ftb_model.work_tile_hints(config, surface, 0, 1, 1))
        self.assertEqual(set(ftb_model.work_tile_hints(hint_config(tiles, 0x12), surface, 0, 0, 1)),
                         {0})
        # STALE as it stands at the accept takes reading off
        registers = program([("IMG_TILES", 0x0202), ("HINT_CTRL", 0x11)])
        registers.hint_write_error()
        self.assertEqual(registers.read(0x198)[0], 1)
        self.assertTrue(registers.read(0x00C)[0] & (1 << 4))
        stale = registers.start_frame()
        self.assertFalse(stale.hint_read)
        self.assertEqual(set(ftb_model.work_tile_hints(stale, surface, 0, 0, 1)), {0})
        registers.write(0x198, 1)
        self.assertTrue(registers.start_frame().hint_read)

    def test_outside_rays(self):
        tiles = (5, 3)
        surface = surface_of(tiles, scrambled)
        config = hint_config(tiles, 0x11, [("FOV_CTRL", 1), ("FOV_GAZE", 0xF000F000)])
        self.check_tile(config, surface, (4, 0), 4)
        self.check_tile(config, surface, (4, 2), 1)

    def test_render_uses_the_rule(self):
        # every inside ray of a foveated frame against the rule written out
        image, registers = build_registers("fov_gaze_b", [("HINT_CTRL", 0x21)])
        config = registers.start_frame()
        tiles = (config.width, config.height)
        surface = surface_of(tiles, lambda bx, by: scrambled(bx, by, (bx // 16 + by // 16) % 3))
        frame = ftb_model.render(config, ftb_model.Scene(image), keep=True, prev_surface=surface)
        blocks = frame.blocks
        for ray in range(0, len(blocks["x0"]), 7):
            self.assertEqual(frame.ray_hints[ray],
                             expected_hint(config, surface, int(blocks["x0"][ray]),
                                           int(blocks["y0"][ray]), int(blocks["rate"][ray])))
        self.assertGreater(np.count_nonzero(frame.ray_hints), 100)


def start_config(dt=0x800, margin=0x8000):
    return program([("DT", dt), ("MARGIN", margin)]).start_frame()


class StartPointTest(unittest.TestCase):
    def test_by_hand(self):
        config = start_config()
        # d = 1000 2^10 - 0x8000 - 0x1000 = 987136, R = 2^24 / 2048 = 8192, k0 = d / 2048
        self.assertEqual(ftb_model.start_point(config, 1000, 0x1000, 0xFFFFFF), (482, 991232))
        # DT 3: R = 5592405 falls short of 2^24 / 3, so d = 3000 gives 999 and not 1000
        config = start_config(3, 0)
        t_near = (3 << 10) - 3000
        self.assertEqual(ftb_model.start_point(config, 3, t_near, 0xFFFFFF),
                         (999, t_near + 2997))

    def test_zero_cases(self):
        config = start_config()
        self.assertEqual(ftb_model.start_point(config, 0, 0, 0xFFFFFF), (0, 0))
        # d = 0 and d < 0
        self.assertEqual(ftb_model.start_point(config, 40, (40 << 10) - 0x8000, 0xFFFFFF),
                         (0, (40 << 10) - 0x8000))
        self.assertEqual(ftb_model.start_point(config, 40, 0x9000, 0xFFFFFF), (0, 0x9000))
        # the start would lie past t_far
        self.assertEqual(ftb_model.start_point(config, 1000, 0x1000, 0x1000 + 481 * 2048),
                         (0, 0x1000))
        self.assertEqual(ftb_model.start_point(config, 1000, 0x1000, 0x1000 + 482 * 2048),
                         (482, 991232))

    def test_margin_max_and_dt_ends(self):
        config = start_config(margin=0xFFFFFF)
        for h in (1, 0x1000, 0x3FFF):
            self.assertEqual(ftb_model.start_point(config, h, 0, 0xFFFFFF), (0, 0))
        # DT 0 is taken as 1, so k0 = d
        config = start_config(0, 0)
        self.assertEqual(ftb_model.start_point(config, 0x3FFF, 5, 0xFFFFFF),
                         ((0x3FFF << 10) - 5, 0x3FFF << 10))
        # at the largest DT, R = 1 and k0 = 0 for every d
        config = start_config(0xFFFFFF, 0)
        self.assertEqual(ftb_model.start_point(config, 0x3FFF, 0, 0xFFFFFF), (0, 0))

    def test_against_exact_division(self):
        rng = np.random.default_rng(5)
        for _ in range(2000):
            dt = int(rng.integers(0, 1 << 24)) if rng.random() < 0.5 else int(rng.integers(1, 64))
            margin = int(rng.integers(0, 1 << 24)) if rng.random() < 0.2 else int(rng.integers(0, 1 << 16))
            config = start_config(dt, margin)
            step = max(dt, 1)
            h = int(rng.integers(0, 1 << 14))
            t_near = int(rng.integers(0, 1 << 24))
            t_far = int(rng.integers(t_near, 1 << 24))
            k0, start = ftb_model.start_point(config, h, t_near, t_far)
            d = (h << 10) - margin - t_near
            self.assertEqual(start, t_near + k0 * step)
            self.assertLessEqual(start, t_far)
            if h == 0 or d <= 0:
                self.assertEqual(k0, 0)
            elif k0:
                self.assertIn(k0, (d // step - 1, d // step))
                self.assertLessEqual(k0 * step, d)
                self.assertLess(start, 1 << 24)
            else:
                self.assertTrue(d // step <= 1 or t_near + (d // step) * step > t_far,
                                (h, t_near, t_far, dt, margin))


class HintRegisterTest(unittest.TestCase):
    def test_reset_values(self):
        registers = ftb_model.Registers()
        expected = {0x014: 0x10, 0x018: 0x8000, 0x01C: 0, 0x038: 0, 0x03C: 0, 0x0AC: 0,
                    0x0BC: 0, 0x160: 0, 0x164: 0, 0x198: 0}
        for offset, value in expected.items():
            self.assertEqual(registers.read(offset), (value, False), hex(offset))
        for offset, mask in ((0x014, 0x7F0773), (0x018, 0xFFFFFF), (0x01C, 0x3FFFFF),
                             (0x038, 0xFFFFF000), (0x03C, 0xFF), (0x0AC, 0xFFFFF000),
                             (0x0BC, 0xFF)):
            self.assertFalse(registers.write(offset, 0xFFFFFFFF))
            self.assertEqual(registers.read(offset)[0], mask, hex(offset))
        self.assertTrue(registers.write(0x160, 1))
        self.assertTrue(registers.write(0x164, 1))
        # HINT_STATUS is write-one-to-clear, a write of 1 with nothing set leaves it clear
        self.assertFalse(registers.write(0x198, 1))
        self.assertEqual(registers.read(0x198)[0], 0)

    def overlap_registers(self, write_base, read_base, ctrl=0x13, tiles=0x0302):
        return program([("IMG_TILES", tiles), ("HINT_CTRL", ctrl),
                        ("HINT_BASE_LO", write_base & 0xFFFFFFFF),
                        ("HINT_BASE_HI", write_base >> 32),
                        ("PREV_HINT_BASE_LO", read_base & 0xFFFFFFFF),
                        ("PREV_HINT_BASE_HI", read_base >> 32)])

    def test_overlap_refusal(self):
        # 3 x 2 tiles make 192 bytes, so bases 4 KiB apart never overlap and equal ones do
        for write_base, read_base, ctrl, refused in (
                (0x1_0000_0000, 0x1_0000_0000, 0x13, True),
                (0x1_0000_0000, 0x1_0000_1000, 0x13, False),
                (0x1_0000_0000, 0x1_0000_0000, 0x12, False),
                (0x1_0000_0000, 0x1_0000_0000, 0x11, False),
                (0x2_0000_0000, 0x1_0000_0000, 0x13, False)):
            registers = self.overlap_registers(write_base, read_base, ctrl)
            config = registers.start_frame()
            self.assertEqual(config is None, refused, (hex(write_base), hex(read_base), ctrl))
            irq = registers.read(0x00C)[0] & ~ftb_model.IRQ_SCENE_DONE
            self.assertEqual(irq == ftb_model.IRQ_ERR_HINT_OVERLAP, refused)
        # 64 x 64 tiles make 128 KiB: bases 124 KiB apart overlap, 128 KiB apart do not
        for distance, refused in ((0x1F000, True), (0x20000, False)):
            registers = self.overlap_registers(0x1_0000_0000 + distance, 0x1_0000_0000,
                                               tiles=0x4040)
            self.assertEqual(registers.start_frame() is None, refused)
        # STALE is not considered
        registers = self.overlap_registers(0x1_0000_0000, 0x1_0000_0000)
        registers.hint_write_error()
        self.assertIsNone(registers.start_frame())

    def test_refusal_order(self):
        # an origin out of range is flagged before the overlap, alone
        registers = self.overlap_registers(0x1_0000_0000, 0x1_0000_0000)
        registers.write(0x00C, 0xFFFF)
        registers.write(0x05C, 0x480000)
        self.assertIsNone(registers.start_frame())
        self.assertEqual(registers.read(0x00C)[0], ftb_model.IRQ_ERR_ORIGIN)
        registers.write(0x00C, 0xFFFF)
        registers.write(0x05C, 0)
        registers.write(0x0C0, (1 << 15) | 22)
        self.assertIsNone(registers.start_frame())
        self.assertEqual(registers.read(0x00C)[0], ftb_model.IRQ_ERR_SCALE)
        registers.write(0x00C, 0xFFFF)
        registers.write(0x0C0, 16)
        self.assertIsNone(registers.start_frame())
        self.assertEqual(registers.read(0x00C)[0], ftb_model.IRQ_ERR_HINT_OVERLAP)
        unloaded = ftb_model.Registers()
        unloaded.write(0x014, 0x13)
        self.assertIsNone(unloaded.start_frame())
        self.assertEqual(unloaded.read(0x00C)[0], ftb_model.IRQ_ERR_NO_SCENE)

    def test_descriptor_version_3(self):
        live = dict(ftb_model.Registers().values)
        words = [0] * 64
        words[16] = 0x0202
        words[5], words[6], words[7] = 0x00030213, 0x123456, 0x3FFFFF
        words[14], words[15], words[43], words[47] = 0x0010_0000, 0x01, 0x0020_0000, 0x01
        lower = [ftb_model.descriptor_config(words, version, live) for version in range(3)]
        for config in lower:
            self.assertEqual((config.hint_read, config.hint_write, config.dilate, config.margin,
                              config.alpha_floor, config.hint_base, config.prev_hint_base),
                             (False, False, 1, 0x8000, 0, 0, 0))
        config = ftb_model.descriptor_config(words, 3, live)
        self.assertEqual((config.hint_read, config.hint_write, config.dilate, config.refresh,
                          config.phase, config.margin, config.alpha_floor),
                         (True, True, 1, 2, 3, 0x123456, 0x3FFFFF))
        self.assertEqual((config.hint_base, config.prev_hint_base), (0x1_0010_0000, 0x1_0020_0000))
        stale = dict(live)
        stale[0x198] = 1
        self.assertFalse(ftb_model.descriptor_config(words, 3, stale).hint_read)
        # low address bits of either surface, whether or not the surface is used
        for word in (14, 43):
            for ctrl in (0x13, 0x10):
                bad = list(words)
                bad[word] |= 0x20
                bad[5] = ctrl
                self.assertIsNone(ftb_model.descriptor_config(bad, 3, live), (word, ctrl))
                self.assertIsNotNone(ftb_model.descriptor_config(bad, 2, live))
        overlapping = list(words)
        overlapping[43] = overlapping[14]
        self.assertIsNone(ftb_model.descriptor_config(overlapping, 3, live))
        overlapping[5] = 0x12
        self.assertIsNotNone(ftb_model.descriptor_config(overlapping, 3, live))


class HintSurfaceTest(unittest.TestCase):
    def test_layout_and_codes(self):
        config = hint_config((5, 4), 0x12, [("FOV_CTRL", 1), ("FOV_GAZE", 0x0020_FFD8),
                                            ("FOV_RADII", 0x0050_0000)])
        rates = ftb_model.region_rates(config)
        self.assertEqual(rates, [[2, 4]])
        rng = np.random.default_rng(3)
        pixels = rng.integers(0, 1 << 14, size=(64, 80))
        data = ftb_model.hint_surface(config, pixels)
        self.assertEqual(len(data), 32 * 20)
        for ty in range(4):
            for tx in range(5):
                for by in range(4):
                    for bx in range(4):
                        offset = 32 * (5 * ty + tx) + 2 * (4 * by + bx)
                        word = data[offset] | data[offset + 1] << 8
                        block = pixels[16 * ty + 4 * by:16 * ty + 4 * by + 4,
                                       16 * tx + 4 * bx:16 * tx + 4 * bx + 4]
                        self.assertEqual(word >> 2, block.min())
                        self.assertEqual(word & 3, 1 if tx < 4 else 2)


class AlphaFloorTest(unittest.TestCase):
    # surfaces of three cases rendered by the model before the hint registers existed
    RELEASE = {
        "small": "746975671992b9c634cfe06097327cf8b5c45278c7ffe688b6d653b5649a66e4",
        "term_first": "d0e48772bbba22910c15c69d617bf3e231bb3329db2eac9adcd0b2d072f52784",
        "fov_gaze_b": "49c5381889daa5411acac5db13e06842b78f759ed73c0ae68e72ec0f76859858",
    }

    def test_floor_zero_gives_the_release_result(self):
        import hashlib
        for name, digest in self.RELEASE.items():
            frame = render_case(name)
            self.assertEqual(frame.config.alpha_floor, 0)
            self.assertEqual(frame.counts["hinted"], 0)
            data = frame.rgba_surface() + frame.depth_surface()
            self.assertEqual(hashlib.sha256(data).hexdigest(), digest, name)

    def test_floor_on_x(self):
        sigma, delta = h(3.0), 0x1000
        x = (1024 + (sigma & 0x3FF)) * delta * ftb_model.LOG2E_Q16
        x = fp16.shift(x, ((sigma >> 10) & 0x1F) - 25 - 19)
        plain = ftb_model.transmittance_factor(sigma, delta)
        self.assertLess(plain, ONE)
        self.assertEqual(ftb_model.transmittance_factor(sigma, delta, x), plain)
        self.assertEqual(ftb_model.transmittance_factor(sigma, delta, x + 1), ONE)
        self.assertEqual(ftb_model.transmittance_factor(fp16.POS_INF, delta, 0x3FFFFF), 0)
        table = ftb_model._transmittance_table(delta, x + 1)
        self.assertEqual(table[sigma], ONE)
        self.assertEqual(table[fp16.POS_INF], 0)
        for pattern in range(0, 0x7C00, 97):
            self.assertEqual(table[pattern],
                             ftb_model.transmittance_factor(pattern, delta, x + 1), hex(pattern))

    def test_front_is_first_nonzero_alpha(self):
        frame = render_with("small")
        acc, samples = frame.acc, frame.samples
        a_table = ftb_model._transmittance_table(frame.config.dt)
        for ray in range(0, len(samples["count"]), 5):
            start = samples["offset"][ray]
            fronts = [samples["t"][start + j] >> 10 for j in range(acc["used"][ray])
                      if a_table[acc["result"][start + j, 0]] < ONE]
            self.assertEqual(bool(acc["found"][ray]), bool(fronts))
            if fronts:
                self.assertEqual(acc["front"][ray], fronts[0])


def sequence_frames(name):
    found, _base, frames = run_case.run_sequence(name)
    return found, [frame for _writes, frame in frames]


def unhinted_frame(frame, view, keep=False):
    import copy
    config = copy.copy(frame.config)
    config.hint_read = False
    return ftb_model.render(config, view, keep=keep)


class HintedFrameTest(unittest.TestCase):
    def assert_same(self, frame, plain, what):
        self.assertTrue(np.array_equal(frame.rgba, plain.rgba), what)
        self.assertTrue(np.array_equal(frame.depth, plain.depth), what)
        self.assertTrue(np.array_equal(frame.hint, plain.hint), what)

    @long_test
    def test_fixed_pose_equals_unhinted(self):
        found, frames = sequence_frames("hint_static")
        view = ftb_model.Scene(found.image)
        self.assertEqual(len(frames), 10)
        for k, frame in enumerate(frames):
            self.assert_same(frame, unhinted_frame(frame, view), k)
            if k:
                self.assertGreater(frame.counts["hinted"], 0)
                self.assertGreater(frame.counts["hint_skipped"], frame.counts["hinted"])

    def test_fixed_pose_at_a_floor(self):
        found, frames = sequence_frames("hint_static_floor")
        view = ftb_model.Scene(found.image)
        floor = frames[0].config.alpha_floor
        self.assertGreater(floor, 0)
        for k, frame in enumerate(frames[:4]):
            self.assert_same(frame, unhinted_frame(frame, view), k)
        # the floor skips samples, so the image is not the one of floor 0
        import copy
        config = copy.copy(frames[1].config)
        config.hint_read = False
        config.alpha_floor = 0
        self.assertFalse(np.array_equal(ftb_model.render(config, view).rgba, frames[1].rgba))

    @long_test
    def test_soft_medium(self):
        found, frames = sequence_frames("hint_soft")
        view = ftb_model.Scene(found.image)
        for k, frame in enumerate(frames):
            self.assert_same(frame, unhinted_frame(frame, view), k)
        self.assertGreater(frames[1].counts["hint_skipped"], 40 * frames[1].counts["hits"])

    @long_test
    def test_termination_hints_creep_into_soft_medium(self):
        # hints from the termination t in place of the front: each frame starts further
        # into the medium and the image drifts from the unhinted one
        found, frames = sequence_frames("hint_soft")
        view = ftb_model.Scene(found.image)
        config = frames[1].config
        plain = unhinted_frame(frames[1], view)
        surface = None
        ends = []
        for _ in range(4):
            frame = ftb_model.render(config, view, keep=True,
                                     prev_surface=surface or frames[1].hint_surface())
            samples, acc = frame.samples, frame.acc
            last = samples["offset"] + np.maximum(acc["used"], 1) - 1
            ends.append(int(np.median(samples["k"][last])))
            t_end = np.zeros(len(frame.blocks["x0"]), dtype=np.int64)
            t_end[samples["hit_index"]] = np.where(acc["terminated"], samples["t"][last] >> 10, 0)
            pixels = t_end[frame.blocks["source"]]
            surface = ftb_model.hint_surface(config, pixels.reshape(16 * config.height,
                                                                    16 * config.width))
        self.assertEqual(sorted(ends), ends)
        self.assertGreater(ends[-1], ends[1])
        self.assertFalse(np.array_equal(frame.rgba, plain.rgba))

    def test_march_keeps_the_grid(self):
        found, frames = sequence_frames("hint_margin_max")
        self.assertEqual(frames[1].counts["hinted"], 0)
        view = ftb_model.Scene(found.image)
        config = frames[1].config
        import copy
        near = copy.copy(config)
        near.margin = 0
        hinted = ftb_model.render(near, view, keep=True, prev_surface=frames[0].hint_surface())
        plain = unhinted_frame(hinted, view, keep=True)
        self.assertGreater(hinted.counts["hinted"], 0)
        first = hinted.samples["first_point"]
        for ray in np.nonzero(first)[0][:50]:
            a = hinted.samples["offset"][ray]
            b = plain.samples["offset"][ray]
            count = hinted.samples["count"][ray]
            skipped = plain.samples["count"][ray] - count
            self.assertTrue(np.array_equal(hinted.samples["t"][a:a + count],
                                           plain.samples["t"][b + skipped:b + skipped + count]))
            self.assertTrue(np.all(plain.samples["k"][b:b + skipped] < first[ray]))
            if count and hinted.samples["k"][a] == first[ray]:
                self.assertTrue(hinted.samples["contact"][a])

    @long_test
    def test_float_model_takes_the_same_starts(self):
        found, frames = sequence_frames("hint_static")
        view = ftb_model.Scene(found.image)
        counts = {}
        ftb_float.render(frames[1].config, view, prev_surface=frames[0].hint_surface(),
                         counts=counts)
        self.assertGreater(counts["hinted"], 0)
        self.assertLess(abs(counts["hint_skipped"] - frames[1].counts["hint_skipped"]),
                        counts["hinted"] + 1)


class HintCaseTest(unittest.TestCase):
    def test_pole_and_codes(self):
        found, frames = sequence_frames("hint_pole_gaze")
        rates = [ftb_model.region_rates(frame.config)[0][0] for frame in frames]
        self.assertEqual(rates, [1, 4, 1, 1])
        # the pole is seen at rate 1 only
        pole = frames[0].config
        for frame, seen in zip(frames, (True, False, True, True)):
            row = frame.depth.reshape(64, 64)[32, 24:40]
            self.assertEqual(bool(row.min() < 0.9 * row.max()), seen)
            self.assertEqual(list(row < 0.9 * row.max()).count(True), 2 if seen else 0)
        self.assertGreater(frames[1].counts["hinted"], 0)
        self.assertEqual(frames[2].counts["hinted"], 0)
        self.assertGreater(frames[3].counts["hinted"], 0)
        self.assertEqual(pole.width, 4)

    def test_empty_and_miss(self):
        for name in ("hint_empty", "hint_miss"):
            _found, frames = sequence_frames(name)
            self.assertEqual(frames[1].counts["hits"], 0, name)
            self.assertEqual(frames[1].counts["hinted"], 0, name)
            self.assertTrue(frames[1].config.hint_read)
            self.assertEqual(set(frames[1].hint_surface()), {0}, name)

    def test_past_far_and_dt_max(self):
        _found, frames = sequence_frames("hint_past_far")
        self.assertTrue(frames[0].config.hint_read)
        self.assertEqual(frames[0].counts["hinted"], 0)
        self.assertGreater(frames[0].counts["hits"], 0)
        self.assertEqual(set(frames[0].ray_hints), {0x3FFF})
        _found, frames = sequence_frames("hint_dt_max")
        self.assertEqual(frames[1].counts["hinted"], 0)

    def test_first_sample(self):
        found, frames = sequence_frames("hint_first_sample")
        view = ftb_model.Scene(found.image)
        self.assertGreater(frames[1].counts["hinted"], 0)
        self.assert_same = HintedFrameTest.assert_same
        plain = unhinted_frame(frames[1], view)
        self.assertTrue(np.array_equal(frames[1].rgba, plain.rgba))
        import copy
        config = copy.copy(frames[1].config)
        hinted = ftb_model.render(config, view, keep=True, prev_surface=frames[0].hint_surface())
        started = np.nonzero(hinted.samples["first_point"])[0]
        self.assertTrue(np.all(hinted.acc["used"][started] == 1))
        self.assertTrue(np.all(hinted.acc["terminated"][started]))

    @long_test
    def test_every_sequence_builds(self):
        names = run_case.main.__module__ and list(scene.SEQUENCES)
        self.assertIn("hint_turn100_refresh", names)
        for name in ("hint_edge_1x1", "hint_edge_wide", "hint_edge_tall", "hint_border_d0",
                     "hint_border_d4", "hint_full_to_fov"):
            found, frames = sequence_frames(name)
            self.assertEqual(len(frames), len(found.frames))
            self.assertFalse(frames[0].config.hint_read)
            self.assertTrue(frames[-1].config.hint_read)


# proposal pass

def proposal_ray_scalar(config, image, view, rays, ray, k0):
    """one hit ray with the proposal pass, one grid point and one segment at a time"""
    size = 1 << config.p
    limit = config.wmin << 7
    t_near, t_far = int(rays["t_near"][ray]), int(rays["t_far"][ray])
    direction = [int(rays["dir"][i][ray]) for i in range(3)]
    points = (t_far - t_near) // config.dt + 1
    grid = []
    for k in range(points):
        t = t_near + k * config.dt
        grid.append((t, [min(max((config.trans[i] << 5) + ((t * direction[i]) >> 17), 0),
                              (1 << 24) - 1) for i in range(3)]))
    occupied = [occupied_scalar(image, pos) for _t, pos in grid]
    features = ftb_model.encode(config, view, np.array([pos for _t, pos in grid],
                                                       dtype=np.int64).T)
    anchors = []
    for j in range(k0 // size, -(-points // size)):
        inside = [k for k in range(j * size, min(j * size + size, points)) if occupied[k]]
        if inside:
            contact = not anchors or anchors[-1][0] != j - 1
            anchors.append((j, inside[0], contact))

    table = [config.segment_length(e) for e in range(16)]
    state = {"T": ONE, "C": [0, 0, 0], "D": 0, "front": None, "proposal_front": None}
    stats = {"proposal": 0, "main": 0, "segments": 0, "terminated": False, "empty_main": 0,
             "stopped": False, "cut_short": False}

    def band(trans):
        return 0 if trans >= 0x600000 else 1 if trans >= 0x400000 else 2 if trans >= 0x200000 else 3

    def main_sample(k, spacing):
        t = grid[k][0]
        sigma, *rgb = mlp.evaluate([int(x) for x in features[k]], mlp.MAIN)
        a = ftb_model.transmittance_factor(sigma, min(spacing * config.dt, ftb_model.T_MAX),
                                           config.alpha_floor)
        alpha = ONE - a
        if alpha and state["front"] is None:
            state["front"] = t >> 10
        w = (state["T"] * alpha) >> 23
        state["T"] = (state["T"] * a) >> 23
        for ch in range(3):
            state["C"][ch] += (w * ftb_model.color_q23(rgb[ch])) >> 23
        state["D"] += (w * t) >> 23
        stats["main"] += 1
        return state["T"] < config.t_thresh

    trans_p, next_anchor = ONE, 0
    band_p, since_p, band_m, since_m = 0, 3, 0, 3
    while True:
        chosen = anchors[next_anchor:next_anchor + table[4 * band_p + since_p]]
        next_anchor += len(chosen)
        stats["segments"] += 1
        codes = []
        for j, f, _contact in chosen:
            sigma = mlp.evaluate([int(x) for x in features[f]], mlp.PROPOSAL)[0]
            a = ftb_model.transmittance_factor(sigma, min(size * config.dt, ftb_model.T_MAX),
                                               config.alpha_floor)
            if a != ONE and state["proposal_front"] is None:
                state["proposal_front"] = grid[f][0] >> 10
            w = (trans_p * (ONE - a)) >> 23
            code = 0
            for m in range(config.p + 1):
                if w >= limit * 2 ** m:
                    code = m + 1
            if trans_p < limit:
                stats["stopped"] = True
            codes.append(code)
            trans_p = (trans_p * a) >> 23
            stats["proposal"] += 1
        ended = next_anchor == len(anchors)
        seen_p = any(contact for _j, _f, contact in chosen)
        # the grid points the main pass tests, in order
        tests = []
        for (j, f, contact), code in zip(chosen, codes):
            if code:
                spacing = size >> (code - 1)
                for i in range(2 ** (code - 1)):
                    if f + i * spacing < min(j * size + size, points):
                        tests.append((f + i * spacing, spacing, contact and i == 0))
        cursor = 0
        while cursor < len(tests):
            cap = table[4 * band_m + since_m]
            n, seen = 0, False
            while cursor < len(tests) and n < cap:
                k, spacing, contact = tests[cursor]
                cursor += 1
                if not occupied[k]:
                    continue
                if contact and not seen:
                    seen = True
                    if config.contact:
                        cap = min(cap, n + config.contact)
                n += 1
                if main_sample(k, spacing):
                    stats["terminated"] = True
                    stats["cut_short"] = cursor < len(tests) or not ended
                    break
            stats["segments"] += 1
            stats["empty_main"] += n == 0
            if stats["terminated"]:
                return state, stats
            band_m = band(state["T"])
            since_m = 0 if seen else min(since_m + 1, 3)
        if ended or not chosen or trans_p < limit:
            return state, stats
        band_p = band(trans_p)
        since_p = 0 if seen_p else min(since_p + 1, 3)


def with_contact(config, word):
    values = dict(config.values)
    values[0x09C] = word
    return ftb_model.FrameConfig(values)


def same_frame(first, second):
    return (np.array_equal(first.rgba, second.rgba) and np.array_equal(first.depth, second.depth)
            and np.array_equal(first.hint, second.hint))


class ProposalRuleTest(unittest.TestCase):
    def config(self, p, wmin):
        return with_contact(ftb_model.FrameConfig(ftb_model.Registers().values),
                            scene.contact_word(p, wmin))

    def test_codes_by_hand(self):
        config = self.config(2, 0x0100)
        w = [0, 0x7FFF, 0x8000, 0xFFFF, 0x10000, 0x1FFFF, 0x20000, 0x3FFFF, 0x40000, ONE]
        self.assertEqual(ftb_model.interval_codes(config, w).tolist(),
                         [0, 0, 1, 1, 2, 2, 3, 3, 3, 3])
        # WMIN 0xFFFF: W 2^m is compared at full width, so only w = 1.0 reaches code 1
        config = self.config(3, 0xFFFF)
        self.assertEqual(ftb_model.interval_codes(config, [0x7FFF7F, 0x7FFF80, ONE]).tolist(),
                         [0, 1, 1])
        for p in range(4):
            self.assertEqual(ftb_model.interval_codes(self.config(p, 0), [0, 1, ONE]).tolist(),
                             [p + 1] * 3)

    def test_codes_at_every_boundary(self):
        for p in range(4):
            for wmin in (1, 0x0040, 0x0100, 0x1000, 0x8000, 0xFFFF):
                config = self.config(p, wmin)
                limit = wmin * 128
                for m in range(p + 1):
                    edge = limit * 2 ** m
                    codes = ftb_model.interval_codes(config, [edge - 1, edge]).tolist()
                    self.assertEqual(codes, [m, m + 1], (p, wmin, m))
                self.assertEqual(ftb_model.interval_codes(config, [min(ONE, 2 ** 40)]).tolist(),
                                 [0 if ONE < limit else
                                  1 + max(m for m in range(p + 1) if ONE >= limit * 2 ** m)])

    def test_register_fields(self):
        registers = program([("CONTACT", 0xABCD0075)])
        config = registers.start_frame()
        self.assertEqual((config.contact, config.proposal, config.p, config.wmin),
                         (5, True, 3, 0xABCD))
        self.assertEqual(ftb_model.OFFSETS["PERF_PROPOSAL"], 0x168)
        self.assertEqual(ftb_model.OFFSETS["PERF_MAIN"], 0x16C)
        for offset in (0x168, 0x16C):
            self.assertTrue(registers.write(offset, 1))

    def test_descriptor_version_4(self):
        live = dict(ftb_model.Registers().values)
        words = [0] * 64
        words[16] = 0x0202
        words[39] = 0x12340056
        for version in range(8):
            config = ftb_model.descriptor_config(words, version, live)
            if version < 4:
                self.assertEqual((config.contact, config.proposal, config.p, config.wmin),
                                 (6, False, 0, 0), version)
                self.assertEqual(config.values[0x09C], 6)
            else:
                self.assertEqual((config.contact, config.proposal, config.p, config.wmin),
                                 (6, True, 2, 0x1234), version)
        registers = ftb_model.Registers()
        registers.write(0x180, 4 << 1)
        self.assertTrue(registers.descriptor_frame(words).proposal)
        registers.write(0x180, 3 << 1)
        self.assertFalse(registers.descriptor_frame(words).proposal)

    def test_intervals_and_anchors(self):
        config = self.config(2, 0)
        k = np.array([1, 2, 5, 9, 10, 11, 17, 12, 13, 14, 15, 16])
        owner = np.array([0] * 7 + [1] * 5)
        samples = {"owner": owner, "k": k, "count": np.array([7, 5])}
        cut = ftb_model.intervals(config, samples)
        self.assertEqual(k[cut["anchor"]].tolist(), [1, 5, 9, 17, 12, 16])
        self.assertEqual(cut["number"].tolist(), [0, 1, 2, 4, 3, 4])
        # ray 1 starts at grid point 12 from a hint, so interval 3 is its first
        self.assertEqual(cut["contact"].tolist(), [True, False, False, True, True, False])
        self.assertEqual(cut["count"].tolist(), [4, 2])

    def test_main_points(self):
        # S = 8, one interval anchored at 3 with occupied points 3, 4, 5 and 7
        k = np.array([3, 4, 5, 7])
        samples = {"owner": np.zeros(4, dtype=np.int64), "k": k, "t": 100 * k,
                   "pos": np.zeros((3, 4), dtype=np.int64), "count": np.array([4])}
        expected = {0: [], 1: [3], 2: [3, 7], 3: [3, 5, 7], 4: [3, 4, 5, 7]}
        for code, points in expected.items():
            config = self.config(3, 0)
            cut = ftb_model.intervals(config, samples)
            weights = {"code": np.array([code])}
            main = ftb_model.main_samples(config, samples, cut, weights, np.array([1]))
            self.assertEqual(main["k"].tolist(), points, code)
            self.assertEqual(main["contact"].tolist(), [True, False, False, False][:len(points)])
            if points:
                self.assertEqual(set(main["step"].tolist()), {8 >> (code - 1)})
        # an interval of a segment not taken gives no main sample
        main = ftb_model.main_samples(config, samples, cut, {"code": np.array([4])}, np.array([0]))
        self.assertEqual(main["k"].tolist(), [])

    def test_deltas_saturate(self):
        config = with_contact(program([("DT", 0x200000)]).start_frame(), scene.contact_word(3, 0))
        self.assertEqual(ftb_model.proposal_delta(config, 8), (1 << 24) - 1)
        self.assertEqual(ftb_model.proposal_delta(config, 4), 0x800000)
        frame = render_case("proposal_dt_sat_wmax")
        self.assertEqual(frame.counts["main"], frame.counts["hits"])


class ProposalHeadTest(unittest.TestCase):
    def test_head_zero_unchanged(self):
        raw = MlpTest.features(self, 2000)
        self.assertTrue(np.array_equal(mlp.evaluate_array(raw, mlp.MAIN), mlp.evaluate_array(raw)))

    def test_vector_form_and_controls(self):
        raw = MlpTest.features(self, 3000)
        for value in (h(512.0), h(700.0), h(1023.5), h(1024.0), h(-512.0), h(-700.0),
                      h(-1023.5), h(-1024.0), h(511.75), 0x7E00, 0x7C00):
            raw[100 + value % 50, 31] = value
        vector = mlp.evaluate_array(raw, mlp.PROPOSAL)
        for i in range(len(raw)):
            self.assertEqual(tuple(int(x) for x in vector[i]),
                             mlp.evaluate([int(x) for x in raw[i]], mlp.PROPOSAL))
        base = [0] * 32
        for value, sigma in ((h(512.0), fp16.POS_INF), (h(1023.5), fp16.POS_INF),
                             (h(-600.0), fp16.NAN), (h(1024.0), 0), (h(511.75), 0), (0x7E00, 0)):
            features = list(base)
            features[31] = value
            self.assertEqual(mlp.evaluate(features, mlp.PROPOSAL)[0], sigma, hex(value))
            self.assertEqual(mlp.evaluate(features, mlp.MAIN)[0], 0, hex(value))
        features = list(base)
        features[0], features[2], features[4] = h(0.5), h(0.25), h(1.0)
        # 24 (0.5 + 0.25) - 3, the hashed levels take no part
        self.assertEqual(mlp.evaluate(features, mlp.PROPOSAL), (h(15.0), 0, 0, 0))
        features[30] = h(-600.0)
        features[31] = h(700.0)
        self.assertEqual(mlp.evaluate(features, mlp.PROPOSAL)[0], 0xBC00)

    def test_c_function_matches(self):
        with tempfile.TemporaryDirectory() as folder:
            library = os.path.join(folder, "mlp.so")
            subprocess.run(["gcc", "-O2", "-shared", "-fPIC", "-DFTB_MLP_STANDALONE",
                            "-o", library, MLP_C], check=True)
            function = ctypes.CDLL(library).ftb_mlp_eval_head
            function.argtypes = [ctypes.POINTER(ctypes.c_uint32), ctypes.c_uint8,
                                 ctypes.POINTER(ctypes.c_uint32)]
            raw = MlpTest.features(self, 6000)
            raw[:300, 31] = fp16.vfrom_float(np.linspace(-1100.0, 1100.0, 300))
            words = (raw[:, 0::2] | (raw[:, 1::2] << 16)).astype(np.uint32)
            feat = (ctypes.c_uint32 * 16)()
            result = (ctypes.c_uint32 * 2)()
            for head in (mlp.MAIN, mlp.PROPOSAL):
                vector = mlp.evaluate_array(raw, head)
                for i in range(len(raw)):
                    feat[:] = [int(w) for w in words[i]]
                    function(feat, head, result)
                    got = (result[0] & 0xFFFF, result[0] >> 16, result[1] & 0xFFFF,
                           result[1] >> 16)
                    self.assertEqual(got, tuple(int(x) for x in vector[i]), (head, i))


def frame_with(name, word, keep=False):
    image, writes = scene.build(name)
    config = with_contact(program_writes(writes).start_frame(), word)
    return ftb_model.render(config, ftb_model.Scene(image), keep=keep), image


def program_writes(writes):
    registers = ftb_model.Registers()
    for offset, value in writes:
        registers.write(offset, value)
    registers.load_scene()
    return registers


class ProposalFrameTest(unittest.TestCase):
    def test_wmin_zero_equals_plain(self):
        for name in ("small", "proposal_sheets_p0", "proposal_inf", "specials"):
            image, writes = scene.build(name)
            config = program_writes(writes).start_frame()
            view = ftb_model.Scene(image)
            plain = ftb_model.render(with_contact(config, config.contact), view)
            for p in range(4):
                frame = ftb_model.render(with_contact(config, scene.contact_word(p, 0,
                                                                                 config.contact)),
                                         view)
                self.assertTrue(same_frame(frame, plain), (name, p))
                self.assertEqual(frame.counts["main"], plain.counts["composited"], (name, p))
                self.assertEqual(frame.counts["terminated"], plain.counts["terminated"])

    def test_against_scalar_rays(self):
        # the sheets, main segments of n = 0, a termination inside a proposal segment with
        # intervals left, T_P below W inside a proposal segment, and the content scene
        seen = {"empty_main": 0, "cut_short": 0, "stopped": 0}
        for name, step in (("proposal_sheets_p1", 41), ("proposal_sheets_n0", 41),
                           ("proposal_term", 17), ("proposal_stop", 17), ("proposal_small_b", 7)):
            image, writes = scene.build(name)
            view = ftb_model.Scene(image)
            frame = ftb_model.render(program_writes(writes).start_frame(), view, keep=True)
            config, acc = frame.config, frame.acc
            hit = frame.samples["hit_index"]
            for r in range(0, len(hit), step):
                state, stats = proposal_ray_scalar(config, image, view, frame.rays, hit[r],
                                                   int(frame.samples["first_point"][r]))
                front = state["proposal_front"] if config.wmin else state["front"]
                self.assertEqual((int(acc["trans"][r]), [int(c) for c in acc["color"][r]],
                                  int(acc["depth"][r]),
                                  int(acc["front"][r]) if acc["found"][r] else None,
                                  bool(acc["terminated"][r])),
                                 (state["T"], state["C"], state["D"], front, stats["terminated"]),
                                 (name, r))
                self.assertEqual((int(frame.proposal["segments"]["taken"][r]), int(acc["used"][r]),
                                  int(frame.proposal["ray_segments"][r])),
                                 (stats["proposal"], stats["main"], stats["segments"]), (name, r))
                for key in seen:
                    seen[key] += int(stats[key])
        for key, count in seen.items():
            self.assertGreater(count, 0, key)

    def test_counts(self):
        for name in ("proposal_sheets_p2", "proposal_term", "proposal_small_b"):
            frame = render_case(name)
            counts = frame.counts
            self.assertEqual(counts["composited"], counts["proposal"] + counts["main"])
            self.assertEqual(counts["issued"], counts["composited"])
            self.assertGreaterEqual(counts["occupied"], counts["composited"])
            self.assertEqual(counts["segments"], int(frame.proposal["ray_segments"].sum()))
            self.assertEqual(counts["proposal"], int(frame.proposal["segments"]["taken"].sum()))

    def test_sheet_offsets(self):
        for p in range(4):
            frame = render_case(f"proposal_sheets_p{p}")
            cut, weights = frame.proposal["cut"], frame.proposal["weights"]
            offsets = frame.samples["k"][cut["anchor"]] % (1 << p)
            coded = set(offsets[(weights["code"] > 0) & frame.proposal["in_taken"]].tolist())
            self.assertEqual(coded, set(range(1 << p)), p)
            # every sheet point of an interval with a code above zero holds a main sample
            main = frame.proposal["main"]
            self.assertTrue(np.all(np.isin(frame.samples["k"][cut["anchor"]][
                (weights["code"] > 0) & frame.proposal["in_taken"]], main["k"])))

    def test_special_proposal_sigma(self):
        for name, special in (("proposal_inf", fp16.POS_INF), ("proposal_nan", None)):
            frame = render_case(name)
            sigma = frame.proposal["weights"]["sigma"]
            if special is None:
                self.assertTrue(np.any(((sigma & 0x7C00) == 0x7C00) & ((sigma & 0x3FF) != 0)))
            else:
                self.assertTrue(np.any(sigma == special))
        # proposal sigma +inf leaves T_P at zero, so no later interval has a code
        frame = render_case("proposal_inf")
        weights, cut = frame.proposal["weights"], frame.proposal["cut"]
        opaque = np.nonzero(weights["sigma"] == fp16.POS_INF)[0]
        self.assertTrue(np.all(weights["trans_after"][opaque] == 0))

    def test_all_codes_zero(self):
        frame = render_case("proposal_wmax_p0")
        self.assertEqual(frame.counts["main"], 0)
        self.assertGreater(frame.counts["proposal"], 0)
        plain, _image = frame_with("proposal_wmax_p0", 0x7)
        # the main record stays at its initial values: every pixel is the background
        background = frame.rgba[0]
        self.assertTrue(np.all(frame.rgba == background))
        self.assertTrue(np.all(frame.depth == 0))
        self.assertEqual(int(background[3]), 0)
        # the fronts, and so the hints, come from the proposal samples
        self.assertTrue(np.any(frame.hint > 0))
        self.assertGreater(plain.counts["composited"], 0)

    def test_after_termination(self):
        found, _base, frames = run_case.run_sequence("proposal_after_term")
        first, second = frames[0][1], frames[1][1]
        self.assertGreater(first.counts["terminated"], 0)
        self.assertFalse(first.config.proposal)
        self.assertTrue(second.config.proposal)
        again = ftb_model.render(second.config, ftb_model.Scene(found.image))
        self.assertTrue(same_frame(second, again))

    def test_hinted_start_rounds_down(self):
        image, regs = scene.hint_content(np.random.default_rng(scene.SEED))
        registers = program_writes(scene.register_writes(regs))
        for name, value in (("HINT_CTRL", scene.hint_ctrl(read=False)), ("MARGIN", 0),
                            ("CONTACT", scene.contact_word(2, 0x0100))):
            registers.write(ftb_model.OFFSETS[name], value)
        view = ftb_model.Scene(image)
        first = ftb_model.render(registers.start_frame(), view)
        registers.write(ftb_model.OFFSETS["HINT_CTRL"], scene.hint_ctrl())
        registers.write(ftb_model.OFFSETS["PREV_HINT_BASE_LO"], 0x100000)
        config = registers.start_frame()
        hinted = ftb_model.render(config, view, prev_surface=first.hint_surface(), keep=True)
        start = hinted.samples["first_point"]
        self.assertGreater(hinted.counts["hinted"], 0)
        self.assertTrue(np.all(start % 4 == 0))
        self.assertEqual(hinted.counts["hint_skipped"], int(start.sum()))
        plain = dict(config.values)
        plain[0x09C] = 0x7
        k0 = ftb_model.render(ftb_model.FrameConfig(plain), view, prev_surface=first.hint_surface(),
                              keep=True).samples["first_point"]
        self.assertTrue(np.array_equal(start, k0 & ~3))
        unhinted = dict(config.values)
        unhinted[0x014] = 0
        self.assertTrue(same_frame(hinted, ftb_model.render(ftb_model.FrameConfig(unhinted), view)))

    def test_float_model(self):
        image, writes = scene.build("proposal_small_b")
        config = program_writes(writes).start_frame()
        view = ftb_model.Scene(image)
        zero = with_contact(config, scene.contact_word(2, 0))
        plain = with_contact(config, config.contact)
        self.assertTrue(np.array_equal(ftb_float.render(zero, view)[0],
                                       ftb_float.render(plain, view)[0]))
        counts = {}
        ftb_float.render(config, view, counts=counts)
        self.assertTrue(np.any(counts["codes"] < 3) and np.any(counts["codes"] == 3))

    @long_test
    def test_wmin_zero_long(self):
        for base in ("content", "soft"):
            plain = render_case(f"proposal_{base}_w0_p0")
            image, writes = scene.build(f"proposal_{base}_w0_p0")
            config = program_writes(writes).start_frame()
            reference = ftb_model.render(with_contact(config, config.contact),
                                         ftb_model.Scene(image))
            self.assertTrue(same_frame(plain, reference), base)
            for p in range(1, 4):
                self.assertTrue(same_frame(render_case(f"proposal_{base}_w0_p{p}"), reference),
                                (base, p))

    @long_test
    def test_hinted_sequences(self):
        for name in ("proposal_hint_soft", "proposal_hint_soft_w0"):
            found, _base, frames = run_case.run_sequence(name)
            view = ftb_model.Scene(found.image)
            for k, (_writes, frame) in enumerate(frames):
                values = dict(frame.config.values)
                values[0x014] = 0
                plain = ftb_model.render(ftb_model.FrameConfig(values), view)
                self.assertTrue(same_frame(frame, plain), (name, k))
                if k:
                    self.assertGreater(frame.counts["hinted"], 0)

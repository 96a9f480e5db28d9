import ctypes
import math
import os
import subprocess
import sys
import tempfile
import unittest

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import fp16  # noqa: E402
import ftb_model  # noqa: E402
import mlp  # noqa: E402
import run_case  # noqa: E402
import scene  # noqa: E402
from ftb_model import ONE  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
MLP_C = os.path.join(HERE, "..", "tb", "ftb_mlp_func.c")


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
        config = type("Config", (), {"dt": 0x4000})()
        result = np.array([[sigma, red, h(0.25), h(2.0)]])
        return ftb_model.composite(config, samples, result)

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


class FrameTest(unittest.TestCase):
    def test_miss_gives_background(self):
        writes = camera((0.5, 0.5, -1.0), -1) + [("BG_RG", 0x4000 | (0xFFFF << 16)),
                                                   ("BG_B", 0x0100)]
        config = program(writes).start_frame()
        frame = ftb_model.render(config, ftb_model.Scene(b""))
        self.assertEqual(frame.counts["hits"], 0)
        self.assertEqual(frame.counts["emitted"], 0)
        expected = [0x3800, 0x3C00, h(2.0 ** -7), 0]
        self.assertTrue(np.all(frame.rgba == np.array(expected)))
        self.assertTrue(np.all(frame.depth == 0))

    def test_axis_ray(self):
        writes = camera((0.5, 0.5, -1.0)) + [("DT", 0x8000)]
        config = program(writes).start_frame()
        rays = ftb_model.generate_rays(config)
        centre = 15 * 32 + 15
        self.assertTrue(rays["hit"][centre])
        self.assertLessEqual(abs(int(rays["t_near"][centre]) - (1 << 19)), 2)
        self.assertLessEqual(abs(int(rays["t_far"][centre]) - (1 << 20)), 2)
        self.assertLessEqual(abs(int(rays["dir"][2][centre]) - (1 << 22)), 1 << 8)
        self.assertEqual(int(rays["dir"][0][centre]), 0)
        frame = ftb_model.render(config, ftb_model.Scene(b""), keep=True)
        span = int(rays["t_far"][centre] - rays["t_near"][centre])
        where = list(frame.samples["hit_index"]).index(centre)
        self.assertEqual(int(frame.samples["count"][where]), span // 0x8000 + 1)
        self.assertEqual(frame.counts["rays"], 1024)
        # an empty scene leaves every pixel at the zero background
        self.assertTrue(np.all(frame.rgba == 0))

    def test_segments_follow_table(self):
        writes = camera((0.5, 0.5, -1.0)) + [("DT", 0x1000), ("SEG_TABLE", 0x00000033)]
        config = program(writes).start_frame()
        frame = ftb_model.render(config, ftb_model.Scene(b""))
        histogram = frame.counts["segment_samples"]
        # transmittance stays 1 in an empty scene, so every segment is of band 0
        self.assertEqual(sum(int(n) * c for n, c in histogram.items()), frame.counts["emitted"])
        self.assertLessEqual(set(histogram), {"1", "2", "3"})
        self.assertGreater(histogram["3"], frame.counts["hits"])


class RegisterTest(unittest.TestCase):
    def test_reset_and_access(self):
        registers = ftb_model.Registers()
        self.assertEqual(registers.read(0x000), (0x46544201, False))
        self.assertEqual(registers.read(0x0C4), (22 | (1 << 16), False))
        self.assertEqual(registers.read(0x064), (0x400000, False))
        self.assertTrue(registers.write(0x000, 1))
        self.assertTrue(registers.write(0x022, 1))
        self.assertTrue(registers.write(0x200, 1))
        self.assertEqual(registers.read(0x200), (0, True))
        self.assertFalse(registers.write(0x020, 0xFFFFFFFF))
        self.assertEqual(registers.read(0x020)[0], 0xFFFFF000)
        self.assertFalse(registers.write(0x0C0, 0xFFFFFFFF, strobe=0x5))
        self.assertEqual(registers.read(0x0C0)[0], 0x100FF)
        self.assertFalse(registers.write(0x004, 1))
        self.assertEqual(registers.read(0x004), (0, False))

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

    def test_shadow_copy(self):
        registers = program([("DT", 0x1234)])
        config = registers.start_frame()
        registers.write(ftb_model.OFFSETS["DT"], 0x5678)
        self.assertEqual(config.dt, 0x1234)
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
        self.assertEqual(frame.counts["hits"], frame.counts["rays"])
        self.assertTrue(np.all((frame.samples["pos"] >> 20) == 0))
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
        hit = frame.rays["hit"]
        self.assertGreater(int(hit.sum()), 0)
        self.assertTrue(np.all(frame.rgba == frame.rgba[0]))
        self.assertEqual(int(frame.rgba[0, 3]), 0)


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


if __name__ == "__main__":
    unittest.main()

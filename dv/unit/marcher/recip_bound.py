"""Check that the marcher's skip bound never exceeds 2^38 / |d| for any direction component.

The reciprocal is computed as the specification's Camera section gives it, for every
magnitude from 2^10 to 2^23. The bound is the reciprocal less its 2^-13 share and one,
and 2^28 on a parallel axis.
"""

import sys

import numpy as np

RECIP_SEED = np.array([
    65028, 64035, 63072, 62138, 61231, 60350, 59494, 58662, 57852, 57065, 56299, 55554,
    54828, 54120, 53431, 52759, 52103, 51464, 50840, 50231, 49637, 49056, 48489, 47935,
    47393, 46864, 46346, 45839, 45344, 44859, 44384, 43919, 43464, 43019, 42582, 42154,
    41734, 41323, 40920, 40525, 40137, 39756, 39383, 39017, 38657, 38304, 37958, 37617,
    37283, 36954, 36631, 36314, 36003, 35696, 35395, 35099, 34808, 34521, 34239, 33962,
    33689, 33421, 33157, 32897], dtype=np.int64)

MARGIN_SHIFT = 13
PARALLEL_LIMIT = 1 << 10
PARALLEL_BOUND = 1 << 28


def shift(x, s):
    return np.where(s >= 0, x << np.maximum(s, 0), x >> np.maximum(-s, 0))


def main():
    a = np.arange(PARALLEL_LIMIT, (1 << 23) + 1, dtype=np.int64)
    e = np.floor(np.log2(a)).astype(np.int64)
    e = np.where((1 << (e + 1)) <= a, e + 1, e)
    e = np.where((1 << e) > a, e - 1, e)
    m = shift(a, 15 - e)
    y = RECIP_SEED[(m >> 9) & 63]
    for _ in range(2):
        b = (m * y) >> 15
        c = (1 << 17) - b
        y = (y * c) >> 16
    inv = shift(y, 22 - e)
    bound = inv - (inv >> MARGIN_SHIFT) - 1
    worst = np.max(bound * a)
    over = np.max(inv * a) / 2.0 ** 38 - 1
    print(f"reciprocal overestimate at most {over:.3e}, bound times |d| at most {worst / 2.0 ** 38:.6f} of 2^38")
    failed = worst > (1 << 38) or PARALLEL_BOUND * (PARALLEL_LIMIT - 1) > (1 << 38)
    if failed:
        print("skip bound: FAIL")
        return 1
    print("skip bound: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())

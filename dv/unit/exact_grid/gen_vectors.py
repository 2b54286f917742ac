#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py
# Exact grid conversion vectors
# ============================================================================

import os
import sys
from fractions import Fraction

import ml_dtypes
import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import exact_word as xw  # noqa: E402

FRAC_MASK = (1 << xw.FRAC_BITS) - 1

# Right-shift distance d of a normal operand: x / u = mantissa x 2^-d
DIST_BASE = xw.EXP_BIAS + xw.FRAC_BITS - xw.GRID_BIAS


def make_bits(sign, exp, frac):
    return (sign << 31) | (exp << xw.FRAC_BITS) | (frac & FRAC_MASK)


def random_scale(rng):
    return int(rng.integers(xw.SCALE_MIN, xw.SCALE_MAX + 1))


def operand_at(rng, distance, mantissa, sign):
    """Operand whose grid quotient is mantissa x 2^-distance, at some scale."""
    scales = [s for s in range(xw.SCALE_MIN, xw.SCALE_MAX + 1) if 1 <= DIST_BASE + s - distance <= 254]
    scale = scales[int(rng.integers(0, len(scales)))]
    return make_bits(sign, DIST_BASE + scale - distance, mantissa), scale


def sweep_exponents(rng):
    """Every exponent at every scale, with end and random fractions."""
    cases = []
    for exp in range(256):
        for scale in range(xw.SCALE_MIN, xw.SCALE_MAX + 1):
            for frac in (0, FRAC_MASK, int(rng.integers(0, 1 << 23)), int(rng.integers(0, 1 << 23))):
                cases.append((make_bits(int(rng.integers(0, 2)), exp, frac), scale))
    return cases


def e5m2_values():
    """Every E5M2 code at every scale, as the upcast forms it."""
    codes = np.arange(256, dtype=np.uint8).view(ml_dtypes.float8_e5m2).astype(np.float64)
    cases = []
    for code, value in enumerate(codes.tolist()):
        for scale in range(xw.SCALE_MIN, xw.SCALE_MAX + 1):
            if np.isnan(value):
                cases.append((xw.DEFAULT_NAN, scale))
            elif np.isinf(value):
                cases.append((xw.NEG_INF if value < 0 else xw.POS_INF, scale))
            elif value == 0:
                cases.append(((code >> 7) << 31, scale))
            else:
                cases.append((xw.fp32_bits(Fraction(value) * Fraction(2) ** scale), scale))
    return cases


def ties(rng):
    """Quotients of exactly half a unit at every distance, some moved one place."""
    cases = []
    for distance in range(1, 25):
        for _ in range(200):
            high = int(rng.integers(0, 1 << 23)) >> distance << distance
            mantissa = (1 << 23) | high | (1 << (distance - 1))
            if rng.integers(0, 3) == 0:
                mantissa += int(rng.integers(-1, 2))
            cases.append(operand_at(rng, distance, mantissa & FRAC_MASK, int(rng.integers(0, 2))))
    return cases


def clamps(rng):
    """Distances about the clamp at 2^61 units, with end mantissas."""
    cases = []
    for distance in range(-40, -34):
        for frac in (0, 1, FRAC_MASK - 1, FRAC_MASK):
            for sign in (0, 1):
                cases.append(operand_at(rng, distance, frac, sign))
    for _ in range(4000):
        distance = int(rng.integers(-70, -30))
        cases.append(operand_at(rng, distance, int(rng.integers(0, 1 << 23)), int(rng.integers(0, 2))))
    return cases


def window(rng, n):
    """Random mantissas at distances from the clamp to below half a unit."""
    cases = []
    for _ in range(n):
        distance = int(rng.integers(-40, 30))
        cases.append(operand_at(rng, distance, int(rng.integers(0, 1 << 23)), int(rng.integers(0, 2))))
    return cases


def specials(rng):
    """Zeros, subnormals, infinities and NaNs of every scale."""
    cases = []
    for scale in range(xw.SCALE_MIN, xw.SCALE_MAX + 1):
        for sign in (0, 1):
            for exp, frac in ((0, 0), (0, 1), (0, FRAC_MASK), (255, 0), (255, 1), (255, 1 << 22), (255, FRAC_MASK)):
                cases.append((make_bits(sign, exp, frac), scale))
    return cases


def randoms(rng, n):
    bits = rng.integers(0, 1 << 32, size=n, dtype=np.uint64).tolist()
    return [(int(b), random_scale(rng)) for b in bits]


def build(rng):
    e5m2 = e5m2_values()
    cases = sweep_exponents(rng) + e5m2 + ties(rng) + clamps(rng) + window(rng, 60000) + specials(rng)
    cases += randoms(rng, 100000)

    # E5M2 elements land on the grid exactly
    assert all(xw.grid(bits, scale)[1] == 0 for bits, scale in e5m2)

    rows = []
    for index in rng.permutation(len(cases)).tolist():
        bits, scale = cases[index]
        word, flag = xw.grid(bits, scale)
        rows.append([(bits, 32), (scale, xw.SCALE_BITS), (word, 64), (flag, 1)])
    return rows


if __name__ == "__main__":
    xw.main(build)

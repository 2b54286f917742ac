#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py
# fp32 adder, minimum and maximum vectors
# ============================================================================

import argparse
import os

import numpy as np

SIGN = np.uint32(0x80000000)
EXP_MASK = np.uint32(0x7F800000)
FRAC_MASK = np.uint32(0x007FFFFF)
DEFAULT_NAN = np.uint32(0x7FC00000)
MAX_FINITE = np.uint32(0x7F7FFFFF)

REDUCE_SUM = 0
REDUCE_MIN = 1
REDUCE_MAX = 2


def make_bits(sign, exp, frac):
    sign = np.asarray(sign, dtype=np.uint32) & 1
    exp = np.asarray(exp, dtype=np.uint32) & 0xFF
    frac = np.asarray(frac, dtype=np.uint32) & FRAC_MASK
    return (sign << 31) | (exp << 23) | frac


def field_exp(bits):
    return ((bits >> 23) & 0xFF).astype(np.int64)


def reference_add(a, b):
    """Sum and range bit of the sum operator."""
    a = np.asarray(a, dtype=np.uint32)
    b = np.asarray(b, dtype=np.uint32)

    # Subnormal operands become zero of the same sign
    a_in = np.where(field_exp(a) == 0, a & SIGN, a)
    b_in = np.where(field_exp(b) == 0, b & SIGN, b)

    with np.errstate(all="ignore"):
        total = a_in.view(np.float32) + b_in.view(np.float32)
    bits = total.view(np.uint32).copy()

    # The sum of two normal numbers is a multiple of 2^-149, so a subnormal
    # IEEE sum is exact and non-zero, and an infinite one of finite operands
    # rounded past the largest finite value.
    exp = field_exp(bits)
    frac = bits & FRAC_MASK
    finite = (field_exp(a_in) != 255) & (field_exp(b_in) != 255)
    clamped = finite & (exp == 255)
    flushed = (exp == 0) & (frac != 0)
    bits = np.where((exp == 255) & (frac != 0), DEFAULT_NAN, bits)
    bits = np.where(flushed, bits & SIGN, bits)
    bits = np.where(clamped, (bits & SIGN) | MAX_FINITE, bits)
    return bits.astype(np.uint32), (clamped | flushed).astype(np.uint32)


def read_operand(bits):
    """Subnormal operands are read as zero of their sign."""
    bits = np.asarray(bits, dtype=np.uint32)
    return np.where(field_exp(bits) == 0, bits & SIGN, bits).astype(np.uint32)


def is_nan(bits):
    return (field_exp(bits) == 255) & ((bits & FRAC_MASK) != 0)


def order_key(bits):
    """Integer key in the order of IEEE 754-2019 minimum, -0 below +0."""
    magnitude = (bits & np.uint32(0x7FFFFFFF)).astype(np.int64)
    return np.where((bits & SIGN) != 0, -magnitude - 1, magnitude)


# numpy's minimum and maximum neither order -0 below +0 nor return the
# default NaN, so both are written out here.
def reference_order(a, b, take_max):
    a = read_operand(a)
    b = read_operand(b)
    a_first = order_key(a) <= order_key(b)
    if take_max:
        a_first = ~a_first
    picked = np.where(a_first, a, b)
    return np.where(is_nan(a) | is_nan(b), DEFAULT_NAN, picked).astype(np.uint32)


def reference(reduce, a, b):
    """Result and range bit; minimum and maximum never set range."""
    total, sum_range = reference_add(a, b)
    result = np.where(
        reduce == REDUCE_MIN,
        reference_order(a, b, False),
        np.where(reduce == REDUCE_MAX, reference_order(a, b, True), total),
    ).astype(np.uint32)
    return result, np.where(reduce == REDUCE_SUM, sum_range, 0).astype(np.uint32)


def random_bits(rng, n):
    return rng.integers(0, 1 << 32, size=n, dtype=np.uint64).astype(np.uint32)


def random_frac(rng, n):
    return rng.integers(0, 1 << 23, size=n, dtype=np.uint64).astype(np.uint32)


def random_sign(rng, n):
    return rng.integers(0, 2, size=n).astype(np.uint32)


def build_stimulus(rng):
    groups = []

    # Uniform bit patterns
    n = 60000
    groups.append((random_bits(rng, n), random_bits(rng, n)))

    # Near-equal magnitudes, opposite signs
    n = 30000
    a = make_bits(random_sign(rng, n), rng.integers(1, 255, n), random_frac(rng, n))
    delta = rng.integers(-300, 301, n).astype(np.int64)
    mag = (a & np.uint32(0x7FFFFFFF)).astype(np.int64) + delta
    mag = np.clip(mag, 0, 0x7F7FFFFF).astype(np.uint32)
    b = mag | ((a & SIGN) ^ SIGN)
    groups.append((a, b))

    # Exponent differences 0..30
    n = 62000
    exp_a = rng.integers(32, 255, n)
    diff = rng.integers(0, 31, n)
    a = make_bits(random_sign(rng, n), exp_a, random_frac(rng, n))
    b = make_bits(random_sign(rng, n), exp_a - diff, random_frac(rng, n))
    swap = rng.integers(0, 2, n).astype(bool)
    groups.append((np.where(swap, b, a), np.where(swap, a, b)))

    # Subnormal operands
    n = 12000
    a = make_bits(random_sign(rng, n), 0, random_frac(rng, n))
    b = np.where(
        rng.integers(0, 2, n).astype(bool),
        make_bits(random_sign(rng, n), 0, random_frac(rng, n)),
        make_bits(random_sign(rng, n), rng.integers(1, 8, n), random_frac(rng, n)),
    )
    groups.append((a, b))

    # Zeros of both signs
    n = 6000
    zero = make_bits(random_sign(rng, n), 0, 0)
    other = np.where(rng.integers(0, 4, n) == 0, make_bits(random_sign(rng, n), 0, 0), random_bits(rng, n))
    groups.append((zero, other))
    groups.append((other, zero))

    # Infinities and NaNs against everything
    n = 12000
    special = np.where(
        rng.integers(0, 2, n).astype(bool),
        make_bits(random_sign(rng, n), 255, 0),
        make_bits(random_sign(rng, n), 255, rng.integers(1, 1 << 23, n)),
    )
    other = np.where(rng.integers(0, 3, n) == 0, make_bits(random_sign(rng, n), 255, 0), random_bits(rng, n))
    groups.append((special, other))
    groups.append((other, special))

    # Ties: the smaller operand is worth half an ulp, or odd multiples of it
    n = 24000
    exp_a = rng.integers(30, 255, n)
    shift = rng.integers(23, 27, n)
    frac_a = np.where(rng.integers(0, 4, n) == 0, FRAC_MASK, random_frac(rng, n))
    a = make_bits(random_sign(rng, n), exp_a, frac_a)
    frac_b = np.where(rng.integers(0, 2, n).astype(bool), 0, rng.integers(0, 8, n).astype(np.uint32) << 20)
    b = make_bits(random_sign(rng, n), exp_a - shift, frac_b)
    groups.append((a, b))

    # Near overflow
    n = 16000
    a = make_bits(random_sign(rng, n), rng.integers(250, 255, n), random_frac(rng, n))
    b = make_bits(random_sign(rng, n), rng.integers(250, 255, n), random_frac(rng, n))
    groups.append((a, b))

    # Results near 2^-126
    n = 24000
    a = make_bits(random_sign(rng, n), rng.integers(1, 4, n), random_frac(rng, n))
    b = make_bits(random_sign(rng, n), rng.integers(1, 4, n), random_frac(rng, n))
    groups.append((a, b))

    # Clamps: sums just past the largest finite value, both signs
    n = 8000
    sign = random_sign(rng, n)
    a = make_bits(sign, 254, FRAC_MASK - rng.integers(0, 4, n).astype(np.uint32))
    b = make_bits(sign, rng.integers(231, 255, n), random_frac(rng, n))
    groups.append((a, b))
    groups.append((b, a))

    # Sums within an ulp of the clamp threshold, half an ulp (2^103) above
    # the largest finite value
    n = 8000
    sign = random_sign(rng, n)
    a = make_bits(sign, 254, FRAC_MASK - rng.integers(0, 2, n).astype(np.uint32))
    b = make_bits(sign, rng.integers(228, 232, n), rng.integers(0, 1 << 23, n) >> rng.integers(0, 24, n))
    groups.append((a, b))

    # Opposite clamped values cancel to +0 without range
    n = 2000
    x = make_bits(random_sign(rng, n), 254, FRAC_MASK - rng.integers(0, 3, n).astype(np.uint32))
    groups.append((x, x ^ SIGN))

    # Flushes: opposite normals whose difference falls below 2^-126
    n = 12000
    a = make_bits(random_sign(rng, n), rng.integers(1, 3, n), random_frac(rng, n))
    mag = (a & np.uint32(0x7FFFFFFF)).astype(np.int64) - rng.integers(-(1 << 23), 1 << 23, n)
    mag = np.clip(mag, 1 << 23, 0x017FFFFF).astype(np.uint32)
    groups.append((a, mag | ((a & SIGN) ^ SIGN)))

    # x plus a zero of either sign
    n = 6000
    x = random_bits(rng, n)
    groups.append((x, make_bits(random_sign(rng, n), 0, 0)))

    a = np.concatenate([g[0] for g in groups]).astype(np.uint32)
    b = np.concatenate([g[1] for g in groups]).astype(np.uint32)
    order = rng.permutation(a.size)
    return a[order], b[order]


def build_order_stimulus(rng):
    groups = []

    # Uniform bit patterns
    n = 20000
    groups.append((random_bits(rng, n), random_bits(rng, n)))

    # NaN against everything, either side
    n = 3000
    nan = make_bits(random_sign(rng, n), 255, rng.integers(1, 1 << 23, n))
    other = random_bits(rng, n)
    groups.append((nan, other))
    groups.append((other, nan))

    # Signed zeros and subnormals read as zeros, in both orders
    zeros = [0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF]
    pairs = [(x, y) for x in zeros for y in zeros]
    groups.append((np.array([x for x, _ in pairs], dtype=np.uint32), np.array([y for _, y in pairs], dtype=np.uint32)))

    # Infinities, largest and smallest normals, against everything
    edges = np.array([0x7F800000, 0xFF800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x00800000, 0x80800000], dtype=np.uint32)
    n = 6000
    edge = edges[rng.integers(0, edges.size, n)]
    other = np.where(rng.integers(0, 3, n) == 0, edges[rng.integers(0, edges.size, n)], random_bits(rng, n))
    groups.append((edge, other))
    groups.append((other, edge))

    # Equal values and equal magnitudes of opposite sign
    n = 4000
    x = random_bits(rng, n)
    groups.append((x, x.copy()))
    groups.append((x, x ^ SIGN))

    # Magnitudes one apart, both signs
    n = 6000
    a = make_bits(random_sign(rng, n), rng.integers(1, 255, n), random_frac(rng, n))
    step = np.where(rng.integers(0, 2, n).astype(bool), 1, -1).astype(np.int64)
    mag = np.clip((a & np.uint32(0x7FFFFFFF)).astype(np.int64) + step, 0, 0x7F7FFFFF).astype(np.uint32)
    b = mag | np.where(rng.integers(0, 2, n).astype(bool), a & SIGN, (a & SIGN) ^ SIGN).astype(np.uint32)
    groups.append((a, b))

    a = np.concatenate([g[0] for g in groups]).astype(np.uint32)
    b = np.concatenate([g[1] for g in groups]).astype(np.uint32)
    order = rng.permutation(a.size)
    return a[order], b[order]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    sum_a, sum_b = build_stimulus(rng)
    parts = [(np.full(sum_a.size, REDUCE_SUM), sum_a, sum_b)]
    for reduce in (REDUCE_MIN, REDUCE_MAX):
        order_a, order_b = build_order_stimulus(rng)
        parts.append((np.full(order_a.size, reduce), order_a, order_b))

    # Operators interleaved, so that a change of operator meets every stage
    reduce = np.concatenate([p[0] for p in parts])
    a = np.concatenate([p[1] for p in parts]).astype(np.uint32)
    b = np.concatenate([p[2] for p in parts]).astype(np.uint32)
    order = rng.permutation(a.size)
    reduce, a, b = reduce[order], a[order], b[order]
    expected, expected_range = reference(reduce, a, b)

    os.makedirs(args.out, exist_ok=True)
    path = os.path.join(args.out, "vectors.hex")
    with open(path, "w") as handle:
        for r, x, y, z, g in zip(reduce.tolist(), a.tolist(), b.tolist(), expected.tolist(),
                                 expected_range.tolist()):
            handle.write(f"{r:x} {x:08x} {y:08x} {z:08x} {g:x}\n")
    print(f"{a.size} vectors written to {path}, {int(expected_range.sum())} with range")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py
# Downcast vectors with an ml_dtypes reference
# ============================================================================

import argparse
import os

import ml_dtypes
import numpy as np

FMT_E4M3 = 0
FMT_E5M2 = 1
FMT_FP32 = 2
FMT_BF16 = 3
FMT_FP16 = 4
FORMATS = (FMT_E4M3, FMT_E5M2, FMT_FP32, FMT_BF16, FMT_FP16)

SAT_CLAMP = 0
SAT_NONE = 1

SCALES = (-64, -20, -1, 0, 1, 5, 63)
RANDOM_VALUES = 100000

CAST_TYPE = {
    FMT_E4M3: ml_dtypes.float8_e4m3fn,
    FMT_E5M2: ml_dtypes.float8_e5m2,
    FMT_BF16: ml_dtypes.bfloat16,
    FMT_FP16: np.float16,
    FMT_FP32: np.float32,
}
CODE_TYPE = {FMT_E4M3: np.uint8, FMT_E5M2: np.uint8, FMT_BF16: np.uint16, FMT_FP16: np.uint16, FMT_FP32: np.uint32}
ELEMENT_BITS = {FMT_E4M3: 8, FMT_E5M2: 8, FMT_BF16: 16, FMT_FP16: 16, FMT_FP32: 32}
NAN_CODE = {FMT_E4M3: 0x7F, FMT_E5M2: 0x7E, FMT_BF16: 0x7FC0, FMT_FP16: 0x7E00, FMT_FP32: 0x7FC00000}
MAX_FINITE = {
    FMT_E4M3: 448.0,
    FMT_E5M2: 57344.0,
    FMT_BF16: float(ml_dtypes.finfo(ml_dtypes.bfloat16).max),
    FMT_FP16: 65504.0,
    FMT_FP32: float(np.finfo(np.float32).max),
}


def is_overflow(x, fmt):
    """Finite overflow thresholds on the scaled value."""
    mag = np.abs(x)
    if fmt == FMT_E4M3:
        return mag > 464.0
    if fmt == FMT_E5M2:
        return mag >= 61440.0
    if fmt == FMT_BF16:
        return mag >= (2.0 - 2.0**-8) * 2.0**127
    if fmt == FMT_FP16:
        return mag >= 65520.0
    return mag >= (2.0 - 2.0**-24) * 2.0**127


def exact_fp16(x):
    """binary16 values of x rounded once to nearest even, on an exact grid."""
    mag = np.abs(x)
    _, exp = np.frexp(mag)
    quantum = np.ldexp(1.0, np.maximum(exp - 11, -24))
    return np.copysign(np.rint(mag / quantum) * quantum, x)


def reference(values, fmt, scale, policy):
    """Expected codes and per-element overflow for fp32 bit patterns."""
    values = np.asarray(values, dtype=np.uint32)
    exp = (values >> 23) & 0xFF
    frac = values & 0x7FFFFF
    negative = (values >> 31).astype(bool)
    nan = (exp == 255) & (frac != 0)
    inf = (exp == 255) & (frac == 0)
    zero = exp == 0
    finite = ~nan & ~inf

    # Exact scaled value; subnormal inputs are read as zero
    with np.errstate(all="ignore"):
        x = values.view(np.float32).astype(np.float64)
        x = np.where(zero, np.where(negative, -0.0, 0.0), x)
        x = np.where(nan, 0.0, x)
        x = x * np.float64(2.0) ** scale

    overflow = finite & ~zero & is_overflow(x, fmt)
    if policy == SAT_CLAMP:
        limit = MAX_FINITE[fmt]
        x = np.where(finite, np.clip(x, -limit, limit), x)

    with np.errstate(all="ignore"):
        codes = x.astype(CAST_TYPE[fmt]).view(CODE_TYPE[fmt]).astype(np.uint32)
    codes = np.where(nan, NAN_CODE[fmt], codes).astype(np.uint32)

    # The fp16 cast must agree with rounding on the grid of the format
    if fmt == FMT_FP16:
        kept = finite & ~overflow
        with np.errstate(all="ignore"):
            cast = x.astype(np.float16).astype(np.float64)
        assert np.array_equal(cast[kept], exact_fp16(x[kept]))

    # The thresholds must agree with where the plain cast stops being finite
    if policy == SAT_NONE:
        with np.errstate(all="ignore"):
            cast_back = x.astype(CAST_TYPE[fmt]).astype(np.float64)
        assert np.array_equal(~np.isfinite(cast_back) & finite, overflow)
    return codes, overflow


def fp32_of(x):
    """fp32 bit patterns of float64 values that are exactly normal fp32 numbers."""
    x = np.asarray(x, dtype=np.float64)
    with np.errstate(all="ignore"):
        narrow = x.astype(np.float32)
    exact = narrow.astype(np.float64) == x
    bits = narrow.view(np.uint32)
    exp = (bits >> 23) & 0xFF
    keep = exact & (exp != 0) & (exp != 255)
    return bits[keep]


def with_neighbours(bits):
    """Each value, its fp32 neighbours and their negatives."""
    bits = np.asarray(bits, dtype=np.uint32)
    mag = bits & np.uint32(0x7FFFFFFF)
    near = np.concatenate([mag, mag + np.uint32(1), mag - np.uint32(1)])
    exp = (near >> 23) & 0xFF
    near = near[(exp != 0) & (exp != 255)]
    return np.concatenate([near, near | np.uint32(0x80000000)]).astype(np.uint32)


def code_values(fmt, rng):
    """Finite positive target values to probe, sorted."""
    if fmt in (FMT_E4M3, FMT_E5M2):
        codes = np.arange(0, 128, dtype=np.uint8)
        values = codes.view(CAST_TYPE[fmt]).astype(np.float64)
    elif fmt == FMT_BF16:
        codes = np.unique(np.concatenate([
            np.arange(0, 300, dtype=np.uint16),
            rng.integers(0, 0x7F80, 3000).astype(np.uint16),
            np.arange(0x7F00, 0x7F80, dtype=np.uint16),
        ]))
        values = codes.view(ml_dtypes.bfloat16).astype(np.float64)
    elif fmt == FMT_FP16:
        codes = np.unique(np.concatenate([
            np.arange(0, 300, dtype=np.uint16),
            np.arange(0x3E0, 0x420, dtype=np.uint16),
            rng.integers(0, 0x7C00, 3000).astype(np.uint16),
            np.arange(0x7B00, 0x7C00, dtype=np.uint16),
        ]))
        values = codes.view(np.float16).astype(np.float64)
    else:
        steps = np.unique(np.concatenate([
            np.arange(0, 300), rng.integers(0, 1 << 24, 3000), np.arange((1 << 24) - 300, 1 << 24)
        ]))
        values = steps.astype(np.float64) * 2.0**-149
    return np.unique(values[np.isfinite(values)])


def boundary_values(fmt, scale, rng):
    """Codes, midpoints and their neighbours, as fp32 inputs before scaling."""
    values = code_values(fmt, rng)
    ulp_top = values[-1] - values[-2]
    upper = np.append(values[1:], values[-1] + ulp_top)
    midpoints = (values + upper) / 2.0
    targets = np.concatenate([values, midpoints])
    return with_neighbours(fp32_of(targets * 2.0**-scale))


def threshold_values(fmt, scale):
    limit = {
        FMT_E4M3: 464.0,
        FMT_E5M2: 61440.0,
        FMT_BF16: (2.0 - 2.0**-8) * 2.0**127,
        FMT_FP16: 65520.0,
        FMT_FP32: (2.0 - 2.0**-24) * 2.0**127,
    }[fmt]
    targets = np.array([limit, MAX_FINITE[fmt], 2.0 * limit])
    return with_neighbours(fp32_of(targets * 2.0**-scale))


def special_values(rng):
    nan_payload = rng.integers(1, 1 << 23, 16).astype(np.uint32)
    sub_frac = rng.integers(1, 1 << 23, 16).astype(np.uint32)
    return np.concatenate([
        np.array([0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000], np.uint32),
        np.uint32(0x7F800000) | nan_payload,
        np.uint32(0xFF800000) | nan_payload,
        sub_frac,
        np.uint32(0x80000000) | sub_frac,
    ]).astype(np.uint32)


def in_range_values(fmt, scale, rng, n):
    """Random fp32 inputs whose scaled value lies near the target range."""
    span = {FMT_E4M3: 14, FMT_E5M2: 22, FMT_BF16: 140, FMT_FP16: 26, FMT_FP32: 150}[fmt]
    exp = 127 - scale + rng.integers(-span, span + 1, n)
    exp = np.clip(exp, 1, 254).astype(np.uint32)
    frac = rng.integers(0, 1 << 23, n).astype(np.uint32)
    sign = rng.integers(0, 2, n).astype(np.uint32)
    return (sign << 31) | (exp << 23) | frac


class VectorWriter:
    def __init__(self, path, lanes):
        self.handle = open(path, "w")
        self.lanes = lanes
        self.cycles = 0
        self.elements = 0

    def cycle(self, fmt, scale, policy, values):
        values = np.asarray(values, dtype=np.uint32)
        assert values.size == self.lanes
        codes, overflow = reference(values, fmt, scale, policy)
        bits = ELEMENT_BITS[fmt]
        data = 0
        expected = 0
        for i in range(self.lanes):
            data |= int(values[i]) << (32 * i)
            expected |= int(codes[i]) << (bits * i)
        digits = self.lanes * 8
        self.handle.write(
            f"{fmt:x} {scale & 0x7F:02x} {policy:x} {data:0{digits}x} "
            f"{expected:0{digits}x} {int(overflow.any()):x}\n"
        )
        self.cycles += 1
        self.elements += self.lanes

    def stream(self, fmt, scale, policy, values, filler):
        """Fill whole cycles, topping up the last from filler."""
        values = np.asarray(values, dtype=np.uint32)
        short = (-values.size) % self.lanes
        values = np.concatenate([values, filler[:short]]).astype(np.uint32)
        for start in range(0, values.size, self.lanes):
            self.cycle(fmt, scale, policy, values[start:start + self.lanes])

    def close(self):
        self.handle.close()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=128)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    lanes = args.lanes
    os.makedirs(args.out, exist_ok=True)
    path = os.path.join(args.out, "vectors.hex")
    writer = VectorWriter(path, lanes)
    quiet = np.zeros(lanes, dtype=np.uint32)

    for fmt in FORMATS:
        for scale in SCALES:
            boundaries = rng.permutation(boundary_values(fmt, scale, rng))
            specials = special_values(rng)
            filler = in_range_values(fmt, scale, rng, lanes)
            for policy in (SAT_CLAMP, SAT_NONE):
                writer.stream(fmt, scale, policy, boundaries, filler)
                writer.stream(fmt, scale, policy, specials, quiet)

                # One threshold probe per cycle so that the flag belongs to it
                for value in threshold_values(fmt, scale):
                    lane_values = quiet.copy()
                    lane_values[rng.integers(0, lanes)] = value
                    writer.cycle(fmt, scale, policy, lane_values)

    # Random values, uniform over the bit patterns and near each target range
    uniform = rng.integers(0, 1 << 32, RANDOM_VALUES, dtype=np.uint64).astype(np.uint32)
    for start in range(0, RANDOM_VALUES, lanes):
        chunk = uniform[start:start + lanes]
        if chunk.size < lanes:
            chunk = np.concatenate([chunk, quiet[:lanes - chunk.size]])
        writer.cycle(int(rng.choice(FORMATS)), int(rng.integers(-64, 64)), int(rng.integers(0, 2)), chunk)
    for _ in range(RANDOM_VALUES // lanes):
        fmt = int(rng.choice(FORMATS))
        scale = int(rng.choice(SCALES)) if rng.integers(0, 2) else int(rng.integers(-64, 64))
        writer.cycle(fmt, scale, int(rng.integers(0, 2)), in_range_values(fmt, scale, rng, lanes))

    writer.close()
    print(f"{writer.cycles} cycles, {writer.elements} elements written to {path}")


if __name__ == "__main__":
    main()

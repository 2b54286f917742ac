#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py
# Upcast vectors with an exact reference
# ============================================================================

import argparse
import math
import os

import ml_dtypes
import numpy as np

FMT_E4M3 = 0
FMT_E5M2 = 1
FMT_FP32 = 2
FMT_BF16 = 3
FMT_FP16 = 4
FMT_MX_E4M3 = 5
FMT_MX_E5M2 = 6

MX_BLOCK = 32
MX_FORMATS = (FMT_MX_E4M3, FMT_MX_E5M2)
ELEMENT_BITS = {
    FMT_E4M3: 8,
    FMT_E5M2: 8,
    FMT_FP32: 32,
    FMT_BF16: 16,
    FMT_FP16: 16,
    FMT_MX_E4M3: 8,
    FMT_MX_E5M2: 8,
}
DECODE_TYPE = {
    FMT_E4M3: (np.uint8, ml_dtypes.float8_e4m3fn),
    FMT_E5M2: (np.uint8, ml_dtypes.float8_e5m2),
    FMT_BF16: (np.uint16, ml_dtypes.bfloat16),
    FMT_FP16: (np.uint16, np.float16),
    FMT_MX_E4M3: (np.uint8, ml_dtypes.float8_e4m3fn),
    FMT_MX_E5M2: (np.uint8, ml_dtypes.float8_e5m2),
}

DEFAULT_NAN = 0x7FC00000
FP32_LARGEST = 0x7F7FFFFF
SCALE_NAN = 255
E8M0_SCALES = (0, 1, 126, 127, 128, 254, 255)


def decode_table(fmt):
    """Value of every code as a float64, which holds each of them exactly."""
    unsigned, real = DECODE_TYPE[fmt]
    codes = np.arange(1 << ELEMENT_BITS[fmt], dtype=unsigned)
    with np.errstate(invalid="ignore"):
        return codes.view(real).astype(np.float64)


DECODED = {fmt: decode_table(fmt) for fmt in DECODE_TYPE}


def decode(code, fmt):
    return float(DECODED[fmt][code])


def reference_lane(code, fmt, scale, block_scale):
    """Expected fp32 bits and whether the range rule changed the value."""
    if fmt == FMT_FP32:
        return code, False
    if fmt in MX_FORMATS and block_scale == SCALE_NAN:
        return DEFAULT_NAN, False
    value = decode(code, fmt)
    sign = (code >> (ELEMENT_BITS[fmt] - 1)) & 1
    if math.isnan(value):
        return DEFAULT_NAN, False
    if math.isinf(value):
        return (sign << 31) | 0x7F800000, False
    if value == 0.0:
        return sign << 31, False

    # |value| = 1.f x 2^exponent, split exactly by frexp
    mantissa, exponent = math.frexp(abs(value))
    exponent += scale - 1 + (block_scale - 127 if fmt in MX_FORMATS else 0)
    if exponent < -126:
        return sign << 31, True
    if exponent > 127:
        return (sign << 31) | FP32_LARGEST, True
    fraction = math.ldexp(2.0 * mantissa - 1.0, 23)
    assert fraction == int(fraction)
    return (sign << 31) | ((exponent + 127) << 23) | int(fraction), False


def pack(values, bits):
    word = 0
    for i, v in enumerate(values):
        word |= (v & ((1 << bits) - 1)) << (bits * i)
    return word


def bus_word(elements, fmt, filler, lanes):
    """Elements packed at their format's width, random bits above them."""
    bits = ELEMENT_BITS[fmt]
    used = bits * lanes
    return pack(elements, bits) | ((filler >> used) << used)


class Vectors:
    def __init__(self, lanes, rng):
        self.lanes = lanes
        self.blocks = lanes // MX_BLOCK
        self.rng = rng
        self.cycles = []

    def add(self, fmt, scale, count, elements, block_scales=None):
        if block_scales is None:
            block_scales = [int(s) for s in self.rng.integers(0, 256, self.blocks)]
        self.cycles.append((fmt, scale, count, list(elements), list(block_scales)))

    def random_elements(self, bits):
        return [int(x) for x in self.rng.integers(0, 1 << bits, self.lanes, dtype=np.uint64)]

    def random_scale(self):
        return int(self.rng.integers(-64, 64))

    def write(self, path):
        lanes = self.lanes
        data_digits = lanes * 8
        scale_digits = lanes // 16
        ranges = 0
        with open(path, "w") as handle:
            for fmt, scale, count, elements, block_scales in self.cycles:
                filler = int.from_bytes(self.rng.bytes(lanes * 4), "little")
                data = bus_word(elements, fmt, filler, lanes)
                expected = []
                out_range = False
                for i, element in enumerate(elements):
                    value, flagged = reference_lane(element, fmt, scale, block_scales[i // MX_BLOCK])
                    active = i < count
                    expected.append(value if active else 0)
                    out_range |= flagged and active
                ranges += out_range
                handle.write(
                    f"{fmt:x} {scale & 0x7F:02x} {count:02x} {pack(block_scales, 8):0{scale_digits}x} "
                    f"{data:0{data_digits}x} {pack(expected, 32):0{data_digits}x} {int(out_range)}\n"
                )
        return ranges


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=128)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    lanes = args.lanes
    vectors = Vectors(lanes, rng)
    blocks = vectors.blocks

    # Every fp8 code at every scale
    for fmt in (FMT_E4M3, FMT_E5M2):
        for scale in range(-64, 64):
            for start in range(0, 256, lanes):
                codes = [(start + i) & 0xFF for i in range(lanes)]
                vectors.add(fmt, scale, lanes, codes)

    # Every MX code with every listed E8M0 scale in every block position
    for fmt in MX_FORMATS:
        for scale in (-64, -1, 0, 1, 63) + tuple(int(s) for s in rng.integers(-64, 64, 3)):
            for turn in range(len(E8M0_SCALES)):
                block_scales = [E8M0_SCALES[(turn + k) % len(E8M0_SCALES)] for k in range(blocks)]
                for start in range(0, 256, lanes):
                    codes = [(start + i) & 0xFF for i in range(lanes)]
                    vectors.add(fmt, scale, lanes, codes, block_scales)

    # MX with random scales near both ends of the range rule
    for fmt in MX_FORMATS:
        for _ in range(64):
            block_scales = [int(s) for s in rng.choice([0, 1, 2, 3, 125, 126, 127, 128, 252, 253, 254], blocks)]
            vectors.add(fmt, vectors.random_scale(), lanes, vectors.random_elements(8), block_scales)

    # Every 16-bit code at the scale ends and around zero
    for fmt in (FMT_BF16, FMT_FP16):
        for scale in (-64, -1, 0, 1, 63):
            for start in range(0, 1 << 16, lanes):
                vectors.add(fmt, scale, lanes, [start + i for i in range(lanes)])

    # 16-bit codes at random scales, with subnormals, infinities and NaNs
    for fmt in (FMT_BF16, FMT_FP16):
        exp_mask = 0x7F80 if fmt == FMT_BF16 else 0x7C00
        for _ in range(256):
            elements = vectors.random_elements(16)
            for i in range(0, lanes, 8):
                elements[i] |= exp_mask
                elements[i + 1] &= ~exp_mask
            vectors.add(fmt, vectors.random_scale(), lanes, elements)

    # One lane over each edge of the range rule in a row of ordinary values
    for fmt, small, large in ((FMT_BF16, 0x0080, 0x7F00), (FMT_BF16, 0x0001, 0x7F7F)):
        for scale, code in ((0, small), (-1, small), (1, large), (0, large)):
            elements = [0x3F80 + int(x) for x in rng.integers(0, 0x80, lanes)]
            lane = int(rng.integers(0, lanes))
            elements[lane] = code | (int(rng.integers(0, 2)) << 15)
            vectors.add(fmt, scale, lanes, elements)
    for fmt in MX_FORMATS:
        largest = 0x7E if fmt == FMT_MX_E4M3 else 0x7B
        for block_scale, scale, code in ((254, 0, largest), (254, -1, largest), (1, -1, 0x08), (0, 0, 0x01)):
            elements = [0x38 + int(x) for x in rng.integers(0, 8, lanes)]
            block_scales = [127] * blocks
            lane = int(rng.integers(0, lanes))
            elements[lane] = code
            block_scales[lane // MX_BLOCK] = block_scale
            vectors.add(fmt, scale, lanes, elements, block_scales)

    # fp32 partials pass unchanged, NaN payloads and subnormals included
    for _ in range(24):
        elements = vectors.random_elements(32)
        for i in range(0, lanes, 8):
            elements[i] |= 0x7F800000
            elements[i + 1] &= ~0x7F800000
        vectors.add(FMT_FP32, vectors.random_scale(), lanes, elements)

    # Lane count masking, with NaN scales and range cases past the count
    counts = [0, 1, lanes - 1, lanes] + [int(x) for x in rng.integers(0, lanes + 1, 136)]
    for count in counts:
        fmt = int(rng.integers(0, 7))
        block_scales = [int(s) for s in rng.choice([0, 127, 254, 255], blocks)]
        vectors.add(fmt, vectors.random_scale(), count, vectors.random_elements(ELEMENT_BITS[fmt]), block_scales)

    os.makedirs(args.out, exist_ok=True)
    path = os.path.join(args.out, "vectors.hex")
    ranges = vectors.write(path)
    print(f"{len(vectors.cycles)} cycles of {lanes} lanes written to {path}, {ranges} with the range flag")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py
# Upcast vectors with an ml_dtypes reference
# ============================================================================

import argparse
import os

import ml_dtypes
import numpy as np

FMT_E4M3 = 0
FMT_E5M2 = 1
FMT_FP32 = 2
FMT_BF16 = 3

FP8_TYPES = {FMT_E4M3: ml_dtypes.float8_e4m3fn, FMT_E5M2: ml_dtypes.float8_e5m2}
DEFAULT_NAN = 0x7FC00000


ELEMENT_BITS = {FMT_E4M3: 8, FMT_E5M2: 8, FMT_FP32: 32, FMT_BF16: 16}


def reference_lane(element, fmt, scale):
    if fmt == FMT_FP32:
        return element
    if fmt == FMT_BF16:
        return element << 16
    code = np.array([element], dtype=np.uint8).view(FP8_TYPES[fmt])
    value = code.astype(np.float64) * np.float64(2.0) ** scale
    if np.isnan(value[0]):
        return DEFAULT_NAN
    return int(value.astype(np.float32).view(np.uint32)[0])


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

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=128)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    lanes = args.lanes

    def random_elements(bits):
        return [int(x) for x in rng.integers(0, 1 << bits, lanes, dtype=np.uint64)]

    cycles = []

    # Every fp8 code at every scale
    for fmt in (FMT_E4M3, FMT_E5M2):
        for scale in range(-64, 64):
            for start in range(0, 256, lanes):
                codes = [(start + i) & 0xFF for i in range(lanes)]
                cycles.append((fmt, scale, lanes, codes))

    # Wide formats, including NaN payloads and subnormals
    for fmt in (FMT_FP32, FMT_BF16):
        bits = ELEMENT_BITS[fmt]
        exp_mask = 0xFF << (bits - 9)
        for _ in range(24):
            elements = random_elements(bits)
            for i in range(0, lanes, 8):
                elements[i] |= exp_mask
                elements[i + 1] &= ~exp_mask
            cycles.append((fmt, int(rng.integers(-64, 64)), lanes, elements))

    # Lane count masking
    counts = [0, 1, lanes - 1, lanes] + [int(x) for x in rng.integers(0, lanes + 1, 76)]
    for count in counts:
        fmt = int(rng.integers(0, 4))
        cycles.append((fmt, int(rng.integers(-64, 64)), count, random_elements(ELEMENT_BITS[fmt])))

    os.makedirs(args.out, exist_ok=True)
    path = os.path.join(args.out, "vectors.hex")
    digits = lanes * 8
    with open(path, "w") as handle:
        for fmt, scale, count, elements in cycles:
            filler = int.from_bytes(rng.bytes(lanes * 4), "little")
            data = bus_word(elements, fmt, filler, lanes)
            expected = [reference_lane(e, fmt, scale) if i < count else 0 for i, e in enumerate(elements)]
            handle.write(f"{fmt:x} {scale & 0x7F:02x} {count:02x} {data:0{digits}x} {pack(expected, 32):0{digits}x}\n")
    print(f"{len(cycles)} cycles of {lanes} lanes written to {path}")


if __name__ == "__main__":
    main()

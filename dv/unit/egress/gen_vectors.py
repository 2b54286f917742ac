#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py
# Result chunks and their expected payloads for the egress test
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

ROWS_MAX = 16
RANDOM_CHUNKS = 40

CAST_TYPE = {
    FMT_E4M3: ml_dtypes.float8_e4m3fn,
    FMT_E5M2: ml_dtypes.float8_e5m2,
    FMT_BF16: ml_dtypes.bfloat16,
    FMT_FP16: np.float16,
    FMT_FP32: np.float32,
}
CODE_TYPE = {
    FMT_E4M3: np.uint8,
    FMT_E5M2: np.uint8,
    FMT_BF16: np.uint16,
    FMT_FP16: np.uint16,
    FMT_FP32: np.uint32,
}
CODE_BITS = {FMT_E4M3: 8, FMT_E5M2: 8, FMT_BF16: 16, FMT_FP16: 16, FMT_FP32: 32}
NAN_CODE = {
    FMT_E4M3: 0x7F,
    FMT_E5M2: 0x7E,
    FMT_BF16: 0x7FC0,
    FMT_FP16: 0x7E00,
    FMT_FP32: 0x7FC00000,
}
MAX_FINITE = {
    FMT_E4M3: 448.0,
    FMT_E5M2: 57344.0,
    FMT_BF16: float(ml_dtypes.finfo(ml_dtypes.bfloat16).max),
    FMT_FP16: float(np.finfo(np.float16).max),
    FMT_FP32: float(np.finfo(np.float32).max),
}
OVERFLOW_LIMIT = {
    FMT_E4M3: 464.0,
    FMT_E5M2: 61440.0,
    FMT_BF16: (2.0 - 2.0**-8) * 2.0**127,
    FMT_FP16: 65520.0,
    FMT_FP32: (2.0 - 2.0**-24) * 2.0**127,
}

# Exponent span of the scaled values. Wide chunks take fp8 and fp16 into
# their subnormals and past their largest value, narrow ones stay below it.
# bf16 and fp32 stay normal so that one rounding is made.
WIDE_SPAN = {
    FMT_E4M3: (-12, 10),
    FMT_E5M2: (-18, 17),
    FMT_BF16: (-120, 127),
    FMT_FP16: (-26, 17),
    FMT_FP32: (-120, 127),
}
NARROW_SPAN = {
    FMT_E4M3: (-9, 7),
    FMT_E5M2: (-16, 14),
    FMT_BF16: (-60, 60),
    FMT_FP16: (-14, 14),
    FMT_FP32: (-60, 60),
}


def expected_codes(values, fmt, scale, policy):
    """Codes and overflow flags of fp32 bit patterns after scaling."""
    values = np.asarray(values, dtype=np.uint32)
    exp = (values >> 23) & 0xFF
    frac = values & 0x7FFFFF
    negative = (values >> 31).astype(bool)
    nan = (exp == 255) & (frac != 0)
    inf = (exp == 255) & (frac == 0)
    finite = ~nan & ~inf

    with np.errstate(all="ignore"):
        x = values.view(np.float32).astype(np.float64)
        x = np.where(nan, 0.0, x) * np.float64(2.0) ** scale

    # E4M3's limit is a tie that rounds down to 448, the others round up
    if fmt == FMT_E4M3:
        overflow = finite & (np.abs(x) > OVERFLOW_LIMIT[fmt])
    else:
        overflow = finite & (np.abs(x) >= OVERFLOW_LIMIT[fmt])
    if policy == SAT_CLAMP:
        limit = MAX_FINITE[fmt]
        x = np.where(finite, np.clip(x, -limit, limit), x)

    with np.errstate(all="ignore"):
        codes = x.astype(CAST_TYPE[fmt]).view(CODE_TYPE[fmt]).astype(np.uint32)
    codes = np.where(nan, NAN_CODE[fmt], codes)
    if fmt == FMT_E4M3:
        codes = np.where(inf, np.where(negative, 0xFF, 0x7F), codes)
    return codes.astype(np.uint32), overflow


def random_values(fmt, scale, count, rng, wide):
    """fp32 inputs whose scaled values cover the target format's range."""
    low, high = (WIDE_SPAN if wide else NARROW_SPAN)[fmt]
    low = max(low, -126 + scale)
    high = min(high, 127 + scale)
    exp_x = rng.integers(low, high + 1, count)
    exp_v = exp_x - scale
    frac = rng.integers(0, 1 << 23, count).astype(np.uint32)
    sign = rng.integers(0, 2, count).astype(np.uint32)
    values = (sign << 31) | ((exp_v + 127).astype(np.uint32) << 23) | frac
    if wide and count >= 6:
        picks = rng.integers(0, count, 6)
        values[picks] = np.array(
            [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000], np.uint32
        )
    return values.astype(np.uint32)


def chunk_counts(lanes, rng):
    full = ROWS_MAX * lanes
    fixed = [
        full, 1, lanes, lanes + 1, full - 1, lanes // 4 + 1, lanes // 2, lanes // 2 + 1,
        3 * lanes // 4 + 1, 5 * lanes + lanes // 4, 7 * lanes + 3 * lanes // 4 + 3,
    ]
    return fixed + [int(c) for c in rng.integers(1, full + 1, RANDOM_CHUNKS)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=128)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    lanes = args.lanes
    os.makedirs(args.out, exist_ok=True)
    path = os.path.join(args.out, "chunks.hex")

    chunks = []

    # Full E4M3 chunks for the line-rate run, first in the file
    for scale in (0, -3, 4, 0):
        chunks.append((FMT_E4M3, scale, SAT_CLAMP, ROWS_MAX * lanes, scale == 4))

    # Every format and policy, with scales at both ends
    counts = chunk_counts(lanes, rng)
    for index, count in enumerate(counts):
        fmt = FORMATS[index % len(FORMATS)]
        policy = (index // len(FORMATS)) % 2
        scale = int(rng.choice([-64, -7, -1, 0, 1, 6, 63])) if index % 3 else int(rng.integers(-64, 64))
        chunks.append((fmt, scale, policy, count, index % 2 == 1))

    # Longest 16-bit packets, 32 payload beats
    chunks.append((FMT_FP16, 0, SAT_CLAMP, ROWS_MAX * lanes, True))
    chunks.append((FMT_BF16, -5, SAT_NONE, ROWS_MAX * lanes, True))

    with open(path, "w") as handle:
        handle.write(f"{len(chunks):x}\n")
        for fmt, scale, policy, count, wide in chunks:
            values = random_values(fmt, scale, count, rng, wide)
            codes, overflow = expected_codes(values, fmt, scale, policy)
            # Child engines and the parent receive fp32 without scale
            wide_codes, _ = expected_codes(values, FMT_FP32, 0, SAT_CLAMP)
            handle.write(f"{fmt:x} {scale & 0x7F:02x} {policy:x} {count:x} {int(overflow.any()):x}\n")
            for value, code, wide_code in zip(values, codes, wide_codes):
                handle.write(f"{int(value):08x} {int(code):08x} {int(wide_code):08x}\n")

    print(f"{len(chunks)} chunks written to {path}")


if __name__ == "__main__":
    main()

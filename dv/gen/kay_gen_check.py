#!/usr/bin/env python3
# ============================================================================
# kay_gen_check.py
# Checks of the generator's arithmetic against the specification
# ============================================================================

import argparse
import itertools
import math
import os
import random
import sys

import ml_dtypes
import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from kay_gen import (  # noqa: E402
    ALL_OUTPUTS, BF16, DECODE, DEFAULT_NAN, E4M3, E5M2, E5M2_COUNTS, E5M2_STATES, EXACT, FORMAT_SHAPE, FP16, FP32,
    GRID_BIAS, LARGEST_FP32, LARGEST_VALUE, MAXIMUM, MINIMUM, MX_E4M3, MX_E5M2, NEAREST_EVEN, RANGE_EITHER,
    STATE_FINITE, STATE_NAN, STATE_NEG_INF, STATE_POS_INF, SUM, UNBOUNDED, DataMaker, ExactMaker, Group, ScaleMaker,
    WideMaker, add_keys, column_state, downcast, exact_result, expect_new, fold, fp32_bits, fp32_value, is_nan, key_of,
    maximum, minimum, mx_exponents, order_extreme, round_format, round_output, round_scaled, sum_column,
    tie_out_scale, upcast,
)

PLUS_ZERO = 0x00000000
MINUS_ZERO = 0x80000000
PLUS_INF = 0x7F800000
MINUS_INF = 0xFF800000
QUIET_NAN = 0x7FC00000
SIGNALING_NAN = 0x7F800001
NEGATIVE_NAN = 0xFFC00123
ONE = 0x3F800000
TWO = 0x40000000
THREE = 0x40400000
MINUS_TWO = 0xC0000000
SUBNORMAL = 0x00000001
MINUS_SUBNORMAL = 0x807FFFFF
LARGEST = 0x7F7FFFFF

# a, b, minimum, maximum
CASES = [
    (PLUS_ZERO, MINUS_ZERO, MINUS_ZERO, PLUS_ZERO),
    (MINUS_ZERO, PLUS_ZERO, MINUS_ZERO, PLUS_ZERO),
    (MINUS_ZERO, MINUS_ZERO, MINUS_ZERO, MINUS_ZERO),
    (TWO, THREE, TWO, THREE),
    (THREE, TWO, TWO, THREE),
    (MINUS_TWO, TWO, MINUS_TWO, TWO),
    (MINUS_TWO, MINUS_ZERO, MINUS_TWO, MINUS_ZERO),
    (TWO, PLUS_ZERO, PLUS_ZERO, TWO),
    (QUIET_NAN, ONE, DEFAULT_NAN, DEFAULT_NAN),
    (ONE, SIGNALING_NAN, DEFAULT_NAN, DEFAULT_NAN),
    (NEGATIVE_NAN, MINUS_INF, DEFAULT_NAN, DEFAULT_NAN),
    (MINUS_INF, LARGEST, MINUS_INF, LARGEST),
    (PLUS_INF, MINUS_TWO, MINUS_TWO, PLUS_INF),
    (PLUS_INF, MINUS_INF, MINUS_INF, PLUS_INF),
    (PLUS_INF, PLUS_INF, PLUS_INF, PLUS_INF),
    (SUBNORMAL, MINUS_ZERO, MINUS_ZERO, PLUS_ZERO),
    (MINUS_SUBNORMAL, PLUS_ZERO, MINUS_ZERO, PLUS_ZERO),
    (MINUS_SUBNORMAL, ONE, MINUS_ZERO, ONE),
]


def check_pairs(problems):
    for a, b, low, high in CASES:
        if minimum(a, b) != low:
            problems.append(f"minimum({a:08x}, {b:08x}) = {minimum(a, b):08x}, expected {low:08x}")
        if maximum(a, b) != high:
            problems.append(f"maximum({a:08x}, {b:08x}) = {maximum(a, b):08x}, expected {high:08x}")


def check_folds(problems, rng):
    """Every fp8 code pair, and random rows in every order, against a sort."""
    for fmt in (E4M3, E5M2):
        codes = [fp32_bits(value) for value in DECODE[fmt]]
        for a in codes:
            for b in codes:
                for operator, step in ((MINIMUM, minimum), (MAXIMUM, maximum)):
                    if step(a, b) != step(b, a):
                        problems.append(f"operator {operator} on {a:08x} and {b:08x} depends on order")
                    if step(a, b) not in (a, b, DEFAULT_NAN):
                        problems.append(f"operator {operator} on {a:08x} and {b:08x} is no operand")

        for _ in range(2000):
            members = int(rng.integers(1, 9))
            row = [codes[int(code)] for code in rng.integers(0, 256, members)]
            order = list(rng.permutation(members))
            numbers = [np.uint32(code).view(np.float32) for code in row]
            if any(np.isnan(numbers)):
                want_low = want_high = DEFAULT_NAN
            else:
                # -0 below +0: sort by value, then by sign bit descending
                ranked = sorted(row, key=lambda code: (float(np.uint32(code).view(np.float32)), -(code >> 31)))
                want_low, want_high = ranked[0], ranked[-1]
            for operator, want in ((MINIMUM, want_low), (MAXIMUM, want_high)):
                for codes_in in (row, [row[index] for index in order]):
                    got = fold(operator, codes_in)
                    if got != want:
                        problems.append(f"fold {operator} of {[f'{c:08x}' for c in codes_in]} = {got:08x}, "
                                        f"expected {want:08x}")


def check_first_arrival(problems):
    """A lone member keeps its own value, -0 and NaN included."""
    for code in (PLUS_ZERO, MINUS_ZERO, TWO, MINUS_TWO, PLUS_INF, MINUS_INF):
        for operator in (MINIMUM, MAXIMUM):
            if fold(operator, [code]) != code:
                problems.append(f"one-member fold {operator} of {code:08x} gives {fold(operator, [code]):08x}")
    if fold(MINIMUM, [QUIET_NAN]) != DEFAULT_NAN:
        problems.append("one-member fold of NaN is not the default NaN")


def check_downcast(problems):
    """Values the minimum keeps are downcast as sums are, -0 included."""
    cases = [(-0.0, E4M3, 0, 0x80), (-0.0, FP32, 0, 0x80000000), (448.0, E4M3, 0, 0x7E), (464.0, E4M3, 0, 0x7E),
             (57344.0, E4M3, 0, 0x7E), (57344.0, E4M3, 1, 0x7F), (-57344.0, E5M2, 0, 0xFB)]
    for value, fmt, policy, want in cases:
        code, _ = downcast(value, fmt, policy)
        if code != want:
            problems.append(f"downcast of {value} to format {fmt} policy {policy} gives {code:#x}, expected {want:#x}")
    if ml_dtypes.float8_e4m3fn(-0.0).view(np.uint8) != 0x80:
        problems.append("ml_dtypes loses the sign of -0")


# ----------------------------------------------------------------------------
# Upcast, accumulation and fp16 results of the 16-bit and MX formats
# ----------------------------------------------------------------------------

# format, element code, scale byte or None, in_scale, fp32 code, range event
UPCASTS = [
    (MX_E4M3, 0x7E, 254, 0, 0x7F7FFFFF, True),     # 448 x 2^127 clamps
    (MX_E4M3, 0xFE, 254, 0, 0xFF7FFFFF, True),
    (MX_E4M3, 0x38, 254, 0, 0x7F000000, False),    # 1 x 2^127 stays
    (MX_E4M3, 0x40, 254, 0, 0x7F7FFFFF, True),     # 2 x 2^127 is 2^128
    (MX_E4M3, 0x38, 127, 0, 0x3F800000, False),
    (MX_E4M3, 0x38, 0, 0, 0x00000000, True),       # 2^-127 flushes
    (MX_E4M3, 0xB8, 0, 0, 0x80000000, True),
    (MX_E4M3, 0x40, 0, 0, 0x00800000, False),      # 2^-126 stays
    (MX_E4M3, 0x7F, 127, 0, DEFAULT_NAN, False),
    (MX_E4M3, 0x00, 255, 0, DEFAULT_NAN, False),   # scale 255 is NaN whatever the element
    (MX_E4M3, 0x38, 255, -64, DEFAULT_NAN, False),
    (MX_E5M2, 0x7C, 254, 63, 0x7F800000, False),   # infinity stays
    (MX_E5M2, 0xFC, 0, -64, 0xFF800000, False),
    (MX_E5M2, 0x80, 254, 63, 0x80000000, False),   # zeros keep their sign
    (MX_E5M2, 0x01, 150, 0, 0x43000000, False),    # subnormal 2^-16 x 2^23 is 2^7
    (BF16, 0x0001, None, 10, 0x02000000, False),   # subnormal 2^-133 x 2^10 is 2^-123
    (BF16, 0x8001, None, 10, 0x82000000, False),
    (BF16, 0x0001, None, 6, 0x00000000, True),     # 2^-127 flushes
    (BF16, 0x7F7F, None, 1, 0x7F7FFFFF, True),     # (2 - 2^-7) x 2^128 clamps
    (BF16, 0x7F7F, None, 0, 0x7F7F0000, False),
    (BF16, 0x7F80, None, 63, 0x7F800000, False),
    (BF16, 0x7FC1, None, 0, DEFAULT_NAN, False),
    (FP16, 0x0001, None, -64, 0x13800000, False),  # 2^-24 x 2^-64 is 2^-88
    (FP16, 0x7BFF, None, 63, 0x66FFE000, False),   # 65504 x 2^63
    (FP16, 0x7C00, None, 0, 0x7F800000, False),
    (FP16, 0xFE00, None, 0, DEFAULT_NAN, False),
]


def check_upcasts(problems):
    for fmt, code, scale, in_scale, want, event in UPCASTS:
        if scale is None:
            bits, events = upcast(fmt, np.array([code]), np.array([in_scale]))
        else:
            exponents, nan_scale = mx_exponents([scale], 1, in_scale)
            bits, events = upcast(fmt, np.array([code]), exponents, nan_scale)
        if int(bits[0]) != want or bool(events[0]) != event:
            problems.append(f"upcast of {code:#x} in format {fmt} with scale {scale} and in_scale {in_scale}: "
                            f"{int(bits[0]):08x} event {bool(events[0])}, expected {want:08x} event {event}")


# first, second, sum and event of one accumulator addition
ADDITIONS = [
    (0x7F7FFFFF, 0x7F7FFFFF, 0x7F7FFFFF, True),    # clamps, not infinity
    (0xFF7FFFFF, 0xFF000000, 0xFF7FFFFF, True),
    (0x7F7FFFFF, 0xFF7FFFFF, 0x00000000, False),   # x plus -x is +0
    (0x7F7FFFFF, 0x72800000, 0x7F7FFFFF, False),   # 2^102 is below half an ulp of the largest
    (0x7F7FFFFF, 0x73000000, 0x7F7FFFFF, True),    # 2^103 is half an ulp, and the tie rounds to 2^128
    (0x00800000, 0x80C00000, 0x80000000, True),    # 2^-126 less 1.5 x 2^-126 flushes to -0
    (0x00800000, 0x80800000, 0x00000000, False),
    (0x80000000, 0x80000000, 0x80000000, False),   # -0 plus -0
    (0x00000000, 0x80000000, 0x00000000, False),
    (0x3F800000, 0x33800000, 0x3F800000, False),   # 1 plus 2^-24 ties to even
    (0x3F800001, 0x33800000, 0x3F800002, False),
]


def check_additions(problems):
    for first, second, want, event in ADDITIONS:
        got, flag = add_keys(key_of(first), key_of(second))
        if got != key_of(want) or flag != event:
            problems.append(f"{first:08x} plus {second:08x}: key {got} event {flag}, expected {want:08x} event {event}")


# value, policy, fp16 code, overflow
FP16_RESULTS = [
    (65504.0, 0, 0x7BFF, False),
    (65519.99, 0, 0x7BFF, False),
    (65519.99, 1, 0x7BFF, False),
    (65520.0, 0, 0x7BFF, True),
    (65520.0, 1, 0x7C00, True),
    (-65520.0, 0, 0xFBFF, True),
    (-65520.0, 1, 0xFC00, True),
    (2.0**-24, 0, 0x0001, False),                  # smallest subnormal
    (2.0**-25, 0, 0x0000, False),                  # a tie to even underflows
    (-2.0**-25, 0, 0x8000, False),
    (1.5 * 2.0**-25, 0, 0x0001, False),
    (2.0**-14 - 2.0**-24, 0, 0x03FF, False),
    (1.0 + 2.0**-11 + 2.0**-30, 0, 0x3C01, False),  # one rounding: through fp32 it would give 0x3C00
    (math.inf, 0, 0x7C00, False),
    (math.nan, 0, 0x7E00, False),
]


def check_fp16(problems, rng):
    for value, policy, want, overflow in FP16_RESULTS:
        code, over = downcast(value, FP16, policy)
        if code != want or over != overflow:
            problems.append(f"fp16 result of {value!r} policy {policy}: {code:#06x} overflow {over}, "
                            f"expected {want:#06x} {overflow}")

    # The NumPy cast of float64 rounds once, as the generator's own rounding does
    for _ in range(20000):
        value = math.ldexp(rng.random() + 1.0, rng.randint(-26, 15)) * rng.choice([1.0, -1.0])
        cast = float(np.float16(value))
        if cast != round_format(value, FP16):
            problems.append(f"NumPy rounds {value!r} to fp16 as {cast!r}, once-rounding gives "
                            f"{round_format(value, FP16)!r}")
            break


def check_sum_spots(problems):
    """Two opposite clamped MX values sum to +0 with the range flag set."""
    group = Group(1, [0, 1], [0, 0], in_fmt=MX_E4M3, out_fmt=FP32, count=1)
    bits = np.empty((2, 1), dtype=np.uint32)
    events = False
    for member, code in enumerate((0x7E, 0xFE)):
        exponents, nan_scale = mx_exponents([254], 1, 0)
        row, flags = upcast(MX_E4M3, np.array([code]), exponents, nan_scale)
        bits[member] = row
        events |= bool(flags.any())
    low, high, saturated, range_flag, _ = expect_new(group, bits, events)
    if bytes(low) != bytes(4) or bytes(high) != bytes(4) or saturated != 0 or range_flag != 1:
        problems.append(f"opposite clamped values: {bytes(low).hex()} to {bytes(high).hex()}, saturated {saturated}, "
                        f"range {range_flag}; expected +0 and range 1")

    # The same pair in BF16 beside a third member's 1.0: the window and flag are exact
    window, outcome = sum_column([0x7F7FFFFF, 0xFF7FFFFF, 0x3F800000], 3)
    if outcome != RANGE_EITHER or window[0] != key_of(0x00000000) or window[1] != key_of(0x3F800000):
        problems.append(f"largest, -largest and 1: window {window} outcome {outcome}, expected +0 to 1 and either")

    # Two values that overflow in every order
    window, outcome = sum_column([0x7F400000, 0x7F400000, 0x00000000], 3)
    if outcome != 1 or window != (key_of(0x7F7FFFFF), key_of(0x7F7FFFFF)):
        problems.append(f"1.5 x 2^127 twice: window {window} outcome {outcome}, expected the largest and 1")


# ----------------------------------------------------------------------------
# The windows against an independent fp32 accumulator in random orders
# ----------------------------------------------------------------------------

def engine_sum(codes):
    """Sum of fp32 codes in float32 arithmetic, with the accumulator's clamp and flush."""
    values = [np.uint32(code).view(np.float32) for code in codes]
    held = values[0]
    event = False
    for value in values[1:]:
        with np.errstate(over="ignore", invalid="ignore"):
            total = np.float32(held + value)
        if np.isfinite(held) and np.isfinite(value):
            if np.isinf(total):
                total = np.float32(math.copysign(LARGEST_FP32, float(total)))
                event = True
            elif total != 0 and abs(float(total)) < 2.0**-126:
                total = np.float32(math.copysign(0.0, float(total)))
                event = True
        held = total
    return int(np.float32(held).view(np.uint32)), event


def inside(code, window):
    low, high = window
    if isinstance(low, tuple):
        return not is_nan(code) and code & 0x7F800000 != 0x7F800000 and low <= key_of(code) <= high
    return code == low or (is_nan(code) and is_nan(low))


def random_columns(rng, count):
    """Columns of upcast values from the generator's own data kinds."""
    seeded = random.Random(int(rng.integers(1 << 30)))
    plans = [(BF16, "range", 1), (BF16, "range", 3), (BF16, "wide", -64), (BF16, "subnormal", 7),
             (FP16, "wide", 0), (FP16, "subnormal", -64), (MX_E4M3, "wide", 0), (MX_E5M2, "wide", 2)]
    columns = []
    for _ in range(count):
        fmt, kind, in_scale = seeded.choice(plans)
        members = seeded.choice([2, 3, 4, 5, 8])
        if fmt in (BF16, FP16):
            codes = WideMaker(seeded, fmt).column(kind, members, {"in_scale": in_scale})
            bits, _ = upcast(fmt, np.array(codes), np.full(members, in_scale))
        else:
            codes = DataMaker(seeded, E4M3 if fmt == MX_E4M3 else E5M2).column(kind, members, {})
            scales = [seeded.choice(ScaleMaker.EDGES + (seeded.randrange(256),)) for _ in range(members)]
            exponents = np.array([scale - 127 + in_scale for scale in scales])
            bits, _ = upcast(fmt, np.array(codes), exponents, np.array(scales) == 255)
        columns.append([int(code) for code in bits])
    return columns


def check_orders(problems, rng, count=600, orders=12):
    """Every sampled order lands in the window, with a flag the outcome allows,
    and the exact extremes match a search over every order of small columns."""
    seen = {0: 0, 1: 0, RANGE_EITHER: 0}
    for column in random_columns(rng, count):
        window, outcome = sum_column(column, len(column))
        seen[outcome] += 1
        for trial in range(orders):
            order = list(column)
            if trial:
                rng.shuffle(order)
            code, event = engine_sum(order)
            if not inside(code, window) or (outcome == 0 and event) or (outcome == 1 and not event):
                problems.append(f"column {[f'{c:08x}' for c in order]}: engine gives {code:08x} event {event}, "
                                f"window {window} outcome {outcome}")
                return
        finite = [key_of(code) for code in column if code & 0x7F800000 != 0x7F800000]
        if len(finite) == len(column) and len(column) <= 5:
            sums = [engine_sum(list(order))[0] for order in itertools.permutations(column)]
            keys = sorted(key_of(code) for code in sums)
            if (keys[0], keys[-1]) != (order_extreme(finite, True), order_extreme(finite, False)):
                problems.append(f"column {[f'{c:08x}' for c in column]}: orders give {keys[0]} to {keys[-1]}, "
                                "the search over subsets differs")
                return
    if not all(seen.values()):
        problems.append(f"random columns reached outcomes {seen}, not each of 0, 1 and either")


# ----------------------------------------------------------------------------
# Exact E5M2 sums
# ----------------------------------------------------------------------------

# E5M2 member codes, in_scale, out_scale, output format, non-saturating policy,
# result code and saturated flag
EXACT_SPOTS = [
    ([0x7B] * 64, 0, 0, FP32, 0, 0x4A600000, False),          # 57,344 x 64 is 3,670,016
    ([0xFB] * 64, 0, 0, FP32, 0, 0xCA600000, False),
    ([0x7B] * 64, 63, 63, FP32, 0, 0x7F7FFFFF, True),         # 3,670,016 x 2^126 overflows
    ([0xFB] * 64, 63, 63, FP32, 1, 0xFF800000, True),
    ([0x7B] * 64, 0, -7, E5M2, 1, 0x77, False),               # 28,672
    ([0x5C, 0x01], 0, 0, FP32, 0, 0x43800000, False),         # 256 + 2^-16 ties to 256
    ([0x5C, 0x01, 0x01], 0, 0, FP32, 0, 0x43800001, False),   # 256 + 2^-15 is exact
    ([0x5C, 0x01, 0x02], 0, 0, FP32, 0, 0x43800002, False),   # 256 + 3 x 2^-16 ties up to 256 + 2^-14
    ([0xDC, 0x81], 0, 0, FP32, 0, 0xC3800000, False),
    ([0x7B, 0x6C], 0, 0, E5M2, 0, 0x7B, True),                # 61,440 ties to 65,536 and overflows
    ([0x7B, 0x6C], 0, 0, E5M2, 1, 0x7C, True),
    ([0x7B, 0x6C, 0x81], 0, 0, E5M2, 0, 0x7B, False),         # 2^-16 below the tie
    ([0x7B, 0x6C, 0x81], 0, 0, E5M2, 1, 0x7B, False),
    ([0x7B, 0x6C, 0x01], 0, 0, E5M2, 1, 0x7C, True),
    ([0xFB, 0xEC, 0x81], 0, 0, E5M2, 1, 0xFC, True),
    ([0x5F, 0x4C], 0, 0, E4M3, 1, 0x7E, False),               # 464 ties to 448
    ([0x5F, 0x4C, 0x01], 0, 0, E4M3, 0, 0x7E, True),
    ([0x5F, 0x4C, 0x01], 0, 0, E4M3, 1, 0x7F, True),
    ([0x7B, 0x70, 0xCC], 0, 0, FP16, 0, 0x7BFF, True),        # 65,520
    ([0x7B, 0x70, 0xCC], 0, 0, FP16, 1, 0x7C00, True),
    ([0x7B, 0x70, 0xCC, 0x81], 0, 0, FP16, 1, 0x7BFF, False),
    ([0x5C, 0x3C], 0, 0, BF16, 0, 0x4380, False),             # 257 ties to 256
    ([0x5C, 0x3C, 0x01], 0, 0, BF16, 0, 0x4381, False),       # only the sticky bit lifts it to 258
    ([0x5C, 0x3C, 0x81], 0, 0, BF16, 0, 0x4380, False),
    ([0x5D, 0x3C, 0x81], 0, 0, BF16, 0, 0x43A0, False),       # 321 - 2^-16
    ([0x01], -64, -64, FP32, 0, 0x00000020, False),           # 2^-144, a subnormal result
    ([0x01, 0x02], -64, -64, FP32, 0, 0x00000060, False),
    ([0x01], -64, 63, E4M3, 0, 0x00, False),                  # 2^-17 underflows
    ([0x81], -64, 63, E4M3, 0, 0x80, False),
    ([0x7C, 0xFC], 0, 0, E4M3, 0, 0x7F, False),               # +inf with -inf is NaN
    ([0x7C, 0xFC], 0, 0, E5M2, 0, 0x7E, False),
    ([0x7C, 0xFC], 0, 0, FP32, 0, 0x7FC00000, False),
    ([0x7C, 0xFC], 0, 0, BF16, 0, 0x7FC0, False),
    ([0x7C, 0xFC], 0, 0, FP16, 0, 0x7E00, False),
    ([0x7F, 0x3C], 0, 0, FP32, 0, 0x7FC00000, False),
    ([0xFE, 0x7C], 0, 0, E5M2, 0, 0x7E, False),
    ([0x7C, 0x7B, 0x7C], 0, 0, E4M3, 0, 0x7F, False),         # infinity is NaN of its sign in E4M3
    ([0xFC, 0x7B], 0, 0, E4M3, 0, 0xFF, False),
    ([0xFC, 0x7B], 0, 0, E5M2, 0, 0xFC, False),
    ([0x7C, 0x7B], 63, 63, FP32, 0, 0x7F800000, False),
    ([0xFC], 0, 0, BF16, 0, 0xFF80, False),
    ([0x7C], 0, 0, FP16, 1, 0x7C00, False),
    ([0x3C, 0xBC], 0, 0, FP32, 0, 0x00000000, False),         # 1 - 1 is +0
    ([0xBC, 0x3C], 0, 0, E5M2, 0, 0x00, False),
    ([0x80], 0, 0, FP32, 0, 0x00000000, False),               # a lone -0 is +0
    ([0x80, 0x80], 0, 0, BF16, 0, 0x0000, False),
]


def exact_code(codes, in_scale, out_scale, fmt, policy):
    state, total = column_state(codes)
    return exact_result(state, total, in_scale, out_scale, fmt, policy)


def check_exact_spots(problems):
    for codes, in_scale, out_scale, fmt, policy, want, flag in EXACT_SPOTS:
        got = exact_code(codes, in_scale, out_scale, fmt, policy)
        if got != (want, flag):
            problems.append(f"exact sum of {[f'{code:#04x}' for code in codes[:4]]}{'...' if len(codes) > 4 else ''} "
                            f"at scales {in_scale} {out_scale} in format {fmt} policy {policy}: {got[0]:#x} {got[1]}, "
                            f"expected {want:#x} {flag}")


def check_e5m2_counts(problems):
    """Grid counts of every E5M2 code against its fields."""
    for code in range(256):
        exponent = code >> 2 & 0x1F
        fraction = code & 3
        state = STATE_FINITE
        count = fraction if exponent == 0 else (4 + fraction) << (exponent - 1)
        if exponent == 0x1F:
            state = STATE_NAN if fraction else (STATE_NEG_INF if code & 0x80 else STATE_POS_INF)
            count = 0
        if code & 0x80:
            count = -count
        if int(E5M2_COUNTS[code]) != count or int(E5M2_STATES[code]) != state:
            problems.append(f"E5M2 code {code:#04x}: count {int(E5M2_COUNTS[code])} state {int(E5M2_STATES[code])}, "
                            f"fields give {count} and {state}")


def library_code(x, fmt, policy):
    """Code of a float64 value by the casts the specification names, after
    clamping under the default policy."""
    largest = float(LARGEST_VALUE[fmt])
    source = x if policy else max(-largest, min(largest, x))
    with np.errstate(over="ignore"):
        if fmt == FP16:
            return int(np.array([source]).astype(np.float16).view(np.uint16)[0])
        if fmt == FP32:
            return int(np.array([source]).astype(np.float32).view(np.uint32)[0])
        if fmt == BF16:
            return int(np.array([source]).astype(np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)[0])
        kind = ml_dtypes.float8_e4m3fn if fmt == E4M3 else ml_dtypes.float8_e5m2
        return int(np.array([source]).astype(kind).view(np.uint8)[0])


def check_exact_rounding(problems, rng, trials=4000):
    """The integer rounding against single library casts of exact float64
    values, and random counts through the engine's path."""
    for fmt in ALL_OUTPUTS:
        precision, emin, largest = FORMAT_SHAPE[fmt]
        top = math.frexp(largest)[1]
        wrong = 0
        for _ in range(trials):
            # BF16 is cast from fp32, so its values keep 24 significant bits
            bits = 24 if fmt == BF16 else rng.choice([precision + 1, precision + 3, 30, 40, 52])
            magnitude = rng.getrandbits(bits) | 1
            exponent = rng.randint(emin - precision - 3, top + 1) - magnitude.bit_length() + 1
            if fmt == BF16 and exponent < -149:
                magnitude = magnitude >> (-149 - exponent) or 1
                exponent = -149
            policy = rng.randint(0, 1)
            negative = rng.random() < 0.5
            x = math.ldexp(float(magnitude), exponent) * (-1.0 if negative else 1.0)
            code, _ = round_output(negative, magnitude, exponent, fmt, policy)
            if code != library_code(x, fmt, policy) and wrong < 3:
                wrong += 1
                problems.append(f"{x!r} in format {fmt} policy {policy}: {code:#x}, the library cast gives "
                                f"{library_code(x, fmt, policy):#x}")
        for _ in range(trials):
            total = rng.getrandbits(rng.randint(1, 38)) * rng.choice([1, -1])
            try:
                exact_result(STATE_FINITE, total, rng.randint(-64, 63), rng.randint(-64, 63), fmt, rng.randint(0, 1))
            except ValueError as error:
                problems.append(str(error))
                break


def tie_offset(total, shift, fmt):
    """Grid units by which a count lies from a tie of the output format, or None
    when it is more than one unit away."""
    precision, emin, _ = FORMAT_SHAPE[fmt]
    magnitude = abs(total)
    top = magnitude.bit_length() - 1
    if fmt == FP32:
        quantum = top - 23
    else:
        quantum = max(top + shift, emin) - precision + 1 - shift
    if quantum < 1:
        return None
    rest = magnitude % (1 << quantum) - (1 << (quantum - 1))
    return rest if abs(rest) <= 1 else None


def check_ties(problems, seed):
    """Tie columns lie on a tie or one grid unit from it, and some of them are
    rounded the wrong way when the first rounding is to nearest even."""
    rng = random.Random(seed)
    for fmt in ALL_OUTPUTS:
        for low in ((False, True) if fmt != FP32 else (False,)):
            in_scale = -64 if low and fmt == BF16 else rng.choice([-64, -5, 0, 63])
            out_scale = tie_out_scale(fmt, in_scale, low, rng)
            group = Group(1, list(range(8)), [0] * 8, out_fmt=fmt, in_scale=in_scale, out_scale=out_scale, count=1,
                          reduce=EXACT, kind="ties")
            maker = ExactMaker(rng, group)
            shift = in_scale - GRID_BIAS + out_scale
            seen = {-1: 0, 0: 0, 1: 0}
            double = 0
            for _ in range(400):
                codes = maker.column("ties", 8, group.context())
                state, total = column_state(codes)
                offset = tie_offset(total, shift, fmt)
                if state != STATE_FINITE or offset is None:
                    problems.append(f"tie column {[f'{code:#04x}' for code in codes]} in format {fmt} at shift "
                                    f"{shift} is no tie")
                    return
                seen[offset] += 1
                if fmt != FP32:
                    steps, quantum = round_scaled(abs(total), in_scale - GRID_BIAS, 24, UNBOUNDED, NEAREST_EVEN)
                    naive = round_output(total < 0, steps, quantum + out_scale, fmt, group.sat)
                    double += naive != exact_result(state, total, in_scale, out_scale, fmt, group.sat)
            if not all(seen.values()) or (fmt != FP32 and not low and double == 0):
                problems.append(f"tie columns in format {fmt} at shift {shift}: offsets {seen}, {double} that "
                                "rounding to nearest even first would get wrong")


def main():
    parser = argparse.ArgumentParser(description="Check the generator's arithmetic against the specification.")
    parser.add_argument("--out", help="folder for the log")
    parser.add_argument("--seed", type=int, default=5)
    opts = parser.parse_args()
    rng = np.random.default_rng(opts.seed)
    problems = []
    check_pairs(problems)
    check_folds(problems, rng)
    check_first_arrival(problems)
    check_downcast(problems)
    check_upcasts(problems)
    check_additions(problems)
    check_fp16(problems, random.Random(opts.seed))
    check_sum_spots(problems)
    check_orders(problems, rng)
    check_exact_spots(problems)
    check_e5m2_counts(problems)
    check_exact_rounding(problems, random.Random(opts.seed))
    check_ties(problems, opts.seed)
    text = "\n".join(problems[:20])
    verdict = (f"minimum and maximum: {len(CASES)} pairs, every fp8 pair, 2000 rows; {len(UPCASTS)} upcasts, "
               f"{len(ADDITIONS)} additions, {len(FP16_RESULTS)} fp16 results, 600 sum columns in random orders; "
               f"{len(EXACT_SPOTS)} exact sums, every E5M2 count, exact rounding against the casts, tie columns: "
               f"{len(problems)} problems")
    if opts.out:
        os.makedirs(opts.out, exist_ok=True)
        with open(os.path.join(opts.out, "gen_check.txt"), "w") as handle:
            handle.write(verdict + "\n" + text + ("\n" if text else ""))
    print(verdict)
    if problems:
        print(text, file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

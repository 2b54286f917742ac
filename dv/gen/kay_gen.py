#!/usr/bin/env python3
# ============================================================================
# kay_gen.py
# Group scenarios, member payloads and expected results
# ============================================================================

import argparse
import math
import os
import random
import sys
from fractions import Fraction

import ml_dtypes
import numpy as np

# ----------------------------------------------------------------------------
# Formats
# ----------------------------------------------------------------------------

E4M3 = 0
E5M2 = 1
FP32 = 2
BF16 = 3
FP16 = 4
MX_E4M3 = 5
MX_E5M2 = 6

FORMAT_BYTES = {E4M3: 1, E5M2: 1, FP32: 4, BF16: 2, FP16: 2, MX_E4M3: 1, MX_E5M2: 1}
FP8_TYPES = {E4M3: ml_dtypes.float8_e4m3fn, E5M2: ml_dtypes.float8_e5m2}

# Output formats whose expected codes are library casts checked against our own rounding
CAST_TYPES = {E4M3: ml_dtypes.float8_e4m3fn, E5M2: ml_dtypes.float8_e5m2, FP16: np.float16}

# Input formats added with release 1.2, and the element format of each MX format
WIDE_INPUTS = (BF16, FP16)
MX_INPUTS = (MX_E4M3, MX_E5M2)
NEW_INPUTS = WIDE_INPUTS + MX_INPUTS
ALL_INPUTS = (E4M3, E5M2) + NEW_INPUTS
ALL_OUTPUTS = (E4M3, E5M2, FP32, BF16, FP16)
MX_ELEMENT = {MX_E4M3: E4M3, MX_E5M2: E5M2}
MX_BLOCK = 32
SCALE_NAN = 255

# precision bits, smallest normal exponent, largest finite value
FORMAT_SHAPE = {
    E4M3: (4, -6, 448.0),
    E5M2: (3, -14, 57344.0),
    FP32: (24, -126, math.ldexp(2.0 - 2.0**-23, 127)),
    BF16: (8, -126, math.ldexp(2.0 - 2.0**-7, 127)),
    FP16: (11, -14, 65504.0),
}

NAN_CODE = {E4M3: 0x7F, E5M2: 0x7E, FP32: 0x7FC00000, BF16: 0x7FC0, FP16: 0x7E00}
DEFAULT_NAN = 0x7FC00000
SAT_EITHER = 2
RANGE_EITHER = 2
MAX_ROWS = 16
CHUNK_SPACE = 1 << 16

SUM = 0
MINIMUM = 1
MAXIMUM = 2
OPERATORS = (SUM, MINIMUM, MAXIMUM)

# Reduce code of an exact E5M2 sum group: the sum operator with the exact bit
EXACT = 4

# Collectives of CFG2.coll
ALLREDUCE = 0
SCATTER = 1
GATHER = 2
COLLECTIVES = {"allreduce": ALLREDUCE, "scatter": SCATTER, "gather": GATHER}

# Operand marks of one entry, as the cover points read them
MARK_PLUS_MINUS = 1
MARK_MINUS_PLUS = 2
MARK_NAN = 4

# ----------------------------------------------------------------------------
# Input decode
# ----------------------------------------------------------------------------

DECODE = {}
for fmt, kind in FP8_TYPES.items():
    DECODE[fmt] = np.arange(256, dtype=np.uint8).view(kind).astype(np.float64)


def finite_codes(fmt):
    return [code for code in range(256) if np.isfinite(DECODE[fmt][code])]


def positive_values(fmt):
    """Finite positive fp8 values with their codes, largest first."""
    pairs = [(DECODE[fmt][code], code) for code in range(1, 128) if np.isfinite(DECODE[fmt][code])]
    return sorted(pairs, reverse=True)


# ----------------------------------------------------------------------------
# Rounding and encoding
# ----------------------------------------------------------------------------


def round_format(x, fmt):
    """Round a float64 once to nearest even at the format's precision, unbounded above."""
    if x == 0.0 or not math.isfinite(x):
        return x
    precision, emin, _ = FORMAT_SHAPE[fmt]
    exponent = max(math.frexp(abs(x))[1] - 1, emin)
    quantum = exponent - precision + 1
    steps = round(math.ldexp(abs(x), -quantum))
    value = math.ldexp(float(steps), quantum)
    if value == 0.0:
        return math.copysign(0.0, x)
    return math.copysign(value, x)


def encode(value, fmt):
    """Bits of an already rounded, representable value (or infinity)."""
    if fmt == FP32:
        return int(np.array([value], dtype=np.float32).view(np.uint32)[0])
    if fmt == BF16:
        return int(np.array([value], dtype=np.float32).view(np.uint32)[0]) >> 16
    if fmt == FP16:
        return int(np.array([value]).astype(np.float16).view(np.uint16)[0])
    return int(np.array([value]).astype(FP8_TYPES[fmt]).view(np.uint8)[0])


def overflows_by_table(x, fmt):
    """Overflow thresholds on abs(x) as the specification lists them."""
    magnitude = abs(x)
    if fmt == E4M3:
        return magnitude > 464.0
    if fmt == E5M2:
        return magnitude >= 61440.0
    if fmt == BF16:
        return magnitude >= math.ldexp(2.0 - 2.0**-8, 127)
    if fmt == FP16:
        return magnitude >= 65520.0
    return magnitude >= math.ldexp(2.0 - 2.0**-24, 127)


def downcast(x, fmt, non_saturating):
    """Expected code and overflow of x = sum * 2^out_scale."""
    if math.isnan(x):
        return NAN_CODE[fmt], False
    if math.isinf(x):
        if fmt == E4M3:
            return (0xFF if x < 0 else 0x7F), False
        return encode(x, fmt), False

    largest = FORMAT_SHAPE[fmt][2]
    rounded = round_format(x, fmt)
    overflow = abs(rounded) > largest
    if overflow != overflows_by_table(x, fmt):
        raise ValueError(f"rounding and the threshold table disagree on {x!r} in format {fmt}")

    if fmt in CAST_TYPES:
        source = x if non_saturating else max(-largest, min(largest, x))
        with np.errstate(over="ignore"):
            code = int(np.array([source]).astype(CAST_TYPES[fmt]).view(np.uint16 if fmt == FP16 else np.uint8)[0])
        if overflow and non_saturating and fmt == E4M3:
            own = 0xFF if x < 0 else 0x7F
        elif overflow:
            limit = math.copysign(math.inf if non_saturating else largest, x)
            own = encode(limit, fmt)
        else:
            own = encode(rounded, fmt)
        if code != own:
            raise ValueError(f"the cast gives {code:#x} for {x!r} in format {fmt}, rounding gives {own:#x}")
        return code, overflow

    if overflow:
        limit = math.copysign(math.inf if non_saturating else largest, x)
        return encode(limit, fmt), True
    return encode(rounded, fmt), False


# ----------------------------------------------------------------------------
# Exact sums
# ----------------------------------------------------------------------------


def exact_sum(values):
    """Sum of float64 values in member order, with the engine's NaN and zero rules."""
    if any(math.isnan(v) for v in values):
        return math.nan, 0.0
    if any(v == math.inf for v in values) and any(v == -math.inf for v in values):
        return math.nan, 0.0
    total = values[0]
    for value in values[1:]:
        total = total + value
    magnitude = sum(abs(v) for v in values if math.isfinite(v))
    return total, magnitude


# ----------------------------------------------------------------------------
# Upcast of 16-bit and MX elements
# ----------------------------------------------------------------------------
# Every element value of these formats, times any scale the engine can apply,
# is exact in float64 (magnitudes 2^-207 to 2^207), so the range rule below
# compares exact values. Sums are formed from integers, never from floats.

MIN_NORMAL = 2.0**-126
TWO_128 = 2.0**128
LARGEST_FP32 = math.ldexp(2.0 - 2.0**-23, 127)


def element_values(fmt, codes):
    """Real values of element codes as float64."""
    codes = np.asarray(codes)
    if fmt == BF16:
        return (codes.astype(np.uint32) << 16).view(np.float32).astype(np.float64)
    if fmt == FP16:
        return codes.astype(np.uint16).view(np.float16).astype(np.float64)
    return DECODE[MX_ELEMENT.get(fmt, fmt)][codes.astype(np.uint8)]


def upcast(fmt, codes, exponents, nan_scale=None):
    """fp32 codes of elements times 2^exponents after the range rule, and the
    elements that the rule clamped or flushed."""
    with np.errstate(invalid="ignore"):
        values = np.ldexp(element_values(fmt, codes), np.asarray(exponents, dtype=np.int64))
    finite = np.isfinite(values)
    magnitude = np.abs(values)
    flushed = finite & (values != 0) & (magnitude < MIN_NORMAL)
    clamped = finite & (magnitude >= TWO_128)
    values = np.where(flushed, np.copysign(0.0, values), values)
    values = np.where(clamped, np.copysign(LARGEST_FP32, values), values)
    single = values.astype(np.float32)
    if not np.array_equal(single.astype(np.float64)[finite], values[finite]):
        raise ValueError(f"an upcast value of format {fmt} is not exact in fp32")
    bits = single.view(np.uint32).copy()
    bits[np.isnan(values)] = DEFAULT_NAN
    events = flushed | clamped
    if nan_scale is not None:
        bits[nan_scale] = DEFAULT_NAN
        events &= ~np.asarray(nan_scale)
    return bits, events


def mx_exponents(scales, count, in_scale):
    """Per-element exponent and NaN mask of one MX contribution."""
    blocks = np.repeat(np.asarray(scales, dtype=np.int64), MX_BLOCK)[:count]
    return blocks - 127 + in_scale, blocks == SCALE_NAN


# ----------------------------------------------------------------------------
# fp32 accumulation in integers
# ----------------------------------------------------------------------------
# An fp32 value is held as an integer count of 2^-149, with a zero sign beside
# it: a key (units, 0) is -0 and (units, 1) any other value, so that keys sort
# in the engine's order with -0 below +0.

UNIT_SHIFT = 149
MIN_NORMAL_UNITS = 1 << 23
LARGEST_UNITS = ((1 << 24) - 1) << 253
OVERFLOW_UNITS = ((1 << 25) - 1) << 252
EXACT_ORDERS_LIMIT = 12


def key_of(bits):
    """Key of a finite fp32 code."""
    bits = int(bits)
    sign = -1 if bits & 0x80000000 else 1
    exponent = (bits >> 23) & 0xFF
    fraction = bits & 0x7FFFFF
    if exponent == 0 and fraction == 0:
        return (0, 0 if sign < 0 else 1)
    significand = fraction | (0x800000 if exponent else 0)
    return (sign * (significand << max(exponent - 1, 0)), 1)


def value_of(key):
    """float64 value of a key (exact)."""
    units, positive = key
    if units == 0:
        return 0.0 if positive else -0.0
    return math.ldexp(float(units), -UNIT_SHIFT)


def round_units(total):
    """Round to 24 significant bits, nearest even, without an exponent limit."""
    magnitude = abs(total)
    shift = magnitude.bit_length() - 24
    if shift <= 0:
        return total
    quotient, rest = divmod(magnitude, 1 << shift)
    half = 1 << (shift - 1)
    if rest > half or (rest == half and quotient & 1):
        quotient += 1
    return (quotient << shift) if total > 0 else -(quotient << shift)


def add_keys(held, incoming, ranged=True):
    """One accumulator addition: the key of the sum, and whether it was clamped
    or flushed. With ranged off the sum is only rounded."""
    total = held[0] + incoming[0]
    if total == 0:
        if held[0] == 0 and incoming[0] == 0:
            return (0, held[1] | incoming[1]), False
        return (0, 1), False
    rounded = round_units(total)
    if ranged and abs(rounded) > LARGEST_UNITS:
        return (LARGEST_UNITS if rounded > 0 else -LARGEST_UNITS, 1), True
    if ranged and abs(rounded) < MIN_NORMAL_UNITS:
        return (0, 1 if rounded > 0 else 0), True
    return (rounded, 1), False


def fold_keys(keys, ranged=True):
    """Sum in the given order; the first is taken unchanged."""
    held = keys[0]
    event = False
    for key in keys[1:]:
        held, step = add_keys(held, key, ranged)
        event |= step
    return held, event


def order_extreme(keys, lowest, ranged=True):
    """Smallest or largest sum over every arrival order. An addition never
    decreases when its held operand grows, so the extreme over the orders of a
    set is reached from the extreme of the set less its last member."""
    best = {}
    for index, key in enumerate(keys):
        best[1 << index] = key
    for mask in range(1, 1 << len(keys)):
        if mask & (mask - 1) == 0:
            continue
        choice = None
        rest = mask
        while rest:
            low = rest & -rest
            rest ^= low
            value = add_keys(best[mask ^ low], keys[low.bit_length() - 1], ranged)[0]
            if choice is None or (value < choice if lowest else value > choice):
                choice = value
        best[mask] = choice
    return best[(1 << len(keys)) - 1]


def snap(units, upward):
    """Nearest value an accumulator can hold (zero, or a normal fp32 value up to
    the largest) at or above, or at or below, an exact value in units."""
    if units == 0:
        return (0, 0 if upward else 1)
    if units < 0:
        key = snap(-units, not upward)
        return (-key[0], 1) if key[0] else (0, 1 - key[1])
    if units < MIN_NORMAL_UNITS:
        return (MIN_NORMAL_UNITS, 1) if upward else (0, 1)
    if units >= LARGEST_UNITS:
        return (LARGEST_UNITS, 1)
    whole = math.floor(units)
    quantum = 1 << max(whole.bit_length() - 24, 0)
    steps = units / quantum
    steps = math.ceil(steps) if upward else math.floor(steps)
    return (min(steps * quantum, LARGEST_UNITS), 1)


def loose_hull(keys):
    """Bounds of a sum with clamped or flushed partial sums, for more members
    than EXACT_ORDERS_LIMIT: each partial sum lies within the positive and
    negative masses added so far, grown by one rounding per addition."""
    growth = Fraction(2**24 + 2 * (len(keys) - 1), 2**24)
    positive = sum(key[0] for key in keys if key[0] > 0)
    negative = -sum(key[0] for key in keys if key[0] < 0)
    low = snap(-negative * growth, True) if negative else (0, 1)
    high = snap(positive * growth, False) if positive else (0, 0)
    return low, high


def sum_column(bits, members):
    """Expected fp32 window of one element's sum over the members, as a pair of
    keys or of special fp32 codes, and the range outcome of the element: 1 when
    an addition surely clamps or flushes, RANGE_EITHER when some order may,
    0 otherwise.

    Without a possible clamp or flush the window is the recursive-summation
    bound of the exact sum, (members - 1) x 2^-24 x the sum of magnitudes,
    narrowed to the values an accumulator can hold. Where an order may clamp
    or flush, the bound no longer holds, and the window is the smallest and
    largest sum over every arrival order with the accumulator's clamp and
    flush, taken exactly up to EXACT_ORDERS_LIMIT members and from the masses
    of each sign beyond."""
    codes = [int(code) for code in bits]
    finite = [code for code in codes if code & 0x7F800000 != 0x7F800000]
    keys = [key_of(code) for code in finite]
    nonzero = [key for key in keys if key[0] != 0]
    positive = sum(key[0] for key in nonzero if key[0] > 0)
    negative = -sum(key[0] for key in nonzero if key[0] < 0)
    spread = Fraction(2**24 + members - 1, 2**24)
    may_clamp = len(nonzero) >= 2 and max(positive, negative) * spread >= OVERFLOW_UNITS
    may_flush = len(nonzero) >= 2 and any(key[0] % MIN_NORMAL_UNITS for key in nonzero)
    outcome = RANGE_EITHER if may_clamp or may_flush else 0

    # Every order clamps when all operands are finite and of one sign, and
    # their mass less every rounding still reaches the overflow threshold
    shrink = Fraction(2**24 - members + 1, 2**24)
    if (may_clamp and len(finite) == len(codes) and min(positive, negative) == 0 and
            max(positive, negative) * shrink >= OVERFLOW_UNITS):
        outcome = 1

    if any(is_nan(code) for code in codes):
        return (DEFAULT_NAN, DEFAULT_NAN), outcome
    infinities = {code for code in codes if code & 0x7FFFFFFF == 0x7F800000}
    if len(infinities) == 2:
        return (DEFAULT_NAN, DEFAULT_NAN), outcome
    if infinities:
        code = infinities.pop()
        return (code, code), outcome

    if len(nonzero) == 1:
        return (nonzero[0], nonzero[0]), outcome
    if not nonzero:
        held, _ = fold_keys(keys)
        return (held, held), outcome
    if outcome == 0:
        exact = positive - negative
        bound = Fraction((members - 1) * (positive + negative), 2**24)
        return (snap(exact - bound, True), snap(exact + bound, False)), outcome
    if len(keys) <= EXACT_ORDERS_LIMIT:
        return (order_extreme(keys, True), order_extreme(keys, False)), outcome
    return loose_hull(keys), outcome


# ----------------------------------------------------------------------------
# Exact sums
# ----------------------------------------------------------------------------
# An exact group's element is an integer count of the grid unit
# u = 2^(in_scale - 16), or a NaN or infinity state. Counts are rounded into
# each output format with integer arithmetic from the format's fields.

GRID_BIAS = 16
STATE_FINITE = 0
STATE_POS_INF = 1
STATE_NEG_INF = 2
STATE_NAN = 3
NEAREST_EVEN = 0
TO_ODD = 1
UNBOUNDED = -(1 << 20)

# exponent bits, fraction bits, bias
FORMAT_FIELDS = {E4M3: (4, 3, 7), E5M2: (5, 2, 15), FP32: (8, 23, 127), BF16: (8, 7, 127), FP16: (5, 10, 15)}
SIGN_BIT = {E4M3: 0x80, E5M2: 0x80, FP32: 0x80000000, BF16: 0x8000, FP16: 0x8000}
INF_CODE = {E5M2: 0x7C, FP32: 0x7F800000, BF16: 0x7F80, FP16: 0x7C00}
LARGEST_VALUE = {fmt: Fraction(shape[2]) for fmt, shape in FORMAT_SHAPE.items()}
TOP_EXPONENT = {fmt: math.frexp(shape[2])[1] - 1 for fmt, shape in FORMAT_SHAPE.items()}


def e5m2_count(code):
    """Signed count of 2^-16 of a finite E5M2 code, from its ml_dtypes value."""
    units = Fraction(float(DECODE[E5M2][code])) * 2**GRID_BIAS
    if units.denominator != 1:
        raise ValueError(f"E5M2 code {code:#x} is not a whole number of grid units")
    return int(units)


E5M2_COUNTS = np.zeros(256, dtype=np.int64)
E5M2_STATES = np.zeros(256, dtype=np.int64)
for _code in range(256):
    _value = DECODE[E5M2][_code]
    if math.isnan(_value):
        E5M2_STATES[_code] = STATE_NAN
    elif math.isinf(_value):
        E5M2_STATES[_code] = STATE_POS_INF if _value > 0 else STATE_NEG_INF
    else:
        E5M2_COUNTS[_code] = e5m2_count(_code)
COUNT_CODE = {int(E5M2_COUNTS[code]): code for code in range(1, 0x7C)}
COUNT_STEPS = sorted(COUNT_CODE)


def count_code(count, rng=None):
    """E5M2 code of a signed representable count; zero takes a random sign when rng is given."""
    if count == 0:
        return rng.choice([0x00, 0x80]) if rng else 0x00
    return COUNT_CODE[abs(count)] | (0x80 if count < 0 else 0)


def column_state(codes):
    """State and count total of one element over the members' E5M2 codes."""
    states = {int(E5M2_STATES[code]) for code in codes}
    if STATE_NAN in states or {STATE_POS_INF, STATE_NEG_INF} <= states:
        return STATE_NAN, 0
    if STATE_POS_INF in states:
        return STATE_POS_INF, 0
    if STATE_NEG_INF in states:
        return STATE_NEG_INF, 0
    return STATE_FINITE, int(sum(int(E5M2_COUNTS[code]) for code in codes))


def round_scaled(magnitude, exponent, precision, emin, mode):
    """magnitude x 2^exponent rounded to precision bits, subnormal below 2^emin,
    as (steps, quantum) with the value steps x 2^quantum."""
    top = magnitude.bit_length() - 1 + exponent
    quantum = max(top, emin) - precision + 1
    shift = quantum - exponent
    if shift <= 0:
        return magnitude << -shift, quantum
    steps, rest = divmod(magnitude, 1 << shift)
    if mode == TO_ODD:
        return steps | (1 if rest else 0), quantum
    half = 1 << (shift - 1)
    if rest > half or (rest == half and steps & 1):
        steps += 1
    return steps, quantum


def scaled_value(steps, quantum):
    return Fraction(steps) * Fraction(2) ** quantum


def encode_fields(negative, steps, quantum, fmt):
    """Bits of a finite value steps x 2^quantum that the format holds."""
    exponent_bits, fraction_bits, bias = FORMAT_FIELDS[fmt]
    sign = SIGN_BIT[fmt] if negative else 0
    if steps == 0:
        return sign
    top = steps.bit_length() - 1 + quantum
    emin = 1 - bias
    if top < emin:
        return sign | steps << (quantum - emin + fraction_bits)
    shift = quantum - top + fraction_bits
    significand = steps << shift if shift >= 0 else steps >> -shift
    if scaled_value(significand, top - fraction_bits) != scaled_value(steps, quantum):
        raise ValueError(f"{steps} x 2^{quantum} does not fit format {fmt}")
    return sign | (top + bias) << fraction_bits | (significand - (1 << fraction_bits))


def special_code(state, fmt):
    if state == STATE_NAN:
        return NAN_CODE[fmt]
    sign = SIGN_BIT[fmt] if state == STATE_NEG_INF else 0
    return (0x7F if fmt == E4M3 else INF_CODE[fmt]) | sign


def round_output(negative, magnitude, exponent, fmt, non_saturating):
    """Code and overflow of magnitude x 2^exponent rounded once to nearest even."""
    precision, emin, _ = FORMAT_SHAPE[fmt]
    steps, quantum = round_scaled(magnitude, exponent, precision, emin, NEAREST_EVEN)
    if scaled_value(steps, quantum) <= LARGEST_VALUE[fmt]:
        return encode_fields(negative, steps, quantum, fmt), False
    if non_saturating:
        return special_code(STATE_NEG_INF if negative else STATE_POS_INF, fmt), True
    steps, quantum = round_scaled(int(LARGEST_VALUE[fmt]), 0, precision, emin, NEAREST_EVEN)
    return encode_fields(negative, steps, quantum, fmt), True


def exact_result(state, total, in_scale, out_scale, fmt, non_saturating):
    """Expected code and saturated flag of one element of an exact group.

    FP32 results are the count rounded to nearest even at 24 bits, then scaled
    and rounded by the downcast; other formats are the exact sum times
    2^out_scale rounded once. Both are checked against the engine's path
    (round to odd at 24 bits, then the downcast) and the float64 downcast."""
    if state != STATE_FINITE:
        return special_code(state, fmt), False
    if total == 0:
        return 0, False
    negative = total < 0
    magnitude = abs(total)
    grid = in_scale - GRID_BIAS
    if fmt == FP32:
        steps, quantum = round_scaled(magnitude, grid, 24, UNBOUNDED, NEAREST_EVEN)
        code, overflow = round_output(negative, steps, quantum + out_scale, fmt, non_saturating)
        x = math.ldexp(float(steps), quantum + out_scale)
    else:
        code, overflow = round_output(negative, magnitude, grid + out_scale, fmt, non_saturating)
        steps, quantum = round_scaled(magnitude, grid, 24, UNBOUNDED, TO_ODD)
        engine = round_output(negative, steps, quantum + out_scale, fmt, non_saturating)
        if engine != (code, overflow):
            raise ValueError(f"count {total} at grid 2^{grid}: rounding to odd first gives {engine}, "
                             f"once-rounding gives {(code, overflow)} in format {fmt}")
        x = math.ldexp(float(magnitude), grid + out_scale)
    if downcast(-x if negative else x, fmt, non_saturating) != (code, overflow):
        raise ValueError(f"count {total} at grid 2^{grid}: the float64 downcast gives "
                         f"{downcast(-x if negative else x, fmt, non_saturating)}, the count gives {(code, overflow)}")
    return code, overflow


# ----------------------------------------------------------------------------
# Minimum and maximum
# ----------------------------------------------------------------------------


def fp32_bits(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def fp32_value(bits):
    return float(np.array([bits], dtype=np.uint32).view(np.float32)[0])


def read_operand(bits):
    """An fp32 operand as the engine reads it: subnormals become zero of their sign."""
    if bits & 0x7F800000 == 0:
        return bits & 0x80000000
    return bits


def is_nan(bits):
    return bits & 0x7F800000 == 0x7F800000 and bits & 0x007FFFFF != 0


def order_key(bits):
    """Total order of non-NaN fp32 codes with -0 below +0."""
    magnitude = bits & 0x7FFFFFFF
    return -magnitude - 1 if bits & 0x80000000 else magnitude


def minimum(a, b):
    """IEEE 754-2019 minimum of two fp32 codes."""
    a, b = read_operand(a), read_operand(b)
    if is_nan(a) or is_nan(b):
        return DEFAULT_NAN
    return a if order_key(a) <= order_key(b) else b


def maximum(a, b):
    """IEEE 754-2019 maximum of two fp32 codes."""
    a, b = read_operand(a), read_operand(b)
    if is_nan(a) or is_nan(b):
        return DEFAULT_NAN
    return a if order_key(a) >= order_key(b) else b


def fold(operator, codes):
    """Fold fp32 codes in the given order; the first is taken unchanged."""
    step = minimum if operator == MINIMUM else maximum
    held = DEFAULT_NAN if is_nan(codes[0]) else codes[0]
    for code in codes[1:]:
        held = step(held, code)
    return held


def zero_marks(operator, codes):
    """Marks of a fold that compares a held zero with an incoming one of the other sign."""
    step = minimum if operator == MINIMUM else maximum
    marks = 0
    held = codes[0]
    for code in codes[1:]:
        if held == 0x00000000 and code == 0x80000000:
            marks |= MARK_PLUS_MINUS
        elif held == 0x80000000 and code == 0x00000000:
            marks |= MARK_MINUS_PLUS
        held = step(held, code)
    return marks


# ----------------------------------------------------------------------------
# Member data
# ----------------------------------------------------------------------------


class DataMaker:
    """Member codes of fp8 elements (also the elements of the MX formats)."""

    sign = 0x80
    magnitude = 0x7F
    nan_other = 0x7E
    small = 0x08

    def __init__(self, rng, fmt):
        self.rng = rng
        self.fmt = fmt
        self.finite = finite_codes(fmt)
        self.positive = positive_values(fmt)
        self.nan = 0x7F
        self.inf = 0x7C if fmt == E5M2 else None
        self.largest = self.positive[0][1]

    def below(self, remaining):
        """Largest positive value at or below remaining, with its code, or None."""
        for magnitude, code in self.positive:
            if magnitude <= remaining:
                return magnitude, code
        return None

    def random_code(self, moderate):
        if moderate:
            # Middle exponents keep most sums away from the output limits
            while True:
                code = self.rng.choice(self.finite)
                if 2.0**-4 <= abs(DECODE[self.fmt][code]) <= 32.0 or code & 0x7F == 0:
                    return code
        return self.rng.choice(self.finite)

    def decompose(self, target, members):
        """Member codes whose sum comes as close to target as greedy allows."""
        codes = []
        remaining = abs(target)
        sign = self.sign if target < 0 else 0
        for _ in range(members):
            found = self.below(remaining)
            if found is None:
                codes.append(self.rng.choice([0, self.sign]))
            else:
                codes.append(found[1] | sign)
                remaining -= found[0]
        self.rng.shuffle(codes)
        return codes

    def column(self, kind, members, context):
        """One element's codes for every member."""
        rng = self.rng
        if kind == "blend":
            pick = rng.choice(["wide", "wide", "saturate", "saturate", "special", "zeros"])
            return self.column(pick, members, context)
        if kind == "random":
            return [self.random_code(True) for _ in range(members)]
        if kind == "wide":
            return [self.random_code(False) for _ in range(members)]

        if kind == "zeros":
            recipe = rng.choice(["pos", "neg", "mix", "cancel", "cancel", "plain"])
            if recipe == "pos":
                return [0] * members
            if recipe == "neg":
                return [self.sign] * members
            if recipe == "mix":
                codes = [rng.choice([0, self.sign]) for _ in range(members)]
                if members > 1:
                    codes[rng.randrange(members)] = 0
                return codes
            if recipe == "cancel" and members > 1:
                codes = [rng.choice([0, self.sign]) for _ in range(members)]
                first, second = rng.sample(range(members), 2)
                code = self.random_code(False) & self.magnitude or self.small
                codes[first] = code
                codes[second] = code | self.sign
                return codes
            return [self.random_code(True) for _ in range(members)]

        if kind == "special":
            codes = [self.random_code(True) for _ in range(members)]
            recipes = ["nan", "plain"]
            if self.inf is not None:
                recipes += ["inf", "ninf", "opposite", "same", "nan_inf"]
            recipe = rng.choice(recipes)
            spot = rng.randrange(members)
            if recipe == "nan":
                codes[spot] = self.nan | rng.choice([0, self.sign])
            elif recipe == "inf":
                codes[spot] = self.inf
            elif recipe == "ninf":
                codes[spot] = self.inf | self.sign
            elif recipe in ("opposite", "same") and members > 1:
                other = (spot + 1 + rng.randrange(members - 1)) % members
                codes[spot] = self.inf
                codes[other] = self.inf | (self.sign if recipe == "opposite" else 0)
            elif recipe == "nan_inf" and members > 1:
                other = (spot + 1 + rng.randrange(members - 1)) % members
                codes[spot] = self.inf
                codes[other] = self.nan_other | rng.choice([0, self.sign])
            return codes

        # Every element of the first members' contributions special, so that
        # whole rows meet NaN or opposite infinities at the adder
        if kind == "nan_rows":
            codes = [self.random_code(True) for _ in range(members)]
            codes[0] = self.nan | rng.choice([0, self.sign])
            return codes
        if kind == "inf_rows" and self.inf is not None and members > 1:
            codes = [self.random_code(True) for _ in range(members)]
            codes[0] = self.inf
            codes[1] = self.inf | self.sign
            return codes

        # Minimum and maximum: signed zeros in both orders, NaN, infinities and
        # the largest values among ordinary ones
        if kind == "extremes":
            codes = [self.random_code(False) for _ in range(members)]
            recipes = ["zeros", "zeros_low", "zeros_high", "nan", "largest", "plain"]
            if self.inf is not None:
                recipes += ["inf", "ninf", "both_inf"]
            recipe = rng.choice(recipes)
            spot = rng.randrange(members)
            other = (spot + 1 + rng.randrange(members - 1)) % members if members > 1 else spot
            if recipe == "zeros":
                codes = [rng.choice([0, self.sign]) for _ in range(members)]
            elif recipe in ("zeros_low", "zeros_high"):
                sign = 0 if recipe == "zeros_low" else self.sign
                codes = [self.random_code(True) & self.magnitude | sign for _ in range(members)]
                codes[spot] = rng.choice([0, self.sign])
                codes[other] = codes[spot] ^ self.sign
            elif recipe == "nan":
                codes[spot] = self.nan | rng.choice([0, self.sign])
            elif recipe == "largest":
                codes[spot] = self.largest | rng.choice([0, self.sign])
                codes[other] = self.largest | rng.choice([0, self.sign])
            elif recipe == "inf":
                codes[spot] = self.inf
            elif recipe == "ninf":
                codes[spot] = self.inf | self.sign
            elif recipe == "both_inf":
                codes[spot] = self.inf
                codes[other] = self.inf | self.sign
            return codes
        if kind in ("positive", "negative"):
            sign = 0 if kind == "positive" else self.sign
            codes = [self.random_code(True) & self.magnitude | sign for _ in range(members)]
            if rng.random() < 0.1:
                codes[rng.randrange(members)] = sign
            return codes

        if kind == "saturate":
            limit = context["limit"]
            factor = rng.choice([0.25, 0.9, 0.999, 1.0, 1.0, 1.001, 1.03, 1.1, 4.0])
            target = limit * factor * rng.choice([1.0, -1.0])
            return self.decompose(target, members)

        # Sums around the smallest normal fp16 result
        if kind == "tiny_out":
            factor = rng.choice([0.001, 0.03, 0.3, 0.6, 0.99, 1.0, 1.5])
            return self.decompose(context["tiny"] * factor * rng.choice([1.0, -1.0]), members)

        raise ValueError(f"unknown data kind {kind}")


class WideMaker(DataMaker):
    """Member codes of BF16 or FP16 elements."""

    sign = 0x8000
    magnitude = 0x7FFF

    def __init__(self, rng, fmt):
        self.rng = rng
        self.fmt = fmt
        self.fraction_bits = 7 if fmt == BF16 else 10
        self.bias = 127 if fmt == BF16 else 15
        self.inf = (0xFF if fmt == BF16 else 0x1F) << self.fraction_bits
        self.nan = self.inf | 1 << (self.fraction_bits - 1)
        self.nan_other = self.inf | 1
        self.largest = self.inf - 1
        self.small = self.code(0, -3, 0)
        self.dtype = ml_dtypes.bfloat16 if fmt == BF16 else np.float16

    def code(self, negative, exponent, fraction):
        return (self.sign if negative else 0) | (exponent + self.bias) << self.fraction_bits | fraction

    def value(self, code):
        return float(element_values(self.fmt, [code])[0])

    def nearest(self, value):
        """Code of a value rounded to the format, checked to be within one step."""
        code = int(np.array([value]).astype(self.dtype).view(np.uint16)[0])
        if not math.isfinite(self.value(code)):
            raise ValueError(f"{value!r} is beyond format {self.fmt}")
        return code

    def spread(self, low, high):
        return self.code(self.rng.random() < 0.5, self.rng.randint(low, high), self.rng.getrandbits(self.fraction_bits))

    def random_code(self, moderate):
        if self.rng.random() < 0.05:
            return self.rng.choice([0, self.sign])
        if moderate:
            return self.spread(-4, 4)
        if self.fmt == FP16:
            while True:
                code = self.rng.getrandbits(16)
                if code & self.inf != self.inf:
                    return code
        return self.spread(-40, 40)

    def below(self, remaining):
        if remaining <= 0.0:
            return None
        code = self.nearest(min(remaining, self.value(self.largest)))
        if self.value(code) > remaining:
            code -= 1
        return (self.value(code), code) if code else None

    def scaled(self, negative, magnitude, in_scale):
        """Code of the element whose value times 2^in_scale is nearest magnitude."""
        code = self.nearest(math.ldexp(magnitude, -in_scale))
        return code | self.sign if negative else code

    def column(self, kind, members, context):
        rng = self.rng
        if kind == "range":
            return self.range_column(members, context["in_scale"])
        if kind == "subnormal":
            codes = []
            for _ in range(members):
                pick = rng.random()
                if pick < 0.6:
                    codes.append((self.sign if rng.random() < 0.5 else 0) | rng.randrange(1, 1 << self.fraction_bits))
                elif pick < 0.8:
                    lowest = 1 - self.bias
                    codes.append(self.spread(lowest, lowest + 6))
                else:
                    codes.append(rng.choice([0, self.sign]))
            return codes
        return super().column(kind, members, context)

    def range_column(self, members, in_scale):
        """Elements that leave fp32's range at the upcast or in the accumulator."""
        rng = self.rng
        codes = [self.random_code(True) for _ in range(members)]
        spot = rng.randrange(members)
        other = (spot + 1 + rng.randrange(members - 1)) % members if members > 1 else spot
        negative = rng.random() < 0.5
        recipe = rng.choice(["clamp_pair", "clamp_one", "overflow", "overflow_mixed", "flush", "cancel_tiny", "plain"])
        huge = min(math.ldexp(rng.choice([1.0, 1.5, 1.9921875]), 128), math.ldexp(self.value(self.largest), in_scale))
        big = math.ldexp(rng.choice([1.0, 1.25, 1.5, 1.75]), 126 + rng.randint(0, 1))
        if recipe == "clamp_pair" and members > 1:
            codes = [rng.choice([0, self.sign]) for _ in range(members)]
            codes[spot] = self.scaled(negative, huge, in_scale)
            codes[other] = codes[spot] ^ self.sign
        elif recipe == "clamp_one":
            codes[spot] = self.scaled(negative, huge, in_scale)
        elif recipe in ("overflow", "overflow_mixed") and members > 1:
            codes = [rng.choice([0, self.sign]) for _ in range(members)]
            chosen = rng.sample(range(members), rng.randint(2, members))
            for place, index in enumerate(chosen):
                flip = recipe == "overflow_mixed" and place == len(chosen) - 1 and place >= 2
                codes[index] = self.scaled(negative != flip, big, in_scale)
        elif recipe == "flush":
            codes[spot] = self.scaled(negative, math.ldexp(rng.choice([1.0, 1.5]), rng.randint(-133, -127)), in_scale)
        elif recipe == "cancel_tiny" and members > 1:
            codes = [rng.choice([0, self.sign]) for _ in range(members)]
            codes[spot] = self.scaled(negative, math.ldexp(1.0 + rng.randint(1, 127) / 128.0, -126), in_scale)
            codes[other] = self.scaled(not negative, MIN_NORMAL, in_scale)
        return codes


class ExactMaker(DataMaker):
    """Member codes of exact E5M2 groups: ties of the output format, large
    values that cancel around small ones, and the largest magnitude."""

    def __init__(self, rng, group):
        super().__init__(rng, E5M2)
        self.out_fmt = group.out_fmt
        self.shift = group.in_scale - GRID_BIAS + group.out_scale

    def pad(self, parts, members):
        """Fill up to members with zeros, cancelling pairs and halved parts."""
        rng = self.rng
        parts = list(parts)
        while len(parts) < members:
            pick = rng.random()
            halves = [index for index, part in enumerate(parts) if part % 2 == 0 and abs(part) // 2 in COUNT_CODE]
            if pick < 0.35 and members - len(parts) >= 2:
                step = rng.choice(COUNT_STEPS) * rng.choice([1, -1])
                parts += [step, -step]
            elif pick < 0.7 and halves:
                index = rng.choice(halves)
                parts[index] //= 2
                parts.append(parts[index])
            else:
                parts.append(0)
        rng.shuffle(parts)
        return [count_code(part, rng) for part in parts]

    def tie_places(self):
        """(base exponent, quantum exponent) in grid units of every binade
        where a tie of the output format can be built from a base 2^A."""
        precision, emin, _ = FORMAT_SHAPE[self.out_fmt]
        places = []
        for base in range(1, 32):
            exponent = base + self.shift
            if exponent > TOP_EXPONENT[self.out_fmt] or (self.out_fmt == FP32 and exponent < emin):
                continue
            quantum = max(exponent, emin) - precision + 1 - self.shift
            if 1 <= quantum <= base:
                places.append((base, quantum))
        return places

    def tie_column(self, members):
        """A sum exactly halfway between two output values, or one grid unit
        either side; half of them in binades where that unit lies below the
        24 bits kept by the engine's first rounding."""
        rng = self.rng
        places = self.tie_places()
        if members < 2 or not places:
            return [self.random_code(False) for _ in range(members)]
        deep = [place for place in places if place[0] >= 25]
        base, quantum = rng.choice(deep if deep and rng.random() < 0.5 else places)
        half = 1 << (quantum - 1)
        offset = rng.choice([-1, 0, 0, 1]) if members > 2 else 0
        sign = rng.choice([1, -1])
        parts = [1 << base, rng.choice([half, 3 * half])] + ([offset] if offset else [])
        return self.pad([sign * part for part in parts], members)

    def cancel_column(self, members):
        """Large values and their negatives around small ones, so that an fp32
        sum would lose the small ones in some orders."""
        rng = self.rng
        large = [step for step in COUNT_STEPS if step >= 1 << 28]
        small = [step for step in COUNT_STEPS if step <= 1 << 3]
        parts = []
        while len(parts) + 2 <= members and (not parts or rng.random() < 0.5):
            step = rng.choice(large) * rng.choice([1, -1])
            parts += [step, -step]
        while len(parts) < members:
            parts.append(rng.choice(small) * rng.choice([1, -1]))
        rng.shuffle(parts)
        return [count_code(part, rng) for part in parts]

    def column(self, kind, members, context):
        rng = self.rng
        if kind == "ties":
            return self.tie_column(members)
        if kind == "cancel":
            return self.cancel_column(members)
        if kind == "largest":
            recipe = rng.choice(["plus", "minus", "mixed", "pairs"])
            if recipe == "plus":
                return [self.largest] * members
            if recipe == "minus":
                return [self.largest | self.sign] * members
            if recipe == "pairs":
                codes = [self.largest, self.largest | self.sign] * (members // 2) + [self.largest] * (members % 2)
                rng.shuffle(codes)
                return codes
            return [self.largest | rng.choice([0, self.sign]) for _ in range(members)]
        return super().column(kind, members, context)


class ScaleMaker:
    """E8M0 block scales of one MX contribution."""

    EDGES = (0, 1, 126, 127, 128, 253, 254, SCALE_NAN)

    def __init__(self, rng):
        self.rng = rng

    def flat(self, limit):
        """A scale that brings limit into the middle of the fp8 range."""
        if limit <= 0.0:
            return 127
        return max(1, min(254, 127 + round(math.log2(limit)) - 7 + self.rng.randint(-1, 1)))

    def row(self, kind, blocks, shared):
        """Scales of one contribution; shared holds the per-block choices common to the members."""
        rng = self.rng
        if kind == "random":
            return [127 + rng.randint(-8, 8) for _ in range(blocks)]
        if kind == "wide":
            return [rng.randint(96, 158) for _ in range(blocks)]
        if kind == "flat":
            return list(shared)
        if kind == "edges":
            row = []
            for block in range(blocks):
                pick = rng.random()
                if pick < 0.4:
                    row.append(shared[block])
                elif pick < 0.8:
                    row.append(rng.choice(self.EDGES))
                else:
                    row.append(rng.randrange(256))
            return row
        raise ValueError(f"unknown scale kind {kind}")


# ----------------------------------------------------------------------------
# Groups
# ----------------------------------------------------------------------------


class Group:
    def __init__(self, gid, ranks, ports, **fields):
        self.gid = gid
        self.ranks = sorted(ranks)
        self.port_of = dict(zip(ranks, ports))
        self.in_fmt = fields.get("in_fmt", E4M3)
        self.out_fmt = fields.get("out_fmt", E4M3)
        self.sat = fields.get("sat", 0)
        self.in_scale = fields.get("in_scale", 0)
        self.out_scale = fields.get("out_scale", 0)
        self.quota = fields.get("quota", 4)
        self.timeout = fields.get("timeout", 100000)
        self.base = fields.get("base", 0)
        self.count = fields["count"]
        self.chunks = fields.get("chunks", 8)
        self.kind = fields.get("kind", "random")
        self.entries = min(fields.get("entries", 4), self.chunks)
        self.faulty = fields.get("faulty", 0)
        self.reduce = fields.get("reduce", SUM)
        self.scales = fields.get("scales", "random")
        self.twin = fields.get("twin")
        self.coll = fields.get("coll", ALLREDUCE)

    def set_collective(self, coll):
        """Reduce-scatter and all-gather groups hold ranks 0 to N - 1; the
        members keep their ports in rank order."""
        self.coll = coll
        if coll != ALLREDUCE:
            ports = [self.port_of[rank] for rank in self.ranks]
            self.ranks = list(range(len(ports)))
            self.port_of = dict(zip(self.ranks, ports))

    def limit_target(self):
        """Sum that lands on the output format's overflow threshold."""
        threshold = {E4M3: 464.0, E5M2: 61440.0, BF16: math.ldexp(2.0 - 2.0**-8, 127), FP32: math.ldexp(2.0, 127),
                     FP16: 65520.0}
        return threshold[self.out_fmt] * 2.0 ** (-self.out_scale - self.in_scale)

    def context(self):
        return {"limit": self.limit_target(), "tiny": 2.0 ** (-14 - self.out_scale - self.in_scale),
                "in_scale": self.in_scale}


def operator_of(index, opts):
    """Operator of the index-th group of a traffic or perf scenario."""
    if opts.operators == "mixed":
        return OPERATORS[index % 3]
    return {"sum": SUM, "minimum": MINIMUM, "maximum": MAXIMUM}[opts.operators]


FORMAT_CHOICES = {"mixed": ALL_INPUTS, "new": NEW_INPUTS, "bf16": (BF16,), "fp16": (FP16,), "mx_e4m3": (MX_E4M3,),
                  "mx_e5m2": (MX_E5M2,)}


def input_of(index, opts, fp8_format):
    """Input format of the index-th group of a traffic or perf scenario."""
    if opts.formats == "fp8":
        return fp8_format
    inputs = FORMAT_CHOICES[opts.formats]
    return inputs[index % len(inputs)]


def output_of(index, opts, fp8_format):
    """Output format of the index-th traffic group: every format in turn beside new inputs."""
    return fp8_format if opts.formats == "fp8" else ALL_OUTPUTS[index % len(ALL_OUTPUTS)]


def spread_ports(ranks, ports, rng, mode="round"):
    if mode == "round":
        return [index % ports for index in range(len(ranks))]
    return [rng.randrange(ports) for _ in ranks]


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------


def scenario(name, opts, rng):
    ports, lanes, slots, members = opts.ports, opts.lanes, opts.slots, opts.members
    full = MAX_ROWS * lanes
    groups = []

    def one_per_port(gid, count_members=None, **fields):
        size = count_members or min(8, members)
        ranks = sorted(rng.sample(range(members), size))
        groups.append(Group(gid, ranks, spread_ports(ranks, ports, rng), **fields))

    if name == "basic":
        one_per_port(5, count=full, chunks=opts.chunks, base=0xFFF0, out_scale=-3, quota=min(4, slots))

    elif name == "many":
        for index in range(opts.groups):
            gid = rng.randrange(256)
            while gid in [g.gid for g in groups]:
                gid = rng.randrange(256)
            size = rng.randint(1, min(8, members))
            ranks = sorted(rng.sample(range(members), size))
            in_fmt = rng.choice([E4M3, E4M3, E5M2])
            groups.append(
                Group(
                    gid,
                    ranks,
                    spread_ports(ranks, ports, rng, "random"),
                    in_fmt=in_fmt,
                    out_fmt=rng.choice([E4M3, E5M2, FP32, BF16]),
                    sat=rng.randint(0, 1),
                    in_scale=rng.randint(-4, 4),
                    out_scale=rng.randint(-6, 2),
                    quota=rng.randint(1, min(4, slots)),
                    base=rng.choice([0, 0xFFFE, rng.randrange(CHUNK_SPACE)]),
                    count=rng.choice([1, lanes - 1, lanes, lanes + 1, rng.randint(1, full), full]),
                    chunks=opts.chunks,
                    kind=rng.choice(["random", "random", "wide"]),
                )
            )

    elif name == "same_cycle":
        ranks = list(range(min(ports, members)))
        groups.append(Group(9, ranks, ranks, count=full, chunks=opts.chunks, out_scale=-3, quota=2))
        groups.append(
            Group(10, ranks, ranks, in_fmt=E5M2, out_fmt=FP32, count=full, chunks=opts.chunks, quota=2)
        )

    elif name == "shared_port":
        ranks = list(range(min(8, members)))
        groups.append(Group(1, ranks, [0] * len(ranks), count=lanes * 2, chunks=opts.chunks, out_scale=-3))
        groups.append(Group(2, ranks, [i % 2 for i in ranks], count=full, chunks=opts.chunks, out_scale=-3))
        wide = sorted(rng.sample(range(members), min(members, 16)))
        groups.append(
            Group(3, wide, [ports - 1 - i % 3 for i in range(len(wide))], count=lanes * 3 + 5, chunks=opts.chunks,
                  out_fmt=FP32)
        )

    elif name in ("zeros", "special"):
        gid = 20
        for in_fmt in (E4M3, E5M2):
            for out_fmt in (E4M3, E5M2, FP32, BF16):
                for size in ((1, 2, 8) if out_fmt == E4M3 else (5,)):
                    size = min(size, members)
                    ranks = sorted(rng.sample(range(members), size))
                    groups.append(
                        Group(gid, ranks, spread_ports(ranks, ports, rng, "random"), in_fmt=in_fmt,
                              out_fmt=out_fmt, count=rng.choice([lanes, 2 * lanes + 7]), chunks=opts.chunks,
                              kind=name, out_scale=-2, quota=2)
                    )
                    gid += 1

    elif name == "special_rows":
        gid = 60
        for in_fmt, kind in ((E4M3, "nan_rows"), (E5M2, "nan_rows"), (E5M2, "inf_rows")):
            for out_fmt in (E4M3, FP32):
                ranks = sorted(rng.sample(range(members), min(4, members)))
                groups.append(
                    Group(gid, ranks, spread_ports(ranks, ports, rng), in_fmt=in_fmt, out_fmt=out_fmt,
                          count=2 * lanes, chunks=opts.chunks, kind=kind, quota=2)
                )
                gid += 1

    elif name in ("saturate", "formats"):
        gid = 40
        for in_fmt in (E4M3, E5M2):
            for out_fmt in (E4M3, E5M2, FP32, BF16):
                for sat in (0, 1):
                    if name == "saturate":
                        big = out_fmt in (FP32, BF16)
                        in_scale, out_scale = (63, 63) if big else (0, rng.choice([0, 1, 4]))
                    else:
                        in_scale = rng.choice([-64, -20, -1, 0, 3, 63])
                        out_scale = rng.choice([-64, -9, 0, 2, 30, 63])
                        if out_fmt in (E4M3, E5M2):
                            # keep some results inside the fp8 range
                            out_scale = rng.choice([out_scale, -in_scale, -in_scale - 4])
                        out_scale = max(-64, min(63, out_scale))
                    size = min(rng.choice([3, 8]), members)
                    ranks = sorted(rng.sample(range(members), size))
                    group = Group(gid, ranks, spread_ports(ranks, ports, rng, "random"), in_fmt=in_fmt,
                                  out_fmt=out_fmt, sat=sat, in_scale=in_scale, out_scale=out_scale,
                                  count=rng.choice([lanes, full // 2 + 3]), chunks=opts.chunks,
                                  kind="saturate" if name == "saturate" else "wide", quota=2)
                    groups.append(group)
                    gid += 1

    elif name == "minmax":
        # Each operator, input and output format and policy, with extreme values
        gid = 80
        for operator in (MINIMUM, MAXIMUM):
            for in_fmt in (E4M3, E5M2):
                for out_fmt in (E4M3, E5M2, FP32, BF16):
                    for sat in (0, 1):
                        if out_fmt in (FP32, BF16):
                            in_scale, out_scale = rng.choice([(0, -2), (63, 62), (-20, 3)])
                        else:
                            in_scale, out_scale = 0, rng.choice([-3, 0, 1, 4])
                        size = min(rng.choice([2, 5, 8]), members)
                        ranks = sorted(rng.sample(range(members), size))
                        groups.append(
                            Group(gid, ranks, spread_ports(ranks, ports, rng, "random"), in_fmt=in_fmt,
                                  out_fmt=out_fmt, sat=sat, in_scale=in_scale, out_scale=out_scale,
                                  count=rng.choice([lanes, full // 2 + 3]), chunks=opts.chunks, kind="extremes",
                                  quota=2, reduce=operator)
                        )
                        gid += 1

    elif name == "minmax_sign":
        # Minimum over positive rows, maximum over negative rows, one-member
        # groups and signed zeros, so that a first arrival is never mixed
        # with -0
        gid = 120
        plan = [
            (MINIMUM, "positive", 8), (MAXIMUM, "negative", 8),
            (MINIMUM, "positive", 1), (MAXIMUM, "negative", 1),
            (MINIMUM, "extremes", 1), (MAXIMUM, "extremes", 1),
            (MINIMUM, "extremes", 2), (MAXIMUM, "extremes", 2),
            (MINIMUM, "extremes", 4), (MAXIMUM, "extremes", 4),
        ]
        for in_fmt in (E4M3, E5M2):
            for index, (operator, kind, size) in enumerate(plan):
                size = min(size, members)
                ranks = sorted(rng.sample(range(members), size))
                groups.append(
                    Group(gid, ranks, spread_ports(ranks, ports, rng, "random"), in_fmt=in_fmt,
                          out_fmt=[E4M3, FP32, E5M2, BF16][index % 4], count=rng.choice([lanes, 2 * lanes + 7]),
                          chunks=opts.chunks, kind=kind, quota=2, reduce=operator)
                )
                gid += 1

    elif name == "same_cycle_ops":
        ranks = list(range(min(ports, members)))
        plan = [(SUM, E4M3, E4M3, "random"), (MINIMUM, E4M3, FP32, "extremes"), (MAXIMUM, E5M2, BF16, "extremes"),
                (MINIMUM, E5M2, E5M2, "extremes"), (MAXIMUM, E4M3, E4M3, "extremes")]
        for index, (operator, in_fmt, out_fmt, kind) in enumerate(plan):
            groups.append(Group(30 + index, ranks, ranks, in_fmt=in_fmt, out_fmt=out_fmt, count=full,
                                chunks=opts.chunks, out_scale=-3 if operator == SUM else 0, quota=2, kind=kind,
                                reduce=operator))

    elif name == "traffic":
        # General traffic over every port for backpressure, faults, reset and teardown tests
        for index in range(opts.groups):
            size = min(rng.choice([2, 4, 8, 8]), members)
            ranks = sorted(rng.sample(range(members), size))
            groups.append(
                Group(
                    16 + 9 * index,
                    ranks,
                    spread_ports(ranks, ports, rng, "random" if index % 2 else "round"),
                    in_fmt=input_of(index, opts, E5M2 if index % 4 == 3 else E4M3),
                    out_fmt=output_of(index, opts, [E4M3, FP32, BF16, E5M2][index % 4]),
                    out_scale=-3,
                    quota=min(opts.quota, slots),
                    timeout=opts.timeout,
                    base=rng.randrange(CHUNK_SPACE),
                    count=rng.choice([lanes, 3 * lanes + 1, full]) if opts.count == 0 else opts.count,
                    chunks=opts.chunks,
                    faulty=1 if index < opts.faulty_groups else 0,
                    reduce=operator_of(index, opts),
                    kind="random" if operator_of(index, opts) == SUM else "extremes",
                )
            )

    elif name == "perf":
        # 32 groups of eight members, one member per port
        for index in range(opts.groups):
            ranks = sorted(rng.sample(range(members), min(8, members)))
            groups.append(
                Group(
                    index,
                    ranks,
                    [i % ports for i in range(len(ranks))],
                    in_fmt=input_of(index // 3 if opts.operators == "mixed" else index, opts, E4M3),
                    out_scale=-3,
                    quota=min(opts.quota, slots),
                    timeout=opts.timeout,
                    base=rng.randrange(CHUNK_SPACE),
                    count=full,
                    chunks=opts.chunks,
                    entries=2,
                    faulty=1 if index < opts.faulty_groups else 0,
                    reduce=operator_of(index, opts),
                )
            )

    elif name == "reasons":
        # One member per port, a pair with a one-slot quota, and a pair to tear down
        ranks = list(range(min(8, members)))
        groups.append(Group(3, ranks, [i % ports for i in ranks], count=full, chunks=opts.chunks, out_scale=-3,
                            quota=min(2, slots), timeout=opts.timeout))
        groups.append(Group(4, [0, 1], [0, 1 % ports], count=2 * lanes + 5, chunks=opts.chunks, quota=1,
                            timeout=opts.timeout, base=0xFFFF - 1))
        groups.append(Group(6, [2, 5], [1 % ports, 0], count=lanes, chunks=4, out_fmt=BF16, quota=2,
                            timeout=opts.timeout))

    elif name == "held":
        # One group on every port, one that avoids port 0
        ranks = list(range(min(8, members)))
        groups.append(Group(11, ranks, [i % ports for i in ranks], count=lanes * 4, chunks=opts.chunks,
                            out_scale=-3, quota=2))
        others = list(range(min(8, members)))
        groups.append(Group(12, others, [1 + i % (ports - 1) for i in others], count=lanes * 4,
                            chunks=opts.chunks, out_scale=-3, quota=2))
        groups.append(Group(13, [0, 3], [0, ports - 1], count=lanes, chunks=opts.chunks, out_fmt=FP32, quota=2))

    elif name == "copy_peak":
        # Port 0 receives 16-row fp32 results and one-row E4M3 results
        ranks = list(range(min(8, members)))
        quota = max(1, slots // 2)
        groups.append(Group(21, ranks, [i % ports for i in ranks], count=full, chunks=opts.chunks, out_fmt=FP32,
                            quota=quota))
        groups.append(Group(22, ranks, [i % ports for i in ranks], count=lanes, chunks=opts.chunks, out_scale=-3,
                            quota=quota))

    elif name == "work_queue":
        # One member per port, one group that may take every slot
        ranks = list(range(min(8, members)))
        groups.append(Group(24, ranks, [i % ports for i in ranks], count=lanes * 4, chunks=opts.chunks,
                            out_scale=-3, quota=slots))

    elif name == "status":
        # Completion records: plain, saturating, and both again for chunks that abort
        ranks = list(range(min(8, members)))
        plan = [("random", E4M3), ("saturate", E4M3), ("random", BF16), ("saturate", E4M3)]
        for index, (kind, out_fmt) in enumerate(plan):
            groups.append(Group(60 + index, ranks, [i % ports for i in ranks], out_fmt=out_fmt, kind=kind,
                                out_scale=-3 if kind == "random" else 0, count=2 * lanes, chunks=opts.chunks,
                                quota=min(2, slots), timeout=opts.timeout))

    elif name == "wide_group":
        # Every rank of the build in one group, plus a small one
        ranks = list(range(members))
        groups.append(Group(7, ranks, spread_ports(ranks, ports, rng, "random"), count=lanes + 3,
                            chunks=opts.chunks, out_fmt=FP32, quota=min(2, slots)))
        groups.append(Group(8, [members - 1], [ports - 1], count=full, chunks=opts.chunks, quota=1))

    elif name in NEW_SCENARIOS:
        groups = new_scenario(name, opts, rng)

    elif name in EXACT_SCENARIOS:
        groups = exact_scenario(name, opts, rng)

    elif name in COLL_SCENARIOS:
        groups = collective_scenario(name, opts, rng)

    else:
        raise ValueError(f"unknown scenario {name}")
    return groups


NEW_SCENARIOS = ("formats_wide", "formats_mx", "saturate_new", "special_new", "minmax_new", "range", "subnormal",
                 "format_faults", "buffer_wide")


EXACT_SCENARIOS = ("exact_formats", "exact_default", "exact_orders", "exact_ties", "exact_special")


def clamp_scale(scale):
    return max(-64, min(63, scale))


def exact_out_scale(fmt, in_scale, rng):
    """Output scale that brings sums of the larger E5M2 values just below the
    top of an fp8 or fp16 format; any scale for fp32 and bf16."""
    if fmt in (FP32, BF16):
        return rng.randint(-64, 63)
    return clamp_scale(TOP_EXPONENT[fmt] - 18 - in_scale + rng.randint(-3, 2))


def tie_out_scale(fmt, in_scale, low, rng):
    """Output scale that puts the top binades of the grid counts at the top of
    the format, or with low, around its smallest normal value."""
    precision, emin, _ = FORMAT_SHAPE[fmt]
    shift = emin - 24 + rng.randint(0, 4) if low else TOP_EXPONENT[fmt] - 31 + rng.randint(0, 6)
    return clamp_scale(shift - in_scale + GRID_BIAS)


def exact_scenario(name, opts, rng):
    """Scenarios of exact E5M2 sum groups."""
    ports, lanes, members = opts.ports, opts.lanes, opts.members
    full = MAX_ROWS * lanes
    groups = []

    def add(size, **fields):
        size = min(size, members)
        ranks = sorted(rng.sample(range(members), size))
        fields.setdefault("in_fmt", E5M2)
        fields.setdefault("reduce", EXACT)
        fields.setdefault("count", rng.choice([lanes, full // 2 + 3]))
        fields.setdefault("chunks", opts.chunks)
        fields.setdefault("quota", 2)
        groups.append(Group(140 + len(groups), ranks, spread_ports(ranks, ports, rng, "random"), **fields))
        return groups[-1]

    if name == "exact_formats":
        # Every output format and policy, each with random data and with sums
        # around the overflow threshold, at random scales
        for out_fmt in ALL_OUTPUTS:
            for sat in (0, 1):
                for kind in ("wide", "saturate"):
                    in_scale = rng.choice([-64, 63, rng.randint(-64, 63), rng.randint(-8, 8)])
                    out_scale = exact_out_scale(out_fmt, in_scale, rng)
                    if kind == "saturate":
                        out_scale = clamp_scale(TOP_EXPONENT[out_fmt] - 12 - in_scale)
                    add(rng.choice([2, 5, 8]), out_fmt=out_fmt, sat=sat, in_scale=in_scale, out_scale=out_scale,
                        kind=kind)

    elif name == "exact_default":
        for out_fmt in ALL_OUTPUTS:
            for sat in (0, 1):
                in_scale = rng.randint(-8, 8)
                add(8, out_fmt=out_fmt, sat=sat, in_scale=in_scale, out_scale=exact_out_scale(out_fmt, in_scale, rng),
                    kind="wide", count=rng.choice([lanes, 3 * lanes + 1]))
        for out_fmt, in_scale, out_scale, sat in ((FP32, 0, 0, 0), (E5M2, 0, -7, 1), (BF16, 63, 63, 1)):
            add(members, out_fmt=out_fmt, sat=sat, in_scale=in_scale, out_scale=out_scale, kind="largest", count=lanes)

    elif name == "exact_orders":
        # A group and three twins that carry its data in shuffled member order
        # on other ports, each chunk with the same data
        for out_fmt, kind, size in ((FP32, "cancel", 6), (FP16, "wide", 8)):
            in_scale = rng.randint(-8, 8)
            out_scale = 0 if out_fmt == FP32 else exact_out_scale(out_fmt, in_scale, rng)
            source = add(size, out_fmt=out_fmt, in_scale=in_scale, out_scale=out_scale, kind=kind, entries=1,
                         count=2 * lanes + 7)
            for _ in range(3):
                add(size, out_fmt=out_fmt, in_scale=in_scale, out_scale=out_scale, kind=kind, entries=1,
                    count=source.count, twin=source.gid)

    elif name == "exact_ties":
        for out_fmt in ALL_OUTPUTS:
            for sat, low in ((0, False), (1, False), (rng.randint(0, 1), True)):
                if low and out_fmt == FP32:
                    continue
                in_scale = -64 if low and out_fmt == BF16 else rng.choice([-64, 63, rng.randint(-64, 63)])
                add(rng.choice([3, 5, 8]), out_fmt=out_fmt, sat=sat, in_scale=in_scale,
                    out_scale=tie_out_scale(out_fmt, in_scale, low, rng), kind="ties")

    elif name == "exact_special":
        for out_fmt in ALL_OUTPUTS:
            in_scale = rng.choice([-64, 0, 63])
            add(rng.choice([2, 5, 8]), out_fmt=out_fmt, in_scale=in_scale,
                out_scale=exact_out_scale(out_fmt, in_scale, rng), kind="special", count=2 * lanes + 7)
        for out_fmt, size in ((E4M3, 1), (FP32, 2), (BF16, 5)):
            add(size, out_fmt=out_fmt, kind="zeros", count=2 * lanes + 7)

        # The largest magnitude from every member, in range and overflowing
        for out_fmt, in_scale, out_scale, sat in ((FP32, 0, 0, 0), (E5M2, 0, -7, 1), (FP32, 63, 63, 0),
                                                  (FP32, 63, 63, 1)):
            add(members, out_fmt=out_fmt, sat=sat, in_scale=in_scale, out_scale=out_scale, kind="largest", count=lanes)

        # Input scales at both ends, with sums around each threshold where the
        # output scale reaches them, and tiny results elsewhere
        for out_fmt in ALL_OUTPUTS:
            for in_scale in (-64, 63):
                threshold = TOP_EXPONENT[out_fmt] + 1
                out_scale = clamp_scale(threshold - 12 - in_scale)
                reach = in_scale + out_scale + 18 >= threshold
                for sat in (0, 1):
                    add(rng.choice([3, 8]), out_fmt=out_fmt, sat=sat, in_scale=in_scale,
                        out_scale=out_scale if reach else -64, kind="saturate" if reach else "wide")

    return groups


def new_scenario(name, opts, rng):
    """Scenarios of the 16-bit and MX input formats."""
    ports, lanes, slots, members = opts.ports, opts.lanes, opts.slots, opts.members
    full = MAX_ROWS * lanes
    groups = []

    def add(size, **fields):
        size = min(size, members)
        ranks = sorted(rng.sample(range(members), size))
        fields.setdefault("count", rng.choice([lanes, full // 2 + 3]))
        fields.setdefault("chunks", opts.chunks)
        fields.setdefault("quota", 2)
        groups.append(Group(100 + len(groups), ranks, spread_ports(ranks, ports, rng, "random"), **fields))

    if name in ("formats_wide", "formats_mx"):
        # Every output format and policy, with scales from -64 to +63, and fp16
        # results of the fp8 inputs beside the 16-bit ones
        pairs = [(in_fmt, out_fmt) for in_fmt in (WIDE_INPUTS if name == "formats_wide" else MX_INPUTS)
                 for out_fmt in ALL_OUTPUTS]
        if name == "formats_wide":
            pairs += [(E4M3, FP16), (E5M2, FP16)]
        for in_fmt, out_fmt in pairs:
            for sat in (0, 1):
                in_scale = rng.choice([-64, -20, -1, 0, 3, 63])
                out_scale = rng.choice([-64, -9, 0, 2, 30, 63])
                if out_fmt not in (FP32, BF16):
                    out_scale = rng.choice([out_scale, -in_scale, -in_scale - 4])
                add(rng.choice([3, 8]), in_fmt=in_fmt, out_fmt=out_fmt, sat=sat, in_scale=in_scale,
                    out_scale=max(-64, min(63, out_scale)), kind="wide", scales="wide")

    elif name == "saturate_new":
        # Sums just below, at and above each output format's threshold, and
        # the fp16 threshold for the fp8 inputs too
        pairs = [(in_fmt, out_fmt) for in_fmt in NEW_INPUTS for out_fmt in ALL_OUTPUTS]
        for in_fmt, out_fmt in pairs + [(E4M3, FP16), (E5M2, FP16)]:
            for sat in (0, 1):
                big = out_fmt in (FP32, BF16)
                in_scale, out_scale = (63, 63) if big else (0, rng.choice([0, 1, 4]))
                add(rng.choice([3, 8]), in_fmt=in_fmt, out_fmt=out_fmt, sat=sat, in_scale=in_scale,
                    out_scale=out_scale, kind="saturate", scales="flat")

    elif name == "special_new":
        # Signed zeros, NaN and infinities of every new input format
        for in_fmt in NEW_INPUTS:
            for kind in ("zeros", "special"):
                for out_fmt in (E4M3, FP32, FP16):
                    add(rng.choice([1, 2, 5, 8]), in_fmt=in_fmt, out_fmt=out_fmt, out_scale=-2, kind=kind,
                        count=rng.choice([lanes, 2 * lanes + 7]))

    elif name == "minmax_new":
        for operator in (MINIMUM, MAXIMUM):
            for in_fmt in NEW_INPUTS:
                for out_fmt in ALL_OUTPUTS:
                    if out_fmt in (FP32, BF16):
                        in_scale, out_scale = rng.choice([(0, -2), (63, 62), (-20, 3)])
                    else:
                        in_scale, out_scale = 0, rng.choice([-3, 0, 1, 4])
                    add(rng.choice([2, 5, 8]), in_fmt=in_fmt, out_fmt=out_fmt, sat=rng.randint(0, 1),
                        in_scale=in_scale, out_scale=out_scale, kind="extremes", scales="random", reduce=operator)

    elif name == "range":
        # BF16 values past fp32's range at the upcast and in the accumulator
        for index, out_fmt in enumerate(ALL_OUTPUTS):
            for sat in (0, 1):
                add([2, 3, 5, 8][(2 * index + sat) % 4], in_fmt=BF16, out_fmt=out_fmt, sat=sat,
                    in_scale=rng.choice([1, 3]), out_scale=0 if out_fmt in (FP32, BF16) else rng.randint(-64, -1),
                    kind="range")
        for operator in (MINIMUM, MAXIMUM):
            add(5, in_fmt=BF16, out_fmt=rng.choice([FP32, BF16]), in_scale=1, kind="range", reduce=operator)

        # One element per chunk, so that chunks without a range event and
        # chunks whose flag depends on the order come up too
        for size in (3, 5, 8):
            add(size, in_fmt=BF16, out_fmt=FP32, in_scale=1, kind="range", count=1, chunks=8, entries=8, quota=4)

        # MX scales of 0, 127, 254 and 255 among random ones
        for in_fmt in MX_INPUTS:
            for operator, size in ((SUM, 2), (SUM, 4), (SUM, 8), (MINIMUM, 4), (MAXIMUM, 4)):
                add(size, in_fmt=in_fmt, out_fmt=rng.choice(ALL_OUTPUTS), sat=rng.randint(0, 1),
                    in_scale=rng.choice([-2, 0, 2]), kind="wide", scales="edges", reduce=operator)

    elif name == "subnormal":
        # BF16 subnormals brought into fp32's normal range by the input scale
        for in_scale in (7, 10, 30, 63):
            for operator in (SUM, MINIMUM):
                add(rng.choice([2, 5, 8]), in_fmt=BF16, out_fmt=rng.choice([FP32, BF16]), in_scale=in_scale,
                    out_scale=rng.choice([0, 63]), kind="subnormal", reduce=operator)
        add(5, in_fmt=BF16, out_fmt=FP32, in_scale=1, kind="subnormal")

        # FP16 subnormal inputs, and FP16 subnormal results of every input format
        for in_scale in (-64, 0, 20):
            add(rng.choice([2, 5, 8]), in_fmt=FP16, out_fmt=rng.choice([FP32, FP16]), in_scale=in_scale,
                out_scale=min(63, -in_scale), kind="subnormal")
        for in_fmt in NEW_INPUTS:
            for sat in (0, 1):
                add(rng.choice([3, 8]), in_fmt=in_fmt, out_fmt=FP16, sat=sat, in_scale=0,
                    out_scale=rng.choice([-4, 0, 5]), kind="tiny_out", scales="flat")

    elif name == "format_faults":
        # One member per port in each format, with partial last beats
        ranks = list(range(min(8, members)))
        for in_fmt, count in ((BF16, 3 * lanes + 5), (FP16, full), (MX_E4M3, 2 * lanes + 7), (MX_E5M2, full // 2 + 3)):
            groups.append(Group(110 + len(groups), ranks, [i % ports for i in ranks], in_fmt=in_fmt, count=count,
                                chunks=opts.chunks, out_fmt=FP16 if in_fmt in MX_INPUTS else E4M3, out_scale=-3,
                                quota=min(2, slots), timeout=opts.timeout))

    elif name == "buffer_wide":
        # Every member of two 16-bit groups on port 0, and one group elsewhere
        ranks = list(range(min(8, members)))
        quota = max(1, slots // 2)
        for index, in_fmt in enumerate((BF16, FP16)):
            groups.append(Group(120 + index, ranks, [0] * len(ranks), in_fmt=in_fmt, out_fmt=[FP16, BF16][index],
                                count=full, chunks=opts.chunks, out_scale=-3, quota=quota, timeout=opts.timeout))
        others = ranks[:max(1, len(ranks) // 2)]
        groups.append(Group(122, others, [(1 + i) % ports for i in range(len(others))], in_fmt=BF16, out_fmt=FP32,
                            count=full, chunks=opts.chunks, quota=quota, timeout=opts.timeout))

    return groups


COLL_SCENARIOS = ("scatter_formats", "gather_formats", "scatter_operators", "coll_default", "gather_round_trip",
                  "coll_owner", "coll_wrap", "coll_wide")

# Largest finite element of each input format
INPUT_TOP = {E4M3: 448.0, E5M2: 57344.0, MX_E4M3: 448.0, MX_E5M2: 57344.0, FP16: 65504.0,
             BF16: math.ldexp(2.0 - 2.0**-7, 127)}
OVERFLOW_AT = {E4M3: 464.0, E5M2: 61440.0, FP16: 65520.0}


def reach_scales(in_fmt, out_fmt, rng):
    """Input and output scales at which one element of the input format can
    overflow the output format, so that a lone all-gather element and a
    reduce-scatter sum both meet the saturation policy."""
    if out_fmt in (FP32, BF16):
        return 63, 63
    in_scale = rng.choice([0, 0, -5, 7])
    need = math.ceil(math.log2(OVERFLOW_AT[out_fmt] / INPUT_TOP[in_fmt]))
    return in_scale, clamp_scale(need - in_scale + rng.randint(0, 2))


def collective_scenario(name, opts, rng):
    """Scenarios of reduce-scatter and all-gather groups."""
    ports, lanes, slots, members = opts.ports, opts.lanes, opts.slots, opts.members
    full = MAX_ROWS * lanes
    groups = []

    def add(coll, size, port_list=None, **fields):
        size = min(size, members)
        ranks = list(range(size))
        fields.setdefault("count", rng.choice([lanes, full // 2 + 3, 2 * lanes + 7]))
        fields.setdefault("chunks", opts.chunks)
        fields.setdefault("quota", min(2, slots))
        fields.setdefault("timeout", opts.timeout)
        if port_list is None:
            port_list = spread_ports(ranks, ports, rng, "random")
        gid = fields.pop("gid", 160 + len(groups))
        groups.append(Group(gid, ranks, port_list, coll=coll, **fields))
        return groups[-1]

    if name in ("scatter_formats", "gather_formats"):
        # Every input and output format and policy, at scales where single
        # elements and sums can overflow the output format
        coll = SCATTER if name == "scatter_formats" else GATHER
        for in_fmt in ALL_INPUTS:
            for out_fmt in ALL_OUTPUTS:
                for sat in (0, 1):
                    in_scale, out_scale = reach_scales(in_fmt, out_fmt, rng)
                    add(coll, rng.choice([1, 2, 3, 5, 8]), in_fmt=in_fmt, out_fmt=out_fmt, sat=sat,
                        in_scale=in_scale, out_scale=out_scale, kind="blend",
                        scales=rng.choice(["wide", "flat", "edges"]))

    elif name == "scatter_operators":
        # Minimum and maximum of every input format, and exact E5M2 sums
        for index, in_fmt in enumerate(ALL_INPUTS):
            for operator in (MINIMUM, MAXIMUM):
                out_fmt = ALL_OUTPUTS[(index + operator) % len(ALL_OUTPUTS)]
                if out_fmt in (FP32, BF16):
                    in_scale, out_scale = rng.choice([(0, -2), (63, 62), (-20, 3)])
                else:
                    in_scale, out_scale = 0, rng.choice([-3, 0, 1, 4])
                add(SCATTER, rng.choice([2, 5, 8]), in_fmt=in_fmt, out_fmt=out_fmt, sat=rng.randint(0, 1),
                    in_scale=in_scale, out_scale=out_scale, kind="extremes", scales="random", reduce=operator)
        for out_fmt in ALL_OUTPUTS:
            for sat, kind in ((0, "wide"), (1, "ties")):
                in_scale = rng.choice([-64, 63, rng.randint(-8, 8)])
                out_scale = (tie_out_scale(out_fmt, in_scale, False, rng) if kind == "ties" else
                             exact_out_scale(out_fmt, in_scale, rng))
                add(SCATTER, rng.choice([3, 5, 8]), in_fmt=E5M2, out_fmt=out_fmt, sat=sat, in_scale=in_scale,
                    out_scale=out_scale, kind=kind, reduce=EXACT)
        add(SCATTER, min(8, members), in_fmt=E5M2, out_fmt=E5M2, sat=1, in_scale=0, out_scale=-7, kind="largest",
            count=lanes, reduce=EXACT)

    elif name == "coll_default":
        # Each input format once per collective at the default build
        for coll in (SCATTER, GATHER):
            for index, in_fmt in enumerate(ALL_INPUTS):
                out_fmt = ALL_OUTPUTS[(index + coll) % len(ALL_OUTPUTS)]
                in_scale, out_scale = reach_scales(in_fmt, out_fmt, rng)
                add(coll, rng.choice([3, 8]), in_fmt=in_fmt, out_fmt=out_fmt, sat=(index + coll) % 2,
                    in_scale=in_scale, out_scale=out_scale, kind="blend", scales="flat",
                    count=rng.choice([lanes, 3 * lanes + 1, full]))

    elif name == "gather_round_trip":
        # Same input and output format with the output scale undoing the
        # input scale; BF16 at scales that put both fp32 range edges inside
        # the format
        plan = [(E4M3, [0, -63, 63]), (E5M2, [0, -63, 63]), (FP16, [0, -40, 40]),
                (BF16, [0, 1, 4, 7, -1, -7, 63, -63])]
        for fmt, scales in plan:
            for index, in_scale in enumerate(scales + [rng.randint(-63, 63)]):
                add(GATHER, rng.choice([1, 2, 3, 4]), in_fmt=fmt, out_fmt=fmt, sat=index % 2, in_scale=in_scale,
                    out_scale=-in_scale, kind="round_trip", count=min(256 if fmt in FP8_TYPES else 512, full),
                    entries=2)

    elif name == "coll_owner":
        # Reduce-scatter with one member per port, so that an owner sits on
        # each port; all-gather with two members on each port it uses; and
        # groups of one, two and three members of both
        size = min(8, members)
        add(SCATTER, size, [rank % ports for rank in range(size)], gid=1, count=2 * lanes + 5, quota=4)
        add(GATHER, size, [rank % max(1, ports // 2) for rank in range(size)], gid=2, count=lanes + 9, quota=4)
        for coll in (SCATTER, GATHER):
            for size in (1, 2, 3):
                add(coll, size, gid=10 * coll + size, in_fmt=rng.choice([E4M3, E5M2, BF16]), out_fmt=FP32,
                    kind="random", count=lanes)

    elif name == "coll_wrap":
        # Chunks across the wrap from 65,535 to 0, where the owner pattern
        # restarts when N does not divide 65,536
        for coll in (SCATTER, GATHER):
            for size in (3, 8):
                add(coll, size, base=CHUNK_SPACE - rng.randint(2, 6), out_fmt=rng.choice([E4M3, FP32]),
                    out_scale=-3, count=lanes + 3, quota=4)

    elif name == "coll_wide":
        # Every rank of the build, with room for every chunk of both groups
        for coll in (SCATTER, GATHER):
            add(coll, members, out_fmt=FP32 if coll == SCATTER else E4M3, out_scale=0 if coll == SCATTER else -3,
                count=lanes, quota=slots // 2)

    return groups


# ----------------------------------------------------------------------------
# All-gather
# ----------------------------------------------------------------------------

def round_trip_row(group, rng):
    """Element codes of one round-trip row: every fp8 code, or the edges of a
    16-bit format at the group's input scale among random codes."""
    if group.in_fmt in FP8_TYPES:
        codes = [code % 256 for code in range(group.count)]
        rng.shuffle(codes)
        return np.array(codes, dtype=np.uint8)
    maker = WideMaker(rng, group.in_fmt)
    sign = maker.sign
    edges = [0, maker.inf, maker.nan, maker.nan_other, maker.inf | 0x2A, 0x7FFF, 1, maker.largest,
             1 << maker.fraction_bits, (1 << maker.fraction_bits) - 1]
    if group.in_fmt == BF16:
        # Codes at and beside 2^-126 and 2^128 after the input scale
        for exponent in (-126 - group.in_scale, 128 - group.in_scale):
            if -133 <= exponent <= 127:
                code = maker.nearest(math.ldexp(1.0, exponent))
                edges += [code - 1, code, code + 1]
    edges += [code | sign for code in edges]
    codes = [code for code in edges if 0 <= code < 0x10000]
    while len(codes) < group.count:
        codes.append(rng.getrandbits(16))
    codes = codes[:group.count]
    rng.shuffle(codes)
    return np.array(codes, dtype=np.uint16)


def check_round_trip(group, codes, result, range_flag, flag):
    """The returned elements of section 5.9's round-trip table, from the
    format's own NaN rule and an ml_dtypes cast of the clamped value."""
    fmt = group.in_fmt
    out_bytes = FORMAT_BYTES[fmt]
    with np.errstate(invalid="ignore"):
        values = np.ldexp(element_values(fmt, codes), group.in_scale)
    sign_bit = 1 << (8 * out_bytes - 1)
    ranged = False
    for index, code in enumerate(int(code) for code in codes):
        got = int.from_bytes(result[index * out_bytes:(index + 1) * out_bytes], "little")
        value = float(values[index])
        magnitude = abs(value)
        sign = code & sign_bit
        if math.isnan(value):
            wanted = NAN_CODE[fmt]
        elif fmt != BF16 or magnitude == 0.0 or math.isinf(value) or MIN_NORMAL <= magnitude <= LARGEST_FP32:
            wanted = code
        elif magnitude < MIN_NORMAL:
            wanted = sign
            ranged = True
        else:
            clamped = np.array([math.ldexp(LARGEST_FP32, -group.in_scale)]).astype(ml_dtypes.bfloat16)
            wanted = int(clamped.view(np.uint16)[0]) | sign
            ranged = True
        if got != wanted:
            raise ValueError(f"group {group.gid}: round trip of {code:#x} gives {got:#x}, the table {wanted:#x}")
    if range_flag != int(ranged) or flag != 0:
        raise ValueError(f"group {group.gid}: round trip flags saturated {flag} range {range_flag}, "
                         f"expected 0 and {int(ranged)}")


def build_gather(group, rng, lanes, pool_lines, low_lines, high_lines, scale_lines, config, flags):
    """Payloads and expected results of an all-gather group. The owner of a
    chunk depends on its number, so every member's row of an entry is
    expected on its own, at key entry x N + member."""
    members = len(group.ranks)
    pool_base = len(pool_lines)
    expect_base = len(low_lines)
    scale_base = len(scale_lines) if group.in_fmt in MX_INPUTS else None
    element_type = "<u2" if FORMAT_BYTES[group.in_fmt] == 2 else "u1"
    out_beats = beats_of(group.count, FORMAT_BYTES[group.out_fmt], lanes)
    for entry in range(group.entries):
        rows = []
        for _ in range(members):
            if group.kind == "round_trip":
                rows.append((round_trip_row(group, rng), None))
            else:
                table, scales = contribution_table(group, rng, 1)
                rows.append((table[0], None if scales is None else scales[0]))
        for codes, scales in rows:
            pool_lines += hex_lines(codes.astype(element_type).tobytes(), lanes)
            if scales is not None:
                scale_lines.append(f"{int.from_bytes(bytes(scales.astype(np.uint8)), 'little'):0{2 * len(scales)}x}")

        for member, (codes, scales) in enumerate(rows):
            bits, upcast_event = upcast_table(group, codes[None, :], None if scales is None else scales[None, :])
            low, high, flag, range_flag, marks = expect_new(group, bits, upcast_event)
            if low != high or flag == SAT_EITHER or range_flag == RANGE_EITHER:
                raise ValueError(f"group {group.gid}: a lone contribution has an open expectation")
            if group.kind == "round_trip":
                check_round_trip(group, codes, low, range_flag, flag)
            key = entry * members + member
            flags.append(f"flag {group.gid} {key} {flag}")
            flags.append(f"mark {group.gid} {key} {marks}")
            flags.append(f"range {group.gid} {key} {range_flag}")
            lines = hex_lines(low, lanes)
            if len(lines) != out_beats:
                raise ValueError(f"group {group.gid}: {len(lines)} result beats, expected {out_beats}")
            low_lines += lines
            high_lines += lines
    group_lines(group, pool_base, expect_base, config, scale_base)


# ----------------------------------------------------------------------------
# Output files
# ----------------------------------------------------------------------------


def beats_of(elements, element_bytes, lanes):
    return -(-elements * element_bytes // lanes)


def hex_lines(data, lanes):
    """Little-endian beats of a byte string as hex words."""
    lines = []
    for start in range(0, len(data), lanes):
        word = bytes(data[start:start + lanes]).ljust(lanes, b"\0")
        lines.append(f"{int.from_bytes(word, 'little'):0{2 * lanes}x}")
    return lines


def group_lines(group, pool_base, expect_base, config, scale_base=None):
    config.append(
        f"group {group.gid} {group.in_fmt} {group.out_fmt} {group.sat} {group.in_scale} {group.out_scale} "
        f"{group.quota} {group.timeout} {group.base} {group.count} {group.chunks} {pool_base} "
        f"{group.entries} {expect_base} {group.faulty} {group.reduce}"
    )
    for rank in group.ranks:
        config.append(f"rank {group.gid} {rank} {group.port_of[rank]}")
    if group.coll != ALLREDUCE:
        config.append(f"coll {group.gid} {group.coll}")
    if scale_base is not None:
        config.append(f"scales {group.gid} {scale_base}")


def contribution_table(group, rng, members=None):
    """Element codes of every member for one entry, and the MX scales."""
    members = members or len(group.ranks)
    context = group.context()
    if group.in_fmt in FP8_TYPES:
        maker = DataMaker(rng, group.in_fmt)
        columns = [maker.column(group.kind, members, context) for _ in range(group.count)]
        return np.array(columns, dtype=np.uint8).T, None
    if group.in_fmt in WIDE_INPUTS:
        maker = WideMaker(rng, group.in_fmt)
        columns = [maker.column(group.kind, members, context) for _ in range(group.count)]
        return np.array(columns, dtype=np.uint16).T, None

    # An MX element's block scale divides the targets of its column
    maker = DataMaker(rng, MX_ELEMENT[group.in_fmt])
    scale_maker = ScaleMaker(rng)
    blocks = -(-group.count // MX_BLOCK)
    if group.scales == "flat":
        shared = [scale_maker.flat(context["limit"]) for _ in range(blocks)]
    else:
        shared = [rng.choice(ScaleMaker.EDGES) for _ in range(blocks)]
    scales = np.array([scale_maker.row(group.scales, blocks, shared) for _ in range(members)], dtype=np.int64)
    columns = []
    for element in range(group.count):
        block = element // MX_BLOCK
        factor = 2.0 ** (int(scales[0][block]) - 127) if scales[0][block] != SCALE_NAN else 1.0
        local = dict(context, limit=context["limit"] / factor, tiny=context["tiny"] / factor)
        columns.append(maker.column(group.kind, members, local))
    return np.array(columns, dtype=np.uint8).T, scales


def upcast_table(group, table, scales):
    """fp32 codes of every member's elements, and whether any was clamped or flushed."""
    bits = np.empty(table.shape, dtype=np.uint32)
    event = False
    for member, codes in enumerate(table):
        if scales is None:
            row, events = upcast(group.in_fmt, codes, np.full(len(codes), group.in_scale))
        else:
            exponents, nan_scale = mx_exponents(scales[member], len(codes), group.in_scale)
            row, events = upcast(group.in_fmt, codes, exponents, nan_scale)
        bits[member] = row
        event |= bool(events.any())
    return bits, event


def endpoint(value):
    """float64 of a key or of an fp32 code."""
    return value_of(value) if isinstance(value, tuple) else fp32_value(value)


def expect_new(group, bits, upcast_event):
    """Expected low and high result bytes, saturated flag, range flag and marks
    of one entry of a 16-bit or MX group."""
    members = bits.shape[0]
    out_bytes = FORMAT_BYTES[group.out_fmt]
    low = bytearray()
    high = bytearray()
    saturate_sure = saturate_open = False
    range_sure = upcast_event
    range_open = False
    marks = 0
    for element in range(bits.shape[1]):
        column = [int(code) for code in bits[:, element]]
        if any(is_nan(code) for code in column):
            marks |= MARK_NAN
        if group.reduce == SUM:
            (first, last), outcome = sum_column(column, members)
            range_sure |= outcome == 1
            range_open |= outcome == RANGE_EITHER
        else:
            first = last = fold(group.reduce, column)
            marks |= zero_marks(group.reduce, column)
            marks |= zero_marks(group.reduce, column[::-1]) << 4
        results = []
        for value in (first, last):
            x = math.ldexp(endpoint(value), group.out_scale)
            results.append((x,) + downcast(x, group.out_fmt, group.sat))
        (x_low, code_low, over_low), (x_high, code_high, over_high) = results
        saturate_sure |= over_low and over_high and (x_low < 0) == (x_high < 0)
        saturate_open |= over_low or over_high
        low += code_low.to_bytes(out_bytes, "little")
        high += code_high.to_bytes(out_bytes, "little")
    flag = 1 if saturate_sure else (SAT_EITHER if saturate_open else 0)
    range_flag = 1 if range_sure else (RANGE_EITHER if range_open else 0)
    return low, high, flag, range_flag, marks


def build_new(group, rng, lanes, pool_lines, low_lines, high_lines, scale_lines, config, flags):
    """Payloads, scales and expected results of a 16-bit or MX group."""
    pool_base = len(pool_lines)
    expect_base = len(low_lines)
    scale_base = len(scale_lines) if group.in_fmt in MX_INPUTS else None
    element_type = "<u2" if group.in_fmt in WIDE_INPUTS else "u1"
    out_beats = beats_of(group.count, FORMAT_BYTES[group.out_fmt], lanes)
    for entry in range(group.entries):
        table, scales = contribution_table(group, rng)
        for row in table:
            pool_lines += hex_lines(row.astype(element_type).tobytes(), lanes)
        if scales is not None:
            for row in scales:
                scale_lines.append(f"{int.from_bytes(bytes(row.astype(np.uint8)), 'little'):0{2 * len(row)}x}")
        bits, upcast_event = upcast_table(group, table, scales)
        low, high, flag, range_flag, marks = expect_new(group, bits, upcast_event)
        flags.append(f"flag {group.gid} {entry} {flag}")
        flags.append(f"mark {group.gid} {entry} {marks}")
        flags.append(f"range {group.gid} {entry} {range_flag}")
        lines_low = hex_lines(low, lanes)
        if len(lines_low) != out_beats:
            raise ValueError(f"group {group.gid}: {len(lines_low)} result beats, expected {out_beats}")
        low_lines += lines_low
        high_lines += hex_lines(high, lanes)
    group_lines(group, pool_base, expect_base, config, scale_base)


def build_exact(group, rng, lanes, pool_lines, low_lines, high_lines, config, flags, tables):
    """Payloads and expected results of an exact group. A twin group takes the
    tables of its source group with the members in another order."""
    members = len(group.ranks)
    pool_base = len(pool_lines)
    expect_base = len(low_lines)
    maker = ExactMaker(rng, group)
    out_bytes = FORMAT_BYTES[group.out_fmt]
    order = list(range(members))
    if group.twin is not None:
        rng.shuffle(order)
    made = []
    for entry in range(group.entries):
        if group.twin is not None:
            table = tables[group.twin][0][entry][order]
        else:
            columns = [maker.column(group.kind, members, group.context()) for _ in range(group.count)]
            table = np.array(columns, dtype=np.uint8).T
        made.append(table)
        for row in table:
            pool_lines += hex_lines(row.tobytes(), lanes)

        result = bytearray()
        overflow = False
        marks = 0
        for element in range(group.count):
            column = table[:, element]
            state, total = column_state(column)
            if (E5M2_STATES[column] == STATE_NAN).any():
                marks |= MARK_NAN
            code, over = exact_result(state, total, group.in_scale, group.out_scale, group.out_fmt, group.sat)
            overflow |= over
            result += code.to_bytes(out_bytes, "little")
        flags.append(f"flag {group.gid} {entry} {int(overflow)}")
        flags.append(f"mark {group.gid} {entry} {marks}")
        flags.append(f"range {group.gid} {entry} 0")
        lines = hex_lines(result, lanes)
        low_lines += lines
        high_lines += lines
    tables[group.gid] = (made, order)
    group_lines(group, pool_base, expect_base, config)


def order_report(groups, tables):
    """Elements of each twin family whose fp32 sum, as an ordinary group would
    form it, differs between the members' orders in rank and reverse rank."""
    for source in groups:
        twins = [group for group in groups if group.twin == source.gid]
        if not twins:
            continue
        orders = []
        for group in [source] + twins:
            rows = [tables[source.gid][1][index] for index in tables[group.gid][1]]
            orders += [rows, rows[::-1]]
        table = tables[source.gid][0][0]
        exponents = np.full(table.shape[1], source.in_scale)
        bits = np.array([upcast(E5M2, row, exponents)[0] for row in table])
        differ = 0
        for element in range(table.shape[1]):
            column = [int(code) for code in bits[:, element]]
            if any(code & 0x7F800000 == 0x7F800000 for code in column):
                continue
            keys = [key_of(code) for code in column]
            if len({fold_keys([keys[index] for index in rows])[0] for rows in orders}) > 1:
                differ += 1
        print(f"group {source.gid} and {len(twins)} twins: {len(orders)} member orders, "
              f"{differ} of {table.shape[1]} elements would differ between them in fp32")


def apply_options(groups, opts):
    """Exact groups and scales asked for on the command line."""
    exact = len(groups) if opts.exact else opts.exact_groups
    for group in groups[:exact]:
        group.in_fmt = E5M2
        group.reduce = EXACT
        group.quota = min(max(group.quota, 2), opts.slots)
        if group.kind == "extremes":
            group.kind = "random"
    for group in groups:
        if opts.in_scale is not None:
            group.in_scale = opts.in_scale
        if opts.out_scale is not None:
            group.out_scale = opts.out_scale

    # All-gather groups must be plain sums, so an index that would make one of
    # another operator makes a reduce-scatter group instead
    if opts.collectives != "allreduce":
        for index, group in enumerate(groups):
            if opts.collectives == "mixed":
                coll = (ALLREDUCE, SCATTER, GATHER)[(index + index // 3) % 3]
            else:
                coll = COLLECTIVES[opts.collectives]
            if coll == GATHER and group.reduce != SUM:
                coll = SCATTER
            group.set_collective(coll)


def build(opts):
    rng = random.Random(opts.seed)
    groups = scenario(opts.scenario, opts, rng)
    apply_options(groups, opts)
    lanes = opts.lanes
    pool_lines = []
    low_lines = []
    high_lines = []
    scale_lines = []
    config = [f"params {opts.ports} {lanes} {opts.slots} {opts.members}"]
    flags = []
    tables = {}

    for group in groups:
        if group.count < 1 or group.count > MAX_ROWS * lanes:
            raise ValueError("count out of range")
        if not (-64 <= group.in_scale <= 63 and -64 <= group.out_scale <= 63):
            raise ValueError(f"group {group.gid}: a scale is outside -64 to +63")
        if group.coll == GATHER:
            build_gather(group, rng, lanes, pool_lines, low_lines, high_lines, scale_lines, config, flags)
            continue
        if group.in_fmt in NEW_INPUTS:
            build_new(group, rng, lanes, pool_lines, low_lines, high_lines, scale_lines, config, flags)
            continue
        if group.reduce == EXACT:
            build_exact(group, rng, lanes, pool_lines, low_lines, high_lines, config, flags, tables)
            continue
        maker = DataMaker(rng, group.in_fmt)
        members = len(group.ranks)
        row_beats = beats_of(group.count, 1, lanes)
        out_bytes = FORMAT_BYTES[group.out_fmt]
        out_beats = beats_of(group.count, out_bytes, lanes)
        pool_base = len(pool_lines)
        expect_base = len(low_lines)

        for entry in range(group.entries):
            columns = [maker.column(group.kind, members, {"limit": group.limit_target()}) for _ in range(group.count)]
            table = np.array(columns, dtype=np.uint8).T
            for row in table:
                pool_lines += hex_lines(row.tobytes(), lanes)

            low = bytearray()
            high = bytearray()
            overflow_low = overflow_high = False
            marks = 0
            for element in range(group.count):
                values = [DECODE[group.in_fmt][code] * 2.0**group.in_scale for code in table[:, element]]
                if any(math.isnan(v) for v in values):
                    marks |= MARK_NAN
                if group.reduce == SUM:
                    total, magnitude = exact_sum(values)
                else:
                    codes = [fp32_bits(v) for v in values]
                    total = fp32_value(fold(group.reduce, codes))
                    magnitude = 0.0
                    marks |= zero_marks(group.reduce, codes)
                    marks |= zero_marks(group.reduce, codes[::-1]) << 4
                if group.in_fmt == E5M2 and group.reduce == SUM and math.isfinite(total):
                    bound = (members - 1) * 2.0**-24 * magnitude
                else:
                    bound = 0.0
                scale = 2.0**group.out_scale
                if bound == 0.0:
                    code, over = downcast(total * scale, group.out_fmt, group.sat)
                    code_low, code_high, over_low, over_high = code, code, over, over
                else:
                    code_low, over_low = downcast((total - bound) * scale, group.out_fmt, group.sat)
                    code_high, over_high = downcast((total + bound) * scale, group.out_fmt, group.sat)
                overflow_low |= over_low
                overflow_high |= over_high
                low += code_low.to_bytes(out_bytes, "little")
                high += code_high.to_bytes(out_bytes, "little")

            # A bound that straddles a threshold leaves the flag open
            overflow_sure = overflow_low and overflow_high
            if group.in_fmt == E4M3 or group.reduce != SUM:
                flag = int(overflow_low)
            else:
                flag = 1 if overflow_sure else (SAT_EITHER if overflow_low or overflow_high else 0)
            flags.append(f"flag {group.gid} {entry} {flag}")
            flags.append(f"mark {group.gid} {entry} {marks}")
            flags.append(f"range {group.gid} {entry} 0")
            lines_low = hex_lines(low, lanes)
            lines_high = hex_lines(high, lanes)
            assert len(lines_low) == out_beats
            low_lines += lines_low
            high_lines += lines_high

        group_lines(group, pool_base, expect_base, config)

    loaded = {group.gid for group in groups}
    spare = [gid for gid in range(256) if gid not in loaded]
    config.append(f"free {rng.choice(spare)}")
    config += flags
    config.append("end")

    os.makedirs(opts.out, exist_ok=True)
    for name, lines in (("pool.hex", pool_lines), ("expect_low.hex", low_lines), ("expect_high.hex", high_lines),
                        ("scales.hex", scale_lines)):
        with open(os.path.join(opts.out, name), "w") as handle:
            handle.write("\n".join(lines) + ("\n" if lines else ""))
    with open(os.path.join(opts.out, "scenario.txt"), "w") as handle:
        handle.write("\n".join(config) + "\n")
    order_report(groups, tables)
    print(f"{opts.scenario}: {len(groups)} groups, {len(pool_lines)} pool beats, {len(low_lines)} result beats")


def main():
    parser = argparse.ArgumentParser(description="Write a scenario, member payloads and expected results.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--scenario", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ports", type=int, default=8)
    parser.add_argument("--lanes", type=int, default=128)
    parser.add_argument("--slots", type=int, default=64)
    parser.add_argument("--members", type=int, default=64)
    parser.add_argument("--groups", type=int, default=8)
    parser.add_argument("--chunks", type=int, default=8)
    parser.add_argument("--quota", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=100000)
    parser.add_argument("--count", type=int, default=0)
    parser.add_argument("--faulty-groups", type=int, default=0)
    parser.add_argument("--operators", choices=["sum", "minimum", "maximum", "mixed"], default="sum")
    parser.add_argument("--formats", choices=["fp8"] + sorted(FORMAT_CHOICES), default="fp8",
                        help="input formats of the traffic and perf groups")
    parser.add_argument("--exact", action="store_true", help="make every group an exact E5M2 sum group")
    parser.add_argument("--exact-groups", type=int, default=0, help="make the first N groups exact E5M2 sum groups")
    parser.add_argument("--in-scale", type=int, help="input scale of every group")
    parser.add_argument("--out-scale", type=int, help="output scale of every group")
    parser.add_argument("--collectives", choices=["allreduce", "scatter", "gather", "mixed"], default="allreduce",
                        help="collective of the scenario's groups (mixed: every third group of each)")
    opts = parser.parse_args()
    try:
        build(opts)
    except ValueError as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# tree_gen.py
# Member payloads, partials and results of a reduction tree
# ============================================================================

import argparse
import math
import os
import sys
from fractions import Fraction

import ml_dtypes
import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "gen"))
from kay_gen import DECODE, E4M3, E5M2, NAN_CODE, FP32, downcast, finite_codes  # noqa: E402

# ----------------------------------------------------------------------------
# Topologies
# ----------------------------------------------------------------------------
# Each engine lists its member ranks and its children as (rank, engine).
# Engine 0 is the root, except in "single", where engine 0 is a leaf under
# the parent model and the sibling values stand for the parent's other
# children.

TOPOLOGIES = {
    "pair": {
        0: {"members": [2, 3], "children": [(0, 1), (1, 2)]},
        1: {"members": [0, 1], "children": []},
        2: {"members": [0, 1], "children": []},
    },
    "chain": {
        0: {"members": [1], "children": [(0, 1)]},
        1: {"members": [1], "children": [(0, 2)]},
        2: {"members": [0, 1], "children": []},
    },
    "flat": {
        0: {"members": [0, 1, 2, 3], "children": []},
    },
    "single": {
        "parent": {"members": [], "children": [(0, 0)], "sibling": True},
        0: {"members": [0, 1], "children": []},
    },
}

# With second links at PORTS 4, a port with a second port carries exactly one
# child engine and its second port carries nothing else, so the pair's root
# and the chain's intermediate give up their own members to free the ports.
# Ports of every engine, by role:
#   leaf          members on 0 (and 1), second parent port 2, parent port 3
#   intermediate  child on 0, its second port 1, second parent port 2,
#                 parent port 3
#   pair root     children on 0 and 1, their second ports 2 and 3
#   chain root    child on 0, member on 1, the child's second port 2
SECOND_LINK_MEMBERS = {"pair": {0: []}, "chain": {1: []}, "single": {}}

# ----------------------------------------------------------------------------
# Formats
# ----------------------------------------------------------------------------

BF16 = 3
FP16 = 4
MX_E4M3 = 5
MX_E5M2 = 6

FORMATS = {"e4m3": E4M3, "e5m2": E5M2, "fp32": FP32, "bf16": BF16, "fp16": FP16, "mx_e4m3": MX_E4M3,
           "mx_e5m2": MX_E5M2}
IN_FORMATS = ["e4m3", "e5m2", "bf16", "fp16", "mx_e4m3", "mx_e5m2"]
OUT_FORMATS = ["e4m3", "e5m2", "fp32", "bf16", "fp16"]
CODE_DIGITS = {E4M3: 2, E5M2: 2, FP32: 8, BF16: 4, FP16: 4, MX_E4M3: 2, MX_E5M2: 2}
MX_ELEMENT = {MX_E4M3: E4M3, MX_E5M2: E5M2}
MX_BLOCK = 32
OPERATORS = {"sum": 0, "min": 1, "max": 2}

SIGN = 0x80000000
DEFAULT_NAN = NAN_CODE[FP32]
FP32_LARGEST = 0x7F7FFFFF
FP32_INFINITY = 0x7F800000
FP16_NAN = 0x7E00
FP16_LARGEST = 65504.0
FP16_OVERFLOW = 65520.0

RANGE_FLAG = 0x20
SATURATED_FLAG = 0x01

# fp32 limits of the range rule and of the accumulator
SMALLEST_NORMAL = Fraction(1, 2**126)
UPCAST_CLAMP = Fraction(2**128)
LARGEST = Fraction(2**24 - 1) * 2**104
ROUNDS_PAST_LARGEST = Fraction(2**25 - 1) * 2**103
UNIT_ROUNDOFF = Fraction(1, 2**24)


def small_codes():
    """E4M3 codes of magnitude at most 16, so sums of a few members stay exact and far from 448."""
    values = np.arange(256, dtype=np.uint8).view(ml_dtypes.float8_e4m3fn).astype(np.float64)
    return [code for code in range(256) if np.isfinite(values[code]) and abs(values[code]) <= 16.0]


def e4m3_code(value):
    code = int(np.array([value]).astype(ml_dtypes.float8_e4m3fn).view(np.uint8)[0])
    back = float(np.array([code], dtype=np.uint8).view(ml_dtypes.float8_e4m3fn).astype(np.float64)[0])
    if back != value:
        raise ValueError(f"{value} is not an E4M3 value")
    return code


# ----------------------------------------------------------------------------
# Upcast
# ----------------------------------------------------------------------------


def element_value(code, fmt):
    """Element value as a float64, which holds every element of these formats exactly."""
    if fmt == BF16:
        return float(np.array([code << 16], dtype=np.uint32).view(np.float32)[0])
    if fmt == FP16:
        return float(np.array([code], dtype=np.uint16).view(np.float16)[0])
    return float(DECODE[MX_ELEMENT.get(fmt, fmt)][code])


def word_of(value):
    """fp32 word of an exact Fraction that fp32 holds."""
    word = int(np.array([float(value)], dtype=np.float32).view(np.uint32)[0])
    if word_value(word) != value:
        raise ValueError(f"{value} is not an fp32 value")
    return word


def word_value(word):
    """Exact value of a finite fp32 word."""
    return Fraction(float(np.array([word], dtype=np.uint32).view(np.float32)[0]))


def upcast(code, fmt, in_scale, scale_byte):
    """fp32 word of one element after its scales and the range rule, and whether the rule changed it."""
    value = element_value(code, fmt)
    if math.isnan(value) or (fmt in MX_ELEMENT and scale_byte == 255):
        return DEFAULT_NAN, False
    sign = SIGN if math.copysign(1.0, value) < 0 else 0
    if math.isinf(value):
        return sign | FP32_INFINITY, False
    if value == 0.0:
        return sign, False
    exponent = in_scale + (scale_byte - 127 if fmt in MX_ELEMENT else 0)
    magnitude = abs(Fraction(value)) * Fraction(2) ** exponent
    if magnitude < SMALLEST_NORMAL:
        return sign, True
    if magnitude >= UPCAST_CLAMP:
        return sign | FP32_LARGEST, True
    return sign | word_of(magnitude), False


# ----------------------------------------------------------------------------
# Minimum and maximum
# ----------------------------------------------------------------------------
# Operands are fp32 words. NumPy's minimum and maximum treat -0 and +0 as
# equal and keep the NaN's own bits, so the order is taken on the words.


def is_nan(word):
    return (word & 0x7F800000) == 0x7F800000 and (word & 0x007FFFFF) != 0


def is_finite(word):
    return (word & 0x7F800000) != 0x7F800000


def read_operand(word):
    # a subnormal reads as zero of its sign
    if (word & 0x7F800000) == 0 and (word & 0x007FFFFF) != 0:
        return word & SIGN
    return word


def order_key(word):
    # -0 sorts just below +0
    magnitude = word & 0x7FFFFFFF
    return -magnitude - 1 if word & SIGN else magnitude


def pick(operator, first, second):
    first, second = read_operand(first), read_operand(second)
    if is_nan(first) or is_nan(second):
        return DEFAULT_NAN
    smaller = first if order_key(first) < order_key(second) else second
    larger = second if smaller == first else first
    return smaller if operator == OPERATORS["min"] else larger


def fold_words(operator, words):
    """Minimum or maximum of one element's operands; a lone operand stays unchanged."""
    total = words[0]
    for word in words[1:]:
        total = pick(operator, total, word)
    return total


def check_order(operator):
    """Self-check of the table of minimum and maximum on fixed words."""
    plus_zero, minus_zero = 0x00000000, 0x80000000
    plus_inf, minus_inf = 0x7F800000, 0xFF800000
    one, minus_two, subnormal = 0x3F800000, 0xC0000000, 0x80000001
    low = operator == OPERATORS["min"]
    cases = [
        (plus_zero, minus_zero, minus_zero if low else plus_zero),
        (minus_zero, plus_zero, minus_zero if low else plus_zero),
        (0x7FA00000, one, DEFAULT_NAN),
        (one, 0xFFC00001, DEFAULT_NAN),
        (minus_inf, one, minus_inf if low else one),
        (plus_inf, minus_two, minus_two if low else plus_inf),
        (subnormal, plus_zero, minus_zero if low else plus_zero),
        (one, minus_two, minus_two if low else one),
    ]
    for first, second, expected in cases:
        if pick(operator, first, second) != expected:
            raise ValueError(f"operator {operator}: {first:08x} and {second:08x} do not give {expected:08x}")


# ----------------------------------------------------------------------------
# Sums
# ----------------------------------------------------------------------------
# A sum is exact when every operand is a multiple of the smallest operand
# quantum q and the magnitudes add up to less than 2^24 q, because every
# partial sum is then an fp32 number. Otherwise the result lies within the
# recursive-summation bound around the exact sum, taken as gamma(n - 1) =
# (n - 1) u / (1 - (n - 1) u), which also holds for the additions of a tree.


def quantum(value):
    """Largest power of two that divides a non-zero Fraction."""
    numerator, denominator = abs(value.numerator), value.denominator
    return Fraction(numerator & -numerator, denominator)


def round_word(value, upward):
    """fp32 word next to a Fraction, toward plus or minus infinity, within the largest finite value."""
    if value >= LARGEST:
        return FP32_LARGEST
    if value <= -LARGEST:
        return SIGN | FP32_LARGEST
    candidate = np.float32(float(value))
    direction = np.float32(np.inf if upward else -np.inf)
    while (Fraction(float(candidate)) < value) if upward else (Fraction(float(candidate)) > value):
        candidate = np.nextafter(candidate, direction)
    return int(np.array([candidate]).view(np.uint32)[0])


def sum_words(words):
    """Lowest and highest fp32 word of an element's sum in any order, and whether the
    accumulator may clamp or flush it."""
    if any(is_nan(word) for word in words):
        return DEFAULT_NAN, DEFAULT_NAN, False
    infinities = {word & SIGN for word in words if not is_finite(word)}
    finite = [word_value(word) for word in words if is_finite(word)]
    nonzero = [value for value in finite if value != 0]
    step = min((quantum(value) for value in nonzero), default=Fraction(1))
    magnitude = sum(abs(value) for value in nonzero)
    exact = sum(nonzero, Fraction(0))
    exact_order = magnitude < 2**24 * step and magnitude <= LARGEST
    if exact_order:
        past_range = step < SMALLEST_NORMAL
    else:
        terms = len(words) - 1
        gamma = terms * UNIT_ROUNDOFF / (1 - terms * UNIT_ROUNDOFF)
        past_range = step < SMALLEST_NORMAL or magnitude * (1 + gamma) >= ROUNDS_PAST_LARGEST
    if len(infinities) == 2:
        return DEFAULT_NAN, DEFAULT_NAN, past_range
    if infinities:
        word = infinities.pop() | FP32_INFINITY
        return word, word, past_range

    # a zero sum is -0 only when every operand is -0
    if not nonzero:
        word = SIGN if all(word == SIGN for word in words) else 0
        return word, word, past_range
    if exact_order:
        word = 0 if exact == 0 else word_of(exact)
        return word, word, past_range
    error = magnitude * gamma
    return round_word(exact - error, False), round_word(exact + error, True), past_range


# ----------------------------------------------------------------------------
# Downcast
# ----------------------------------------------------------------------------


def fp16_downcast(x):
    """fp16 code and overflow of x under the default policy, from a NumPy cast after clamping."""
    if math.isnan(x):
        return FP16_NAN, False
    overflow = math.isfinite(x) and abs(x) >= FP16_OVERFLOW
    if overflow:
        x = math.copysign(FP16_LARGEST, x)
    return int(np.array([x], dtype=np.float16).view(np.uint16)[0]), overflow


def output_code(word, fmt, out_scale):
    """Output code of an fp32 word and whether the element overflowed."""
    x = math.ldexp(float(np.array([word], dtype=np.uint32).view(np.float32)[0]), out_scale)
    if fmt == FP16:
        return fp16_downcast(x)
    return downcast(x, fmt, False)


# ----------------------------------------------------------------------------
# Exact accumulation
# ----------------------------------------------------------------------------
# An exact engine holds each element as a state and a count of its grid unit
# u = 2^(in_scale - 16). A partial goes up as the engine's sum rounded to
# nearest even in fp32, and the top engine rounds its sum once into the
# output format. Rounding is done here on fractions, from the definitions of
# the formats.

FINITE = 0
PLUS_INFINITY = 1
MINUS_INFINITY = 2
NOT_A_NUMBER = 3
COUNT_LIMIT = 2**61 - 1
GRID_BIAS = 16

# significant bits, lowest normal exponent, bias, width and largest finite value
SHAPES = {
    E4M3:  (4,    -6,   7,  8, Fraction(448)),
    E5M2:  (3,   -14,  15,  8, Fraction(57344)),
    BF16:  (8,  -126, 127, 16, Fraction(2**8 - 1) * 2**120),
    FP16:  (11,  -14,  15, 16, Fraction(65504)),
    FP32:  (24, -126, 127, 32, Fraction(2**24 - 1) * 2**104),
}


def exponent_of(magnitude):
    """floor(log2) of a positive Fraction."""
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    return exponent - 1 if Fraction(2) ** exponent > magnitude else exponent


def round_to(value, digits, lowest, odd=False):
    """value rounded to digits significant bits, with no exponent below lowest, to nearest even
    or to odd."""
    if value == 0:
        return value
    step = Fraction(2) ** (max(exponent_of(abs(value)), lowest) - digits + 1)
    whole, rest = divmod(abs(value), step)
    if odd:
        whole |= 1 if rest else 0
    elif 2 * rest > step or (2 * rest == step and whole & 1):
        whole += 1
    return whole * step if value > 0 else -whole * step


def code_of(magnitude, fmt, negative):
    """Code of a magnitude that the format holds."""
    digits, lowest, bias, width, _ = SHAPES[fmt]
    sign = 1 << (width - 1) if negative else 0
    if magnitude == 0:
        return sign
    exponent = max(exponent_of(magnitude), lowest - 1)
    significand = magnitude / Fraction(2) ** (max(exponent, lowest) - digits + 1)
    if significand.denominator != 1:
        raise ValueError(f"{magnitude} is not a value of format {fmt}")
    field = exponent + bias if exponent >= lowest else 0
    return sign | field << (digits - 1) | (int(significand) & ((1 << (digits - 1)) - 1))


def infinity_code(fmt, negative):
    digits, _, _, width, _ = SHAPES[fmt]
    sign = 1 << (width - 1) if negative else 0
    if fmt == E4M3:
        return sign | 0x7F
    return sign | ((1 << (width - digits)) - 1) << (digits - 1)


def rounded_code(x, fmt):
    """Code of x rounded once to nearest even under the default policy, and whether it overflowed."""
    digits, lowest, _, _, largest = SHAPES[fmt]
    rounded = round_to(x, digits, lowest)
    if abs(rounded) > largest:
        return code_of(largest, fmt, x < 0), True
    return code_of(abs(rounded), fmt, x < 0), False


def e5m2_code(value):
    value = Fraction(value)
    if abs(value) > SHAPES[E5M2][4] or round_to(value, 3, -14) != value:
        raise ValueError(f"{value} is not an E5M2 value")
    return code_of(abs(value), E5M2, value < 0)


def grid_unit(in_scale):
    return Fraction(2) ** (in_scale - GRID_BIAS)


def grid_operand(word, unit):
    """State, count and range flag of an fp32 operand placed on a grid."""
    if is_nan(word):
        return NOT_A_NUMBER, 0, False
    if not is_finite(word):
        return (MINUS_INFINITY if word & SIGN else PLUS_INFINITY), 0, False
    if (word & 0x7F800000) == 0:
        return FINITE, 0, False
    ratio = word_value(word) / unit
    count = round(ratio)
    if abs(count) > COUNT_LIMIT:
        return FINITE, COUNT_LIMIT if count > 0 else -COUNT_LIMIT, True
    return FINITE, count, count != ratio


def exact_total(operands):
    """State and count of a sum of (state, count) operands, and whether the sum was clamped.
    A clamp that the order of additions could decide is refused."""
    states = {state for state, _ in operands}
    positive = sum(count for _, count in operands if count > 0)
    negative = sum(count for _, count in operands if count < 0)
    if max(positive, -negative) > COUNT_LIMIT and (positive and negative or states != {FINITE}):
        raise ValueError("the arrival order decides a clamp of the exact sum")
    if NOT_A_NUMBER in states or {PLUS_INFINITY, MINUS_INFINITY} <= states:
        return NOT_A_NUMBER, 0, False
    for state in (PLUS_INFINITY, MINUS_INFINITY):
        if state in states:
            return state, 0, False
    total = positive + negative
    if abs(total) > COUNT_LIMIT:
        return FINITE, COUNT_LIMIT if total > 0 else -COUNT_LIMIT, True
    return FINITE, total, False


def exact_word(state, count, unit, odd=False):
    """fp32 word of an exact sum, rounded to nearest even or to odd."""
    if state == NOT_A_NUMBER:
        return DEFAULT_NAN
    if state != FINITE:
        return (SIGN if state == MINUS_INFINITY else 0) | FP32_INFINITY
    if count == 0:
        return 0
    return word_of(round_to(count * unit, 24, -126, odd))


def exact_output(state, count, unit, fmt, out_scale):
    """Output code of the top engine's exact sum and whether it overflowed. FP32 output takes
    the conversion's rounding and then the downcast's, as the engine does."""
    if state == NOT_A_NUMBER:
        return NAN_CODE[fmt], False
    if state != FINITE:
        return infinity_code(fmt, state == MINUS_INFINITY), False
    if count == 0:
        return 0, False
    value = count * unit
    if fmt == FP32:
        value = round_to(value, 24, -126)
    return rounded_code(value * Fraction(2) ** out_scale, fmt)


def check_rounding(rng):
    """Self-check of the rounding above against the casts behind downcast() and NumPy's
    float32 cast, on float64 values (which each cast rounds once), on ties, and on fixed cases."""
    for fmt, (digits, lowest, _, _, largest) in SHAPES.items():
        top = exponent_of(largest) + 2
        values = []
        for _ in range(3000):
            exponent = int(rng.integers(lowest - digits - 2, top))
            values.append(math.ldexp(float(rng.integers(2**52, 2**53)), exponent - 52) * rng.choice([-1, 1]))
        for _ in range(1000):
            exponent = int(rng.integers(lowest - digits + 1, top - 1))
            step = Fraction(2) ** (exponent - digits + 1)
            tie = (int(rng.integers(2**(digits - 1), 2**digits)) + Fraction(1, 2)) * step
            values += [float(tie), float(tie + Fraction(2) ** (exponent - digits - 20)), float(-tie)]
        for x in values:
            own = rounded_code(Fraction(x), fmt)
            if own != downcast(x, fmt, False):
                raise ValueError(f"format {fmt}: {x!r} rounds to {own}, the cast gives {downcast(x, fmt, False)}")
            if fmt == FP32 and not own[1] and own[0] != int(np.array([x], dtype=np.float32).view(np.uint32)[0]):
                raise ValueError(f"{x!r} rounds to {own[0]:08x} in fp32, NumPy gives another word")
            odd = round_to(Fraction(x), 24, -126, True)
            if fmt != FP32 and abs(odd) < LARGEST and own != downcast(float(odd), fmt, False):
                raise ValueError(f"format {fmt}: {x!r} rounded to odd first gives another code")
    cases = [
        (Fraction(256) + Fraction(1, 2**16), FP32, (0x43800000, False)),
        (Fraction(512) - Fraction(1, 2**16), FP32, (0x44000000, False)),
        (Fraction(57344 * 64), FP32, (word_of(Fraction(57344 * 64)), False)),
        (Fraction(61440), E5M2, (0x7B, True)),
        (Fraction(61440) - Fraction(1, 2**16), E5M2, (0x7B, False)),
        (Fraction(-464), E4M3, (0xFE, False)),
        (Fraction(465), E4M3, (0x7E, True)),
        (Fraction(1152) + Fraction(1, 2**16), E5M2, (0x65, False)),
        (Fraction(65520), FP16, (0x7BFF, True)),
        (Fraction(1, 2**25), FP16, (0x0000, False)),
        (-Fraction(3, 2**26), FP16, (0x8001, False)),
    ]
    for x, fmt, expected in cases:
        if rounded_code(x, fmt) != expected:
            raise ValueError(f"format {fmt}: {x} gives {rounded_code(x, fmt)}, expected {expected}")
    operands = [(FINITE, 5, False), (PLUS_INFINITY, 0, False), (MINUS_INFINITY, 0, False)]
    if exact_total([(state, count) for state, count, _ in operands]) != (NOT_A_NUMBER, 0, False):
        raise ValueError("+infinity and -infinity do not give NaN")
    if exact_word(FINITE, 0, grid_unit(0)) != 0 or exact_total([(FINITE, 65536), (FINITE, -65536)])[1] != 0:
        raise ValueError("1 and -1 do not give +0")


# ----------------------------------------------------------------------------
# Payloads
# ----------------------------------------------------------------------------


def member_payload(rng, scenario, engine, rank, chunk, count, codes):
    if scenario == "saturate":
        # even chunks: leaf partials 500 and -400; odd chunks: 300 and 300
        values = {
            (1, 0, 0): 448.0, (1, 1, 0): 52.0, (2, 0, 0): -384.0, (2, 1, 0): -16.0,
            (1, 0, 1): 288.0, (1, 1, 1): 12.0, (2, 0, 1): 288.0, (2, 1, 1): 12.0,
        }
        return [e4m3_code(values.get((engine, rank, chunk % 2), 0.0))] * count
    return [codes[index] for index in rng.integers(0, len(codes), count)]


def random_codes(rng, fmt, count):
    """Finite codes of moderate magnitude in the other formats. bf16 exponents from -24 to
    12 and fp16 subnormals make sums that round."""
    if fmt == BF16:
        exponents = rng.integers(-24, 13, count) + 127
        codes = (rng.integers(0, 2, count) << 15) | (exponents << 7) | rng.integers(0, 128, count)
        codes[rng.random(count) < 1 / 16] &= 0x8000
        return [int(code) for code in codes]
    if fmt == FP16:
        fields = rng.integers(1, 28, count)
        fields[rng.random(count) < 1 / 8] = 0
        codes = (rng.integers(0, 2, count) << 15) | (fields << 10) | rng.integers(0, 1024, count)
        return [int(code) for code in codes]
    element = MX_ELEMENT.get(fmt, fmt)
    pool = [code for code in finite_codes(element) if abs(DECODE[element][code]) <= 16.0]
    return [int(pool[index]) for index in rng.integers(0, len(pool), count)]


def random_scales(rng, count):
    """Block scales around 2^0, never the NaN scale."""
    return [int(scale) for scale in rng.integers(120, 135, (count + MX_BLOCK - 1) // MX_BLOCK)]


def extreme_chunk(rng, operator, keys, lanes):
    """E5M2 codes of every contributor for one chunk: a row of special cases,
    a row of one sign that keeps the held value away from zero, a random row."""
    plus_zero, minus_zero, plus_inf, minus_inf = 0x00, 0x80, 0x7C, 0xFC
    nan_codes = [0x7D, 0x7E, 0x7F, 0xFD, 0xFE, 0xFF]
    finite = [code for code in finite_codes(E5M2) if code not in (plus_zero, minus_zero)]
    positive = [code for code in finite if code < 0x80]
    negative = [code for code in finite if code >= 0x80]
    width = len(keys)

    def column(special):
        codes = [int(code) for code in rng.choice(finite, width)]
        for index, code in special.items():
            codes[index % width] = code
        return codes

    columns = [[plus_zero] * width, [minus_zero] * width, [plus_inf] * width, [minus_inf] * width]
    for index in range(width):
        # one zero of the other sign, first and last in the tree in turn
        columns.append([plus_zero if other == index else minus_zero for other in range(width)])
        columns.append([minus_zero if other == index else plus_zero for other in range(width)])
        columns.append(column({index: int(rng.choice(nan_codes))}))
        columns.append(column({index: plus_inf}))
        columns.append(column({index: minus_inf}))
        columns.append(column({index: plus_inf, index + 1: minus_inf}))
        columns.append(column({index: int(rng.choice(nan_codes)), index + 1: plus_inf}))
        # a zero against values of one sign
        same = positive if operator == OPERATORS["min"] else negative
        zero = plus_zero if operator == OPERATORS["min"] else minus_zero
        columns.append([zero if other == index else int(rng.choice(same)) for other in range(width)])
    while len(columns) % lanes:
        columns.append(column({}))

    # minimum of positive rows and maximum of negative rows
    same = positive if operator == OPERATORS["min"] else negative
    columns += [[int(code) for code in rng.choice(same, width)] for _ in range(lanes)]
    columns += [column({}) for _ in range(lanes)]
    return {key: [columns[element][index] for element in range(len(columns))] for index, key in enumerate(keys)}


# ----------------------------------------------------------------------------
# Exact payloads
# ----------------------------------------------------------------------------
# The designed columns of a chunk sit at the deepest leaf, the engine above it
# and the top, each value on the next free member of its engine; a column that
# does not fit the topology is left out. With b = 256 and h half a unit in the
# last place of the output format at b, they tie at the top, lie one grid unit
# from a tie past fp32's precision, tie the fp32 partials at each level, and
# carry the special values. Every other column is random.

LEVELS = {"chain": (2, 1, 0), "pair": (1, 0, 0), "single": (0, 0, "parent"), "flat": (0, 0, 0)}
NAN_E5M2 = 0x7E
PLUS_INFINITY_E5M2 = 0x7C
MINUS_INFINITY_E5M2 = 0xFC
MINUS_ZERO_E5M2 = 0x80
LARGEST_E5M2 = 57344
MODERATE = 16
CLAMP_SHIFT = 30
TIE_COUNTS = (Fraction(1, 2), Fraction(3, 2), Fraction(5, 2), Fraction(-1, 2), Fraction(-3, 2), Fraction(1, 4),
              Fraction(3, 4))

# magnitudes of x halfway between the largest finite value and the next
OVERFLOW_TIES = {E4M3: Fraction(464), E5M2: Fraction(61440), FP16: Fraction(65520)}


def e5m2_pool(limit, on_grid=Fraction(1, 2**16)):
    """Finite E5M2 codes of magnitude at most limit whose values are multiples of on_grid."""
    return [code for code in finite_codes(E5M2)
            if abs(DECODE[E5M2][code]) <= limit and (Fraction(DECODE[E5M2][code]) / on_grid).denominator == 1]


def e5m2_terms(target, terms):
    """target as a sum of at most terms E5M2 values, each the one nearest to what remains,
    or None."""
    values = [Fraction(DECODE[E5M2][code]) for code in finite_codes(E5M2)]
    parts = []
    while target and len(parts) < terms:
        parts.append(min(values, key=lambda value: abs(target - value)))
        target -= parts[-1]
    return parts if target == 0 else None


def place(keys_at, levels, codes):
    """One designed column, from codes by level, or None when a level has too few members."""
    column = {}
    for engine, level in zip(levels, ("leaf", "middle", "top")):
        for code in codes.get(level, []):
            free = [key for key in keys_at[engine] if key not in column]
            if not free:
                return None
            column[free[0]] = code
    return column


def draw(rng, pool):
    return int(pool[int(rng.integers(0, len(pool)))])


def arrange(rng, keys, designed, count, chunk, pool_of):
    """Codes by member of a chunk: the designed columns, zero where they name no code, and
    random columns from each member's pool, rotated by chunk."""
    if len(designed) > count:
        raise ValueError(f"{len(designed)} designed columns do not fit a chunk of {count}")
    columns = designed + [{key: draw(rng, pool_of(key)) for key in keys} for _ in range(count - len(designed))]
    shift = (7 * chunk) % count
    columns = columns[shift:] + columns[:shift]
    return {key: [column.get(key, 0) for column in columns] for key in keys}


def exact_chunk(rng, topology, keys_at, keys, count, fmt, out_scale, chunk):
    levels = LEVELS[topology]
    base, grid = Fraction(256), Fraction(1, 2**16)
    half = base / 2 ** SHAPES[fmt][0]
    designs = [
        {"leaf": [base], "top": [half]},
        {"leaf": [base, 2 * half], "top": [half]},
        {"leaf": [grid], "middle": [half], "top": [base]},
        {"leaf": [-grid], "middle": [3 * half], "top": [base]},
    ]
    designs += [{level: [-value for value in values] for level, values in design.items()} for design in designs]
    designs += [
        {"leaf": [base, grid], "middle": [grid], "top": [grid]},
        {"leaf": [2 * base, -grid], "middle": [-grid], "top": [-grid]},
        {"leaf": [base, grid], "top": [half]},
        {"leaf": [2 * base, -grid], "top": [-half]},
        {"leaf": [LARGEST_E5M2, -LARGEST_E5M2]},
        {"leaf": [LARGEST_E5M2], "top": [-LARGEST_E5M2]},
    ]

    # one grid unit below the overflow tie, which rounding to nearest even in
    # fp32 would carry over it, with the unit added at the top
    parts = e5m2_terms(OVERFLOW_TIES[fmt] * Fraction(2) ** -out_scale, 3) if fmt in OVERFLOW_TIES else None
    if parts:
        for sign in (1, -1):
            designs.append({"leaf": [sign * part for part in parts[:2]],
                            "middle": [sign * part for part in parts[2:]], "top": [-sign * grid]})
    designed = [place(keys_at, levels, {level: [e5m2_code(value) for value in values]
                                        for level, values in design.items()}) for design in designs]

    # special values among random ones
    pool = e5m2_pool(MODERATE)
    specials = [
        {"leaf": [NAN_E5M2]}, {"top": [NAN_E5M2]}, {"leaf": [PLUS_INFINITY_E5M2], "top": [MINUS_INFINITY_E5M2]},
        {"leaf": [PLUS_INFINITY_E5M2]}, {"middle": [MINUS_INFINITY_E5M2]},
        {"leaf": [MINUS_INFINITY_E5M2], "top": [MINUS_INFINITY_E5M2]},
        {"leaf": [NAN_E5M2], "top": [PLUS_INFINITY_E5M2]},
    ]
    for special in specials:
        column = place(keys_at, levels, special)
        if column is not None:
            designed.append({key: column.get(key, draw(rng, pool)) for key in keys})

    # every member alike, the largest magnitudes in odd chunks only
    alike = [MINUS_ZERO_E5M2, e5m2_code(grid), e5m2_code(-grid)]
    if chunk % 2:
        alike += [e5m2_code(LARGEST_E5M2), e5m2_code(-LARGEST_E5M2)]
    designed += [{key: code for key in keys} for code in alike]

    # random sums past fp32's precision, small enough for E4M3 at out_scale -1
    wide = e5m2_pool(32 if fmt == E4M3 else 4096)
    return arrange(rng, keys, [column for column in designed if column is not None], count, chunk,
                   lambda key: wide)


def grid_chunk(rng, keys_at, keys, scales, parents, count, chunk):
    """Exact chunk of a tree whose engines have other input scales than their parents. Chunks
    cycle through clean, off the grid (ties of the parent's grid), clean and clamped (the largest
    values below an engine whose partials reach past 2^61 units of its parent)."""
    kind = ("clean", "off_grid", "clean", "clamp")[chunk % 4]
    pools, designed = {}, []
    for engine, members in keys_at.items():
        shift = scales[engine] - scales[parents[engine]] if engine in parents else 0
        if shift < 0 and kind != "off_grid":
            pools[engine] = e5m2_pool(MODERATE, Fraction(2) ** (-shift - GRID_BIAS))
        elif shift >= CLAMP_SHIFT:
            # mostly zero, so that the other engines' values still show
            small = e5m2_pool(Fraction(2) ** (CLAMP_SHIFT + 11 - shift))
            pools[engine] = [0] * (3 * len(small)) + small
        else:
            pools[engine] = e5m2_pool(MODERATE)
        if shift < 0 and kind == "off_grid":
            for ratio in TIE_COUNTS:
                value = ratio * Fraction(2) ** (-shift - GRID_BIAS)
                if round_to(value, 3, -14) == value:
                    designed.append({members[0]: e5m2_code(value)})
        if shift >= CLAMP_SHIFT and kind == "clamp":
            designed += [{key: e5m2_code(sign * LARGEST_E5M2) for key in members} for sign in (1, -1)]
    return arrange(rng, keys, designed, count, chunk,
                   lambda key: pools["parent" if key[0] == "sibling" else key[0]])


# ----------------------------------------------------------------------------
# Range events
# ----------------------------------------------------------------------------
# An event puts a clamped value at element 1 and its negative at element 2 of
# one member's contribution, and zero there in every other contribution, so
# the sum of those elements stays exact. An MX event uses block 0, whose other
# elements are zero.

EVENT_ELEMENTS = (1, 2)
EVENT_CODES = {
    ("clamp", MX_E4M3): (0x7E, 254), ("flush", MX_E4M3): (0x38, 0),
    ("clamp", MX_E5M2): (0x7B, 254), ("flush", MX_E5M2): (0x3C, 0),
    ("clamp", BF16): (0x7F7F, 127), ("flush", BF16): (0x0001, 127),
}


def place_event(kind, fmt, in_scale, data, scales, event_key, chunk):
    if (kind, fmt) not in EVENT_CODES:
        raise ValueError(f"no {kind} event in format {fmt}")
    code, scale = EVENT_CODES[(kind, fmt)]
    sign = 0x80 if fmt in MX_ELEMENT else 0x8000
    for key, chunks in data.items():
        for element in EVENT_ELEMENTS:
            chunks[chunk][element] = 0
        if key == event_key and fmt in MX_ELEMENT:
            chunks[chunk][:MX_BLOCK] = [0] * min(MX_BLOCK, len(chunks[chunk]))
            scales[key][chunk][0] = scale
    data[event_key][chunk][EVENT_ELEMENTS[0]] = code
    data[event_key][chunk][EVENT_ELEMENTS[1]] = code | sign
    for element in EVENT_ELEMENTS:
        if not upcast(data[event_key][chunk][element], fmt, in_scale, scale)[1]:
            raise ValueError(f"the {kind} event of chunk {chunk} does not meet the range rule at in_scale {in_scale}")


# ----------------------------------------------------------------------------
# Expected values
# ----------------------------------------------------------------------------


class Tree:
    def __init__(self, topology, data, scales, formats, in_scales, operators):
        self.topology = topology
        self.data = data
        self.scales = scales
        self.formats = formats
        self.in_scales = in_scales
        self.operators = operators

    def own_keys(self, engine):
        node = self.topology[engine]
        keys = [(engine, rank) for rank in node["members"]]
        if node.get("sibling"):
            keys.append(("sibling", 0))
        return keys

    def operands(self, engine, chunk):
        """Upcast words of every contribution at and below an engine, by element, and the
        range flag of the upcasts."""
        columns = None
        flagged = False
        for key in self.own_keys(engine):
            fmt = self.formats[engine]
            codes = self.data[key][chunk]
            blocks = self.scales[key][chunk] if fmt in MX_ELEMENT else None
            words = []
            for index, code in enumerate(codes):
                scale_byte = blocks[index // MX_BLOCK] if blocks else 127
                word, clipped = upcast(code, fmt, self.in_scales[engine], scale_byte)
                words.append(word)
                flagged |= clipped
            columns = [[word] for word in words] if columns is None else [
                held + [word] for held, word in zip(columns, words)]
        for _, child in self.topology[engine]["children"]:
            if self.operators[child] == self.operators[engine]:
                below, child_flag = self.operands(child, chunk)
            else:
                # a partial of another operator is one operand of its own
                low, high, child_flag = self.reduce(child, chunk)
                if low != high:
                    raise ValueError(f"engine {child}: a partial of another operator must be exact")
                below = [[word] for word in low]
            flagged |= child_flag
            columns = below if columns is None else [held + more for held, more in zip(columns, below)]
        return columns, flagged

    def reduce(self, engine, chunk):
        """Lowest and highest fp32 words of an engine's partial, or of the root's result, and
        the range flag (2 when the order decides it)."""
        columns, flagged = self.operands(engine, chunk)
        if self.operators[engine] != OPERATORS["sum"]:
            words = [fold_words(self.operators[engine], column) for column in columns]
            return words, words, int(flagged)
        low, high, open_range = [], [], False
        for column in columns:
            first, last, past_range = sum_words(column)
            low.append(first)
            high.append(last)
            open_range |= past_range
        return low, high, 1 if flagged else (2 if open_range else 0)

    def exact_sum(self, engine, chunk):
        """State and count of every element of an exact engine's sum on its own grid, and the
        range flag of the chunk at and below the engine."""
        unit = grid_unit(self.in_scales[engine])
        columns = None
        flagged = False
        for key in self.own_keys(engine):
            words = [upcast(code, E5M2, self.in_scales[engine], 127)[0] for code in self.data[key][chunk]]
            columns = [[word] for word in words] if columns is None else [
                held + [word] for held, word in zip(columns, words)]
        for _, child in self.topology[engine]["children"]:
            words, child_flag = self.exact_partial(child, chunk)
            flagged |= child_flag
            columns = [[word] for word in words] if columns is None else [
                held + [word] for held, word in zip(columns, words)]
        sums = []
        for column in columns:
            operands = [grid_operand(word, unit) for word in column]
            state, count, clamped = exact_total([(state, count) for state, count, _ in operands])
            flagged |= clamped or any(rounded for _, _, rounded in operands)
            sums.append((state, count))
        return sums, flagged

    def exact_partial(self, engine, chunk):
        """fp32 words of an exact engine's partial, rounded to nearest even, and its range flag."""
        sums, flagged = self.exact_sum(engine, chunk)
        unit = grid_unit(self.in_scales[engine])
        return [exact_word(state, count, unit) for state, count in sums], flagged


def steps_result(chunk, count):
    """fp32 result of the parent model that ignores the sums: 1.0 to 1.75 in steps of 1/8, one step
    further on in each chunk."""
    return [0x3F800000 + ((index + chunk) % 7) * 0x00100000 for index in range(count)]


def write_exact(folder, tree, top, jobs, chunks):
    """Partials of every engine below the top, and the top's result words, output codes and
    flags, each chunk in the output format and scale of its job. The top's fp32 result is
    rounded to odd unless the output is FP32, so the downcast of it, by this engine or any
    other, must give the exact sum's own rounding."""
    per_job = chunks // len(jobs)
    for engine in tree.topology:
        if engine == top:
            continue
        words, flags = [], []
        for chunk in range(chunks):
            partial, flagged = tree.exact_partial(engine, chunk)
            words += partial
            flags.append(RANGE_FLAG if flagged else 0)
        for name in (f"partial_{engine}.hex", f"partial_{engine}_high.hex"):
            write_words(os.path.join(folder, name), words, 8)
        write_words(os.path.join(folder, f"partial_flags_{engine}.hex"), flags, 2)

    unit = grid_unit(tree.in_scales[top])
    results, outputs, flags = [], [], []
    for chunk in range(chunks):
        fmt, out_scale = jobs[chunk // per_job]
        sums, flagged = tree.exact_sum(top, chunk)
        saturated = False
        for state, count in sums:
            word = exact_word(state, count, unit, fmt != FP32)
            code, overflow = exact_output(state, count, unit, fmt, out_scale)
            if (code, overflow) != output_code(word, fmt, out_scale):
                raise ValueError(f"chunk {chunk}: the downcast of {word:08x} is not the exact rounding {code:x}")
            results.append(word)
            outputs.append(code)
            saturated |= overflow
        flags.append((SATURATED_FLAG if saturated else 0) | (RANGE_FLAG if flagged else 0))
    for name in ("result.hex", "result_high.hex"):
        write_words(os.path.join(folder, name), results, 8)
    for name in ("output.hex", "output_high.hex"):
        write_words(os.path.join(folder, name), outputs, 8)
    write_words(os.path.join(folder, "flags.hex"), flags, 2)
    write_words(os.path.join(folder, "flags_mask.hex"), [RANGE_FLAG | SATURATED_FLAG] * chunks, 2)


def write_lines(path, lines):
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def write_words(path, words, digits):
    write_lines(path, [f"{word:0{digits}x}" for word in words])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--topology", choices=sorted(TOPOLOGIES), default="pair")
    parser.add_argument("--scenario", choices=["random", "saturate", "extremes", "grid"], default="random")
    parser.add_argument("--chunks", type=int, default=4)
    parser.add_argument("--count", type=int, default=64)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--reduce", choices=sorted(OPERATORS), default="sum")
    parser.add_argument("--engine-reduce", action="append", default=[], metavar="ENGINE=OPERATOR",
                        help="operator of one engine that differs from the tree's")
    parser.add_argument("--in-format", choices=IN_FORMATS, default="e4m3")
    parser.add_argument("--engine-format", action="append", default=[], metavar="ENGINE=FORMAT",
                        help="input format of one engine that differs from the tree's")
    parser.add_argument("--out-format", choices=OUT_FORMATS, default="e4m3")
    parser.add_argument("--in-scale", type=int, default=0)
    parser.add_argument("--out-scale", type=int, default=0)
    parser.add_argument("--range-events", default="", metavar="ENGINE:CHUNK:KIND,...",
                        help="chunks whose first member at an engine (or the sibling) meets the range rule, "
                        "by clamp or flush")
    parser.add_argument("--lanes", type=int, default=32)
    parser.add_argument("--exact", action="store_true", help="every engine an exact E5M2 sum group")
    parser.add_argument("--engine-in-scale", action="append", default=[], metavar="ENGINE=SCALE",
                        help="input scale of one engine that differs from the tree's")
    parser.add_argument("--engine-out-format", action="append", default=[], metavar="ENGINE=FORMAT",
                        help="output format loaded into one engine that differs from the tree's")
    parser.add_argument("--jobs", default="", metavar="FORMAT[:SCALE],...",
                        help="output format and scale of each job, which take equal shares of the chunks")
    parser.add_argument("--second-links", action="store_true",
                        help="a second link on every edge of the tree, at PORTS 4")
    parser.add_argument("--parent-result", choices=["sum", "steps"], default="sum",
                        help="result of the parent model in the single topology: the tree's sum, or fixed steps")
    opts = parser.parse_args()

    rng = np.random.default_rng(opts.seed)
    codes = small_codes()
    topology = TOPOLOGIES[opts.topology]
    if opts.second_links:
        if opts.topology not in SECOND_LINK_MEMBERS:
            parser.error(f"no second links in the {opts.topology} topology")
        topology = {engine: dict(node, members=SECOND_LINK_MEMBERS[opts.topology].get(engine, node["members"]))
                    for engine, node in topology.items()}
    out_format = FORMATS[opts.out_format]
    top = "parent" if "parent" in topology else 0

    def per_engine(default, words, option, codes, names):
        """Setting of every engine, with the exceptions given as ENGINE=NAME."""
        values = {engine: codes[default] for engine in topology}
        for word in words:
            engine, _, name = word.partition("=")
            if int(engine) not in topology or name not in names:
                parser.error(f"{option} {word}: no such engine or name")
            values[int(engine)] = codes[name]
        return values

    operators = per_engine(opts.reduce, opts.engine_reduce, "--engine-reduce", OPERATORS, OPERATORS)
    formats = per_engine(opts.in_format, opts.engine_format, "--engine-format", FORMATS, IN_FORMATS)
    out_formats = per_engine(opts.out_format, opts.engine_out_format, "--engine-out-format", FORMATS, OUT_FORMATS)
    if not -64 <= opts.in_scale <= 63 or not -64 <= opts.out_scale <= 63:
        parser.error("scales range from -64 to +63")
    scale_names = {str(scale): scale for scale in range(-64, 64)}
    in_scales = per_engine(str(opts.in_scale), opts.engine_in_scale, "--engine-in-scale", scale_names, scale_names)
    jobs = []
    for word in filter(None, opts.jobs.split(",")):
        name, _, scale = word.partition(":")
        if name not in OUT_FORMATS or (scale or "0") not in scale_names:
            parser.error(f"--jobs {word}: no such format or scale")
        jobs.append((FORMATS[name], int(scale or 0)))
    jobs = jobs or [(out_format, opts.out_scale)]
    if opts.chunks % len(jobs):
        parser.error("the jobs must take equal shares of the chunks")
    if opts.parent_result == "steps" and (opts.topology != "single" or opts.exact):
        parser.error("the parent's fixed steps need the single topology without exact groups")
    if opts.exact and (opts.scenario not in ("random", "grid") or set(formats.values()) != {E5M2}
                       or set(operators.values()) != {OPERATORS["sum"]} or opts.range_events):
        parser.error("an exact tree sums E5M2 inputs in the random or grid scenario, without range events")
    if not opts.exact and (opts.scenario == "grid" or len(jobs) > 1):
        parser.error("jobs and the grid scenario need an exact tree")
    if opts.exact:
        check_rounding(rng)
    if opts.scenario == "extremes" and set(formats.values()) != {E5M2}:
        parser.error("the extremes scenario needs E5M2 inputs for its infinities")
    if opts.scenario == "saturate" and set(formats.values()) != {E4M3}:
        parser.error("the saturate scenario needs E4M3 inputs")
    for operator in set(operators.values()) - {OPERATORS["sum"]}:
        check_order(operator)
    os.makedirs(opts.out, exist_ok=True)

    # member data
    keys = []
    for engine, node in topology.items():
        keys += [(engine, rank) for rank in node["members"]]
        if node.get("sibling"):
            keys.append(("sibling", 0))
    scales = {key: [] for key in keys}
    keys_at = {engine: [key for key in keys if key[0] == ("sibling" if engine == "parent" else engine)]
               for engine in topology}
    parents = {child: engine for engine, node in topology.items() for _, child in node["children"]}
    if opts.exact:
        data = {key: [] for key in keys}
        for chunk in range(opts.chunks):
            if opts.scenario == "grid":
                chunk_data = grid_chunk(rng, keys_at, keys, in_scales, parents, opts.count, chunk)
            else:
                fmt, out_scale = jobs[chunk * len(jobs) // opts.chunks]
                chunk_data = exact_chunk(rng, opts.topology, keys_at, keys, opts.count, fmt, out_scale, chunk)
            for key in keys:
                data[key].append(chunk_data[key])
    elif opts.scenario == "extremes":
        data = {key: [] for key in keys}
        for chunk in range(opts.chunks):
            chunk_data = extreme_chunk(rng, operators[top], keys, opts.lanes)
            for key in keys:
                data[key].append(chunk_data[key])
    else:
        data = {}
        for engine, rank in keys:
            fmt = formats[top if engine == "sibling" else engine]
            data[(engine, rank)] = []
            for chunk in range(opts.chunks):
                if fmt == E4M3:
                    data[(engine, rank)].append(member_payload(
                        rng, opts.scenario, engine, 99 if engine == "sibling" else rank, chunk, opts.count, codes))
                else:
                    data[(engine, rank)].append(random_codes(rng, fmt, opts.count))
                if fmt in MX_ELEMENT:
                    scales[(engine, rank)].append(random_scales(rng, opts.count))
    count = len(data[keys[0]][0])

    for word in filter(None, opts.range_events.split(",")):
        engine, chunk, kind = (word.split(":") + ["", ""])[:3]
        engine = engine if engine == "sibling" else int(engine)
        keys_there = [key for key in keys if key[0] == engine]
        if not keys_there or int(chunk) >= opts.chunks:
            parser.error(f"--range-events {word}: no such chunk, or no member at engine {engine}")
        try:
            place_event(kind, formats[top if engine == "sibling" else engine],
                        in_scales[top if engine == "sibling" else engine], data, scales, keys_there[0], int(chunk))
        except ValueError as problem:
            parser.error(str(problem))

    for (engine, rank), chunks in data.items():
        if engine == "sibling":
            continue
        digits = CODE_DIGITS[formats[engine]]
        write_words(os.path.join(opts.out, f"member_{engine}_{rank}.hex"),
                    [code for chunk in chunks for code in chunk], digits)
        if formats[engine] in MX_ELEMENT:
            write_words(os.path.join(opts.out, f"scale_{engine}_{rank}.hex"),
                        [scale for chunk in scales[(engine, rank)] for scale in chunk], 2)

    settings = [f"topology {opts.topology}", f"chunks {opts.chunks}", f"count {count}",
                f"in_format {formats[top]}", f"out_format {out_format}", f"reduce {operators[top]}"]
    settings += [f"reduce_{engine} {operator}" for engine, operator in operators.items()
                 if engine != top and operator != operators[top]]
    settings += [f"in_format_{engine} {fmt}" for engine, fmt in formats.items()
                 if engine != top and fmt != formats[top]]
    settings += [f"{name} {value}" for name, value in (("in_scale", opts.in_scale), ("out_scale", opts.out_scale))
                 if value != 0]
    settings += ["exact 1"] if opts.exact else []
    settings += ["second_links 1"] if opts.second_links else []
    settings += [f"in_scale_{engine} {scale}" for engine, scale in in_scales.items()
                 if engine != "parent" and scale != opts.in_scale]
    settings += [f"out_format_{engine} {fmt}" for engine, fmt in out_formats.items()
                 if engine != "parent" and fmt != out_format]
    if len(jobs) > 1:
        settings.append(f"jobs {len(jobs)}")
        for job, (fmt, out_scale) in enumerate(jobs):
            settings += [f"job_out_format_{job} {fmt}", f"job_out_scale_{job} {out_scale}"]
    write_lines(os.path.join(opts.out, "tree.txt"), settings)

    # partials of every engine below the root with their range flags, the
    # root's result, and the member results with their flags
    tree = Tree(topology, data, scales, formats, in_scales, operators)
    if opts.exact:
        try:
            write_exact(opts.out, tree, top, jobs, opts.chunks)
        except ValueError as problem:
            parser.error(str(problem))
        return
    for engine in topology:
        if engine == top:
            continue
        low, high, flags = [], [], []
        for chunk in range(opts.chunks):
            first, last, flag = tree.reduce(engine, chunk)
            if flag == 2:
                parser.error(f"engine {engine} chunk {chunk}: the arrival order decides the partial's range flag")
            low += first
            high += last
            flags.append(RANGE_FLAG if flag else 0)
        write_words(os.path.join(opts.out, f"partial_{engine}.hex"), low, 8)
        write_words(os.path.join(opts.out, f"partial_{engine}_high.hex"), high, 8)
        write_words(os.path.join(opts.out, f"partial_flags_{engine}.hex"), flags, 2)

    results, results_high, outputs, outputs_high, flags, masks = [], [], [], [], [], []
    for chunk in range(opts.chunks):
        if opts.parent_result == "steps":
            low = high = steps_result(chunk, count)
            flag = 0
        else:
            low, high, flag = tree.reduce(top, chunk)
        if flag == 2:
            parser.error(f"chunk {chunk}: the arrival order decides the range flag")
        results += low
        results_high += high
        outcomes = []
        for first, last in zip(low, high):
            code, overflow = output_code(first, out_format, opts.out_scale)
            code_high, overflow_high = output_code(last, out_format, opts.out_scale)
            outputs.append(code)
            outputs_high.append(code_high)
            # a window through zero holds elements that do not overflow
            outcomes.append({overflow, overflow_high} | ({False} if (first ^ last) & SIGN else set()))
        certain = any(outcome == {True} for outcome in outcomes)
        never = all(outcome == {False} for outcome in outcomes)
        flags.append((SATURATED_FLAG if certain else 0) | (RANGE_FLAG if flag else 0))
        masks.append(RANGE_FLAG | (SATURATED_FLAG if certain or never else 0))
    write_words(os.path.join(opts.out, "result.hex"), results, 8)
    write_words(os.path.join(opts.out, "result_high.hex"), results_high, 8)
    write_words(os.path.join(opts.out, "output.hex"), outputs, CODE_DIGITS[out_format])
    write_words(os.path.join(opts.out, "output_high.hex"), outputs_high, CODE_DIGITS[out_format])
    write_words(os.path.join(opts.out, "flags.hex"), flags, 2)
    write_words(os.path.join(opts.out, "flags_mask.hex"), masks, 2)


if __name__ == "__main__":
    main()

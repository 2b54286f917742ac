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
    def __init__(self, topology, data, scales, formats, in_scale, operators):
        self.topology = topology
        self.data = data
        self.scales = scales
        self.formats = formats
        self.in_scale = in_scale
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
                word, clipped = upcast(code, fmt, self.in_scale, blocks[index // MX_BLOCK] if blocks else 127)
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


def write_lines(path, lines):
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def write_words(path, words, digits):
    write_lines(path, [f"{word:0{digits}x}" for word in words])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--topology", choices=sorted(TOPOLOGIES), default="pair")
    parser.add_argument("--scenario", choices=["random", "saturate", "extremes"], default="random")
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
    opts = parser.parse_args()

    rng = np.random.default_rng(opts.seed)
    codes = small_codes()
    topology = TOPOLOGIES[opts.topology]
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
    if not -64 <= opts.in_scale <= 63 or not -64 <= opts.out_scale <= 63:
        parser.error("scales range from -64 to +63")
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
    if opts.scenario == "extremes":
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
            place_event(kind, formats[top if engine == "sibling" else engine], opts.in_scale, data, scales,
                        keys_there[0], int(chunk))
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

    # partials of every engine below the root with their range flags, the
    # root's result, and the member results with their flags
    tree = Tree(topology, data, scales, formats, opts.in_scale, operators)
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
    settings = [f"topology {opts.topology}", f"chunks {opts.chunks}", f"count {count}",
                f"in_format {formats[top]}", f"out_format {out_format}", f"reduce {operators[top]}"]
    settings += [f"reduce_{engine} {operator}" for engine, operator in operators.items()
                 if engine != top and operator != operators[top]]
    settings += [f"in_format_{engine} {fmt}" for engine, fmt in formats.items()
                 if engine != top and fmt != formats[top]]
    settings += [f"{name} {value}" for name, value in (("in_scale", opts.in_scale), ("out_scale", opts.out_scale))
                 if value != 0]
    write_lines(os.path.join(opts.out, "tree.txt"), settings)


if __name__ == "__main__":
    main()

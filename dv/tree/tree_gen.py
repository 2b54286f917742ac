#!/usr/bin/env python3
# ============================================================================
# tree_gen.py
# Member payloads, partials and results of a reduction tree
# ============================================================================

import argparse
import os
import sys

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

FORMATS = {"e4m3": E4M3, "e5m2": E5M2}
OPERATORS = {"sum": 0, "min": 1, "max": 2}

SIGN = 0x80000000
DEFAULT_NAN = NAN_CODE[FP32]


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


def decode(codes):
    return np.array(codes, dtype=np.uint8).view(ml_dtypes.float8_e4m3fn).astype(np.float64)


def fp32_bits(values):
    as_fp32 = np.array(values, dtype=np.float32)
    if not np.array_equal(as_fp32.astype(np.float64), np.array(values)):
        raise ValueError("a partial sum is not exact in fp32")
    return [int(word) for word in as_fp32.view(np.uint32)]


# ----------------------------------------------------------------------------
# Minimum and maximum
# ----------------------------------------------------------------------------
# Operands are fp32 words. NumPy's minimum and maximum treat -0 and +0 as
# equal and keep the NaN's own bits, so the order is taken on the words.


def upcast_words(codes, fmt):
    values = DECODE[fmt][np.array(codes, dtype=np.uint8)].astype(np.float32)
    words = values.view(np.uint32).astype(np.int64)
    return [DEFAULT_NAN if np.isnan(value) else int(word) for value, word in zip(values, words)]


def is_nan(word):
    return (word & 0x7F800000) == 0x7F800000 and (word & 0x007FFFFF) != 0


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


def fold_words(operator, parts):
    """Element-wise minimum or maximum of word lists; a lone part stays unchanged."""
    total = list(parts[0])
    for part in parts[1:]:
        total = [pick(operator, held, word) for held, word in zip(total, part)]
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


def node_parts(topology, data, engine, chunk, leaf_part):
    node = topology[engine]
    parts = [leaf_part(data[(engine, rank)][chunk]) for rank in node["members"]]
    if node.get("sibling"):
        parts.append(leaf_part(data[("sibling", 0)][chunk]))
    return parts


def subtree_sum(topology, data, engine, chunk):
    parts = node_parts(topology, data, engine, chunk, decode)
    parts += [subtree_sum(topology, data, child, chunk) for _, child in topology[engine]["children"]]
    total = parts[0].copy()
    for part in parts[1:]:
        total = total + part
    return total


def subtree_words(topology, data, engine, chunk, operators, in_format):
    """fp32 words of an engine's partial, or of the root's result."""
    if operators[engine] == OPERATORS["sum"]:
        return fp32_bits(subtree_sum(topology, data, engine, chunk))
    parts = node_parts(topology, data, engine, chunk, lambda codes: upcast_words(codes, in_format))
    for _, child in topology[engine]["children"]:
        parts.append(subtree_words(topology, data, child, chunk, operators, in_format))
    return fold_words(operators[engine], parts)


def words_value(word):
    return float(np.array([word], dtype=np.uint32).view(np.float32)[0])


def write_lines(path, lines):
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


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
    parser.add_argument("--in-format", choices=sorted(FORMATS), default="e4m3")
    parser.add_argument("--out-format", choices=sorted(FORMATS), default="e4m3")
    parser.add_argument("--lanes", type=int, default=32)
    opts = parser.parse_args()

    rng = np.random.default_rng(opts.seed)
    codes = small_codes()
    topology = TOPOLOGIES[opts.topology]
    in_format = FORMATS[opts.in_format]
    out_format = FORMATS[opts.out_format]
    top = "parent" if "parent" in topology else 0
    operators = {engine: OPERATORS[opts.reduce] for engine in topology}
    for word in opts.engine_reduce:
        engine, _, name = word.partition("=")
        if int(engine) not in topology or name not in OPERATORS:
            parser.error(f"--engine-reduce {word}: no such engine or operator")
        operators[int(engine)] = OPERATORS[name]
    if OPERATORS["sum"] in operators.values() and (in_format != E4M3 or opts.scenario == "extremes"):
        parser.error("sums are exact only with E4M3 inputs of the random or saturate scenario")
    if opts.scenario == "extremes" and in_format != E5M2:
        parser.error("the extremes scenario needs E5M2 inputs for its infinities")
    for operator in set(operators.values()) - {OPERATORS["sum"]}:
        check_order(operator)
    os.makedirs(opts.out, exist_ok=True)

    # member data
    keys = []
    for engine, node in topology.items():
        keys += [(engine, rank) for rank in node["members"]]
        if node.get("sibling"):
            keys.append(("sibling", 0))
    if opts.scenario == "extremes":
        data = {key: [] for key in keys}
        for chunk in range(opts.chunks):
            chunk_data = extreme_chunk(rng, operators[top], keys, opts.lanes)
            for key in keys:
                data[key].append(chunk_data[key])
    else:
        data = {
            (engine, rank): [
                member_payload(rng, opts.scenario, engine, 99 if engine == "sibling" else rank, chunk, opts.count, codes)
                for chunk in range(opts.chunks)
            ]
            for engine, rank in keys
        }
    count = len(data[keys[0]][0])
    for (engine, rank), chunks in data.items():
        if engine == "sibling":
            continue
        write_lines(
            os.path.join(opts.out, f"member_{engine}_{rank}.hex"),
            [f"{code:02x}" for chunk in chunks for code in chunk],
        )

    # partials of every engine below the root, the root's result and the member result
    for engine in topology:
        if engine == top:
            continue
        words = []
        for chunk in range(opts.chunks):
            words += subtree_words(topology, data, engine, chunk, operators, in_format)
        write_lines(os.path.join(opts.out, f"partial_{engine}.hex"), [f"{word:08x}" for word in words])

    results = []
    outputs = []
    flags = []
    for chunk in range(opts.chunks):
        total = subtree_words(topology, data, top, chunk, operators, in_format)
        results += total
        saturated = False
        for word in total:
            code, overflow = downcast(words_value(word), out_format, False)
            outputs.append(code)
            saturated |= overflow
        flags.append(1 if saturated else 0)
    write_lines(os.path.join(opts.out, "result.hex"), [f"{word:08x}" for word in results])
    write_lines(os.path.join(opts.out, "output.hex"), [f"{code:02x}" for code in outputs])
    write_lines(os.path.join(opts.out, "flags.hex"), [f"{flag:02x}" for flag in flags])
    settings = [f"topology {opts.topology}", f"chunks {opts.chunks}", f"count {count}",
                f"in_format {in_format}", f"out_format {out_format}", f"reduce {operators[top]}"]
    settings += [f"reduce_{engine} {operator}" for engine, operator in operators.items()
                 if engine != top and operator != operators[top]]
    write_lines(os.path.join(opts.out, "tree.txt"), settings)


if __name__ == "__main__":
    main()

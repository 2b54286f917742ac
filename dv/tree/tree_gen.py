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
from kay_gen import E4M3, downcast  # noqa: E402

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

SMALL_CODES = None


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


def subtree_sum(topology, data, engine, chunk):
    total = None
    node = topology[engine]
    parts = [decode(data[(engine, rank)][chunk]) for rank in node["members"]]
    for _, child in node["children"]:
        parts.append(subtree_sum(topology, data, child, chunk))
    if node.get("sibling"):
        parts.append(decode(data[("sibling", 0)][chunk]))
    for part in parts:
        total = part.copy() if total is None else total + part
    return total


def write_lines(path, lines):
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--topology", choices=sorted(TOPOLOGIES), default="pair")
    parser.add_argument("--scenario", choices=["random", "saturate"], default="random")
    parser.add_argument("--chunks", type=int, default=4)
    parser.add_argument("--count", type=int, default=64)
    parser.add_argument("--seed", type=int, default=1)
    opts = parser.parse_args()

    rng = np.random.default_rng(opts.seed)
    codes = small_codes()
    topology = TOPOLOGIES[opts.topology]
    os.makedirs(opts.out, exist_ok=True)

    # member data
    data = {}
    for engine, node in topology.items():
        for rank in node["members"]:
            data[(engine, rank)] = [
                member_payload(rng, opts.scenario, engine, rank, chunk, opts.count, codes)
                for chunk in range(opts.chunks)
            ]
        if node.get("sibling"):
            data[("sibling", 0)] = [
                member_payload(rng, opts.scenario, engine, 99, chunk, opts.count, codes)
                for chunk in range(opts.chunks)
            ]
    for (engine, rank), chunks in data.items():
        if engine == "sibling":
            continue
        write_lines(
            os.path.join(opts.out, f"member_{engine}_{rank}.hex"),
            [f"{code:02x}" for chunk in chunks for code in chunk],
        )

    # partials of every engine below the root, the root sum and the member result
    top = "parent" if "parent" in topology else 0
    for engine in topology:
        if engine == top:
            continue
        words = []
        for chunk in range(opts.chunks):
            words += fp32_bits(subtree_sum(topology, data, engine, chunk))
        write_lines(os.path.join(opts.out, f"partial_{engine}.hex"), [f"{word:08x}" for word in words])

    results = []
    outputs = []
    flags = []
    for chunk in range(opts.chunks):
        total = subtree_sum(topology, data, top, chunk)
        results += fp32_bits(total)
        saturated = False
        for value in total:
            code, overflow = downcast(float(value), E4M3, False)
            outputs.append(code)
            saturated |= overflow
        flags.append(1 if saturated else 0)
    write_lines(os.path.join(opts.out, "result.hex"), [f"{word:08x}" for word in results])
    write_lines(os.path.join(opts.out, "output.hex"), [f"{code:02x}" for code in outputs])
    write_lines(os.path.join(opts.out, "flags.hex"), [f"{flag:02x}" for flag in flags])
    write_lines(
        os.path.join(opts.out, "tree.txt"),
        [f"topology {opts.topology}", f"chunks {opts.chunks}", f"count {opts.count}"],
    )


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# ============================================================================
# kay_gen_check.py
# Checks of the generator's minimum and maximum
# ============================================================================

import argparse
import os
import sys

import ml_dtypes
import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from kay_gen import (  # noqa: E402
    DECODE, DEFAULT_NAN, E4M3, E5M2, FP32, MAXIMUM, MINIMUM, downcast, fold, fp32_bits, maximum, minimum,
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


def main():
    parser = argparse.ArgumentParser(description="Check the generator's minimum and maximum.")
    parser.add_argument("--out", help="folder for the log")
    parser.add_argument("--seed", type=int, default=5)
    opts = parser.parse_args()
    rng = np.random.default_rng(opts.seed)
    problems = []
    check_pairs(problems)
    check_folds(problems, rng)
    check_first_arrival(problems)
    check_downcast(problems)
    text = "\n".join(problems[:20])
    verdict = f"minimum and maximum: {len(CASES)} pairs, every fp8 pair, 2000 rows: {len(problems)} problems"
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

#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py
# Exact grid adder vectors
# ============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import exact_word as xw  # noqa: E402

LOW_BITS = 21
LIMIT = 1 << (xw.COUNT_BITS - 1)


def random_count(rng, bits=None):
    """Signed count of up to 61 bits, of a random width unless given."""
    if bits is None:
        bits = int(rng.integers(0, xw.COUNT_BITS))
    magnitude = int(rng.integers(0, 1 << 62)) & ((1 << bits) - 1)
    return -magnitude if rng.integers(0, 2) else magnitude


def finite(count):
    return xw.make_word(xw.STATE_FINITE, count)


def state_pairs(rng):
    """Every pair of states, some non-finite words with stray count bits."""
    cases = []
    for a_state in xw.STATES:
        for b_state in xw.STATES:
            for _ in range(500):
                words = []
                for state in (a_state, b_state):
                    stray = state != xw.STATE_FINITE and rng.integers(0, 8) == 0
                    count = random_count(rng) if state == xw.STATE_FINITE or stray else 0
                    words.append(xw.make_word(state, count))
                cases.append(tuple(words))
    return cases


def randoms(rng, n):
    return [(finite(random_count(rng)), finite(random_count(rng))) for _ in range(n)]


def carries(rng, n):
    """Low parts that sum to the carry boundary, give or take a few."""
    cases = []
    for _ in range(n):
        a = random_count(rng)
        low = (1 << LOW_BITS) - (a % (1 << LOW_BITS)) + int(rng.integers(-2, 3))
        b = (int(rng.integers(-(1 << 40), 1 << 40)) << LOW_BITS) + low
        b = max(-xw.COUNT_MAX, min(xw.COUNT_MAX, b))
        cases.append((finite(a), finite(b)) if rng.integers(0, 2) else (finite(b), finite(a)))
    return cases


def clamps(rng, n):
    """Sums about +-(2^61 - 1) and +-2^61, and the ends of the range."""
    cases = []
    ends = (xw.COUNT_MAX, -xw.COUNT_MAX, -LIMIT, 0, 1, -1)
    for x in ends:
        for y in ends:
            cases.append((finite(x), finite(y)))
    for _ in range(n):
        target = (xw.COUNT_MAX + int(rng.integers(-3, 4))) * (1 if rng.integers(0, 2) else -1)
        a = int(rng.integers(-xw.COUNT_MAX, xw.COUNT_MAX + 1, dtype=np.int64))
        b = target - a
        if abs(b) <= xw.COUNT_MAX:
            cases.append((finite(a), finite(b)))
    for _ in range(n):
        sign = 1 if rng.integers(0, 2) else -1
        a = sign * int(rng.integers(LIMIT >> 1, LIMIT, dtype=np.int64))
        b = sign * int(rng.integers(LIMIT >> 1, LIMIT, dtype=np.int64))
        cases.append((finite(a), finite(b)))
    return cases


def cancels(rng, n):
    """x plus -x, and x plus zero in either place."""
    cases = []
    for _ in range(n):
        x = random_count(rng)
        cases.append((finite(x), finite(-x)))
        cases.append((finite(x), finite(0)))
        cases.append((finite(0), finite(x)))
    return cases


def build(rng):
    cases = state_pairs(rng) + randoms(rng, 150000) + carries(rng, 40000) + clamps(rng, 20000)
    cases += cancels(rng, 10000)

    rows = []
    for index in rng.permutation(len(cases)).tolist():
        a, b = cases[index]
        total, flag = xw.add(a, b)
        rows.append([(a, 64), (b, 64), (total, 64), (flag, 1)])
    return rows


if __name__ == "__main__":
    xw.main(build)

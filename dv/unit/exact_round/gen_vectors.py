#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py
# Exact grid word to fp32 vectors
# ============================================================================

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import exact_word as xw  # noqa: E402

LIMIT = 1 << (xw.COUNT_BITS - 1)


def random_scale(rng):
    return int(rng.integers(xw.SCALE_MIN, xw.SCALE_MAX + 1))


def random_bits(rng, bits):
    return int(rng.integers(0, 1 << 62)) & ((1 << bits) - 1)


def exact_case(rng, count, state=xw.STATE_FINITE):
    """Exact conversion of a count, in a random mode and scale, with stray data."""
    return (1, int(rng.integers(0, 2)), random_scale(rng), xw.make_word(state, count), random_bits(rng, 32))


def passed(rng, n):
    """Words passed through, with every other input random."""
    cases = []
    for _ in range(n):
        word = random_bits(rng, 62) | (int(rng.integers(0, 4)) << 62)
        cases.append((0, int(rng.integers(0, 2)), random_scale(rng), word, random_bits(rng, 32)))
    return cases


def states(rng):
    """Every state, some with stray count bits, and the zero count."""
    cases = []
    for state in xw.STATES:
        for _ in range(2000):
            stray = state != xw.STATE_FINITE and rng.integers(0, 4) == 0
            cases.append(exact_case(rng, random_bits(rng, 62) if stray else 0, state))
    return cases


def randoms(rng, n):
    """Counts of every width, both signs."""
    cases = []
    for _ in range(n):
        count = random_bits(rng, int(rng.integers(1, xw.COUNT_BITS)))
        cases.append(exact_case(rng, -count if rng.integers(0, 2) else count))
    return cases


def each_lead(rng, repeats, make):
    """Counts of both signs from make(drop), led at every position that drops bits."""
    cases = []
    for lead in range(xw.SIGNIFICAND_BITS, xw.COUNT_BITS - 1):
        for _ in range(repeats):
            count = make(lead - xw.FRAC_BITS)
            cases.append(exact_case(rng, -count if rng.integers(0, 2) else count))
    return cases


def tie(rng, drop):
    """Dropped bits of exactly half a place, some moved by one."""
    kept = (1 << xw.FRAC_BITS) | random_bits(rng, xw.FRAC_BITS)
    count = (kept << drop) | (1 << (drop - 1))
    return count + int(rng.integers(-1, 2)) if rng.integers(0, 3) == 0 else count


def carry(rng, drop):
    """A significand of all ones, which rounds into the next binade or not."""
    return (((1 << xw.SIGNIFICAND_BITS) - 1) << drop) | random_bits(rng, drop)


def ends(rng):
    """Largest and smallest counts at the scale ends."""
    cases = []
    for count in (1, -1, 2, xw.COUNT_MAX, -xw.COUNT_MAX, -LIMIT, LIMIT >> 1, (1 << 24) - 1, 1 << 24, (1 << 24) + 1):
        for scale in (xw.SCALE_MIN, -1, 0, xw.SCALE_MAX):
            for odd in (0, 1):
                cases.append((1, odd, scale, xw.make_word(xw.STATE_FINITE, count), random_bits(rng, 32)))
    return cases


def build(rng):
    cases = passed(rng, 60000) + states(rng) + randoms(rng, 150000) + ends(rng)
    cases += each_lead(rng, 300, lambda drop: tie(rng, drop)) + each_lead(rng, 100, lambda drop: carry(rng, drop))

    rows = []
    for index in rng.permutation(len(cases)).tolist():
        exact, odd, scale, word, data = cases[index]
        expected = xw.to_fp32(word, scale, odd) if exact else data
        rows.append([(exact, 1), (odd, 1), (scale, xw.SCALE_BITS), (word, 64), (data, 32), (expected, 32)])
    return rows


if __name__ == "__main__":
    xw.main(build)

# ============================================================================
# exact_word.py
# Reference model and vector files of the exact grid word
# ============================================================================

import argparse
import os
from fractions import Fraction

import numpy as np

GRID_BIAS = 16
COUNT_BITS = 62
COUNT_MASK = (1 << COUNT_BITS) - 1
COUNT_MAX = (1 << (COUNT_BITS - 1)) - 1
SCALE_BITS = 7
SCALE_MIN = -(1 << (SCALE_BITS - 1))
SCALE_MAX = (1 << (SCALE_BITS - 1)) - 1

STATE_FINITE = 0
STATE_POS_INF = 1
STATE_NEG_INF = 2
STATE_NAN = 3
STATES = (STATE_FINITE, STATE_POS_INF, STATE_NEG_INF, STATE_NAN)

DEFAULT_NAN = 0x7FC00000
POS_INF = 0x7F800000
NEG_INF = 0xFF800000
SPECIAL_VALUE = {STATE_POS_INF: POS_INF, STATE_NEG_INF: NEG_INF, STATE_NAN: DEFAULT_NAN}

FRAC_BITS = 23
SIGNIFICAND_BITS = FRAC_BITS + 1
EXP_BIAS = 127


def unit(scale):
    return Fraction(2) ** (scale - GRID_BIAS)


def make_word(state, count=0):
    return (state << COUNT_BITS) | (count & COUNT_MASK)


def word_state(word):
    return word >> COUNT_BITS


def word_count(word):
    """Signed count of a word."""
    count = word & COUNT_MASK
    return count - (1 << COUNT_BITS) if count >> (COUNT_BITS - 1) else count


def fp32_value(bits):
    """Value of a finite fp32 word, subnormals included."""
    exp = (bits >> FRAC_BITS) & 0xFF
    frac = bits & ((1 << FRAC_BITS) - 1)
    if exp == 0:
        magnitude = Fraction(frac) * Fraction(2) ** (1 - EXP_BIAS - FRAC_BITS)
    else:
        magnitude = Fraction(frac | (1 << FRAC_BITS)) * Fraction(2) ** (exp - EXP_BIAS - FRAC_BITS)
    return -magnitude if bits >> 31 else magnitude


def binade(magnitude):
    """Exponent e of a positive value, with 2^e <= value < 2^(e + 1)."""
    exp = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    return exp - 1 if Fraction(2) ** exp > magnitude else exp


def fp32_bits(value):
    """fp32 word of a value that is a normal fp32 number."""
    sign = 1 if value < 0 else 0
    magnitude = abs(value)
    exp = binade(magnitude)
    significand = magnitude / Fraction(2) ** (exp - FRAC_BITS)
    assert significand.denominator == 1 and 1 <= exp + EXP_BIAS <= 254, value
    return (sign << 31) | ((exp + EXP_BIAS) << FRAC_BITS) | (int(significand) & ((1 << FRAC_BITS) - 1))


def grid(bits, scale):
    """Word and range bit of an fp32 operand placed on the grid of in_scale."""
    exp = (bits >> FRAC_BITS) & 0xFF
    frac = bits & ((1 << FRAC_BITS) - 1)
    if exp == 0xFF and frac:
        return make_word(STATE_NAN), 0
    if exp == 0xFF:
        return make_word(STATE_NEG_INF if bits >> 31 else STATE_POS_INF), 0
    if exp == 0:
        return make_word(STATE_FINITE), 0

    units = fp32_value(bits) / unit(scale)
    count = round(units)
    inexact = count != units
    if abs(units) > COUNT_MAX:
        return make_word(STATE_FINITE, COUNT_MAX if units > 0 else -COUNT_MAX), 1
    return make_word(STATE_FINITE, count), int(inexact)


def add(a, b):
    """Sum word and range bit of two words."""
    states = {word_state(a), word_state(b)}
    if STATE_NAN in states or {STATE_POS_INF, STATE_NEG_INF} <= states:
        return make_word(STATE_NAN), 0
    for state in (STATE_POS_INF, STATE_NEG_INF):
        if state in states:
            return make_word(state), 0

    total = word_count(a) + word_count(b)
    if abs(total) > COUNT_MAX:
        return make_word(STATE_FINITE, COUNT_MAX if total > 0 else -COUNT_MAX), 1
    return make_word(STATE_FINITE, total), 0


def round_to_odd(quotient):
    """Round a non-negative fraction to the odd neighbour unless exact."""
    whole = quotient.numerator // quotient.denominator
    return whole if whole == quotient else whole | 1


def to_fp32(word, scale, odd):
    """fp32 word of a grid word, rounded once to nearest even or to odd."""
    state = word_state(word)
    if state != STATE_FINITE:
        return SPECIAL_VALUE[state]
    count = word_count(word)
    if count == 0:
        return 0

    value = count * unit(scale)
    magnitude = abs(value)
    place = Fraction(2) ** (binade(magnitude) - FRAC_BITS)
    quotient = magnitude / place
    significand = round_to_odd(quotient) if odd else round(quotient)
    rounded = significand * place
    return fp32_bits(-rounded if value < 0 else rounded)


def main(build):
    """Write the rows of build(rng), each a list of (value, bits) fields, as packed hex words."""
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rows = build(np.random.default_rng(args.seed))
    os.makedirs(args.out, exist_ok=True)
    path = os.path.join(args.out, "vectors.hex")
    with open(path, "w") as handle:
        for fields in rows:
            packed = 0
            width = 0
            for value, bits in fields:
                packed = (packed << bits) | (value & ((1 << bits) - 1))
                width += bits
            handle.write(f"{packed:0{(width + 3) // 4}x}\n")
    print(f"{len(rows)} vectors written to {path}")

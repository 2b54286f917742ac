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

import ml_dtypes
import numpy as np

# ----------------------------------------------------------------------------
# Formats
# ----------------------------------------------------------------------------

E4M3 = 0
E5M2 = 1
FP32 = 2
BF16 = 3

FORMAT_BYTES = {E4M3: 1, E5M2: 1, FP32: 4, BF16: 2}
FP8_TYPES = {E4M3: ml_dtypes.float8_e4m3fn, E5M2: ml_dtypes.float8_e5m2}

# precision bits, smallest normal exponent, largest finite value
FORMAT_SHAPE = {
    E4M3: (4, -6, 448.0),
    E5M2: (3, -14, 57344.0),
    FP32: (24, -126, math.ldexp(2.0 - 2.0**-23, 127)),
    BF16: (8, -126, math.ldexp(2.0 - 2.0**-7, 127)),
}

NAN_CODE = {E4M3: 0x7F, E5M2: 0x7E, FP32: 0x7FC00000, BF16: 0x7FC0}
DEFAULT_NAN = 0x7FC00000
SAT_EITHER = 2
MAX_ROWS = 16
CHUNK_SPACE = 1 << 16

SUM = 0
MINIMUM = 1
MAXIMUM = 2
OPERATORS = (SUM, MINIMUM, MAXIMUM)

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

    if fmt in FP8_TYPES:
        source = x if non_saturating else max(-largest, min(largest, x))
        with np.errstate(over="ignore"):
            code = int(np.array([source]).astype(FP8_TYPES[fmt]).view(np.uint8)[0])
        if overflow and non_saturating and fmt == E4M3:
            own = 0xFF if x < 0 else 0x7F
        elif overflow:
            limit = math.copysign(math.inf if non_saturating else largest, x)
            own = encode(limit, fmt)
        else:
            own = encode(rounded, fmt)
        if code != own:
            raise ValueError(f"ml_dtypes gives {code:#x} for {x!r} in format {fmt}, rounding gives {own:#x}")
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
    def __init__(self, rng, fmt):
        self.rng = rng
        self.fmt = fmt
        self.finite = finite_codes(fmt)
        self.positive = positive_values(fmt)
        self.nan = 0x7F
        self.inf = 0x7C if fmt == E5M2 else None

    def code_of(self, value):
        sign = 0x80 if value < 0 else 0
        for magnitude, code in self.positive:
            if magnitude == abs(value):
                return code | sign
        raise ValueError(value)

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
        sign = 0x80 if target < 0 else 0
        for _ in range(members):
            chosen = None
            for magnitude, code in self.positive:
                if magnitude <= remaining:
                    chosen = code | sign
                    remaining -= magnitude
                    break
            if chosen is None:
                chosen = self.rng.choice([0x00, 0x80])
            codes.append(chosen)
        self.rng.shuffle(codes)
        return codes

    def column(self, kind, members, context):
        """One element's codes for every member."""
        rng = self.rng
        if kind == "random":
            return [self.random_code(True) for _ in range(members)]
        if kind == "wide":
            return [self.random_code(False) for _ in range(members)]

        if kind == "zeros":
            recipe = rng.choice(["pos", "neg", "mix", "cancel", "cancel", "plain"])
            if recipe == "pos":
                return [0x00] * members
            if recipe == "neg":
                return [0x80] * members
            if recipe == "mix":
                codes = [rng.choice([0x00, 0x80]) for _ in range(members)]
                if members > 1:
                    codes[rng.randrange(members)] = 0x00
                return codes
            if recipe == "cancel" and members > 1:
                codes = [rng.choice([0x00, 0x80]) for _ in range(members)]
                first, second = rng.sample(range(members), 2)
                code = self.random_code(False) & 0x7F or 0x08
                codes[first] = code
                codes[second] = code | 0x80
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
                codes[spot] = self.nan | rng.choice([0x00, 0x80])
            elif recipe == "inf":
                codes[spot] = self.inf
            elif recipe == "ninf":
                codes[spot] = self.inf | 0x80
            elif recipe in ("opposite", "same") and members > 1:
                other = (spot + 1 + rng.randrange(members - 1)) % members
                codes[spot] = self.inf
                codes[other] = self.inf | (0x80 if recipe == "opposite" else 0x00)
            elif recipe == "nan_inf" and members > 1:
                other = (spot + 1 + rng.randrange(members - 1)) % members
                codes[spot] = self.inf
                codes[other] = 0x7E | rng.choice([0x00, 0x80])
            return codes

        # Every element of the first members' contributions special, so that
        # whole rows meet NaN or opposite infinities at the adder
        if kind == "nan_rows":
            codes = [self.random_code(True) for _ in range(members)]
            codes[0] = self.nan | rng.choice([0x00, 0x80])
            return codes
        if kind == "inf_rows" and self.inf is not None and members > 1:
            codes = [self.random_code(True) for _ in range(members)]
            codes[0] = self.inf
            codes[1] = self.inf | 0x80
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
                codes = [rng.choice([0x00, 0x80]) for _ in range(members)]
            elif recipe in ("zeros_low", "zeros_high"):
                sign = 0x00 if recipe == "zeros_low" else 0x80
                codes = [self.random_code(True) & 0x7F | sign for _ in range(members)]
                codes[spot] = rng.choice([0x00, 0x80])
                codes[other] = codes[spot] ^ 0x80
            elif recipe == "nan":
                codes[spot] = self.nan | rng.choice([0x00, 0x80])
            elif recipe == "largest":
                codes[spot] = self.positive[0][1] | rng.choice([0x00, 0x80])
                codes[other] = self.positive[0][1] | rng.choice([0x00, 0x80])
            elif recipe == "inf":
                codes[spot] = self.inf
            elif recipe == "ninf":
                codes[spot] = self.inf | 0x80
            elif recipe == "both_inf":
                codes[spot] = self.inf
                codes[other] = self.inf | 0x80
            return codes
        if kind in ("positive", "negative"):
            sign = 0x00 if kind == "positive" else 0x80
            codes = [self.random_code(True) & 0x7F | sign for _ in range(members)]
            if rng.random() < 0.1:
                codes[rng.randrange(members)] = sign
            return codes

        if kind == "saturate":
            limit = context["limit"]
            factor = rng.choice([0.25, 0.9, 0.999, 1.0, 1.0, 1.001, 1.03, 1.1, 4.0])
            target = limit * factor * rng.choice([1.0, -1.0])
            return self.decompose(target, members)

        raise ValueError(f"unknown data kind {kind}")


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

    def limit_target(self):
        """Sum that lands on the output format's overflow threshold."""
        threshold = {E4M3: 464.0, E5M2: 61440.0, BF16: math.ldexp(2.0 - 2.0**-8, 127), FP32: math.ldexp(2.0, 127)}
        return threshold[self.out_fmt] * 2.0 ** (-self.out_scale - self.in_scale)


def operator_of(index, opts):
    """Operator of the index-th group of a traffic or perf scenario."""
    if opts.operators == "mixed":
        return OPERATORS[index % 3]
    return {"sum": SUM, "minimum": MINIMUM, "maximum": MAXIMUM}[opts.operators]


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
                    in_fmt=E5M2 if index % 4 == 3 else E4M3,
                    out_fmt=[E4M3, FP32, BF16, E5M2][index % 4],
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

    else:
        raise ValueError(f"unknown scenario {name}")
    return groups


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


def build(opts):
    rng = random.Random(opts.seed)
    groups = scenario(opts.scenario, opts, rng)
    lanes = opts.lanes
    pool_lines = []
    low_lines = []
    high_lines = []
    config = [f"params {opts.ports} {lanes} {opts.slots} {opts.members}"]
    flags = []

    for group in groups:
        if group.count < 1 or group.count > MAX_ROWS * lanes:
            raise ValueError("count out of range")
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
            lines_low = hex_lines(low, lanes)
            lines_high = hex_lines(high, lanes)
            assert len(lines_low) == out_beats
            low_lines += lines_low
            high_lines += lines_high

        config.append(
            f"group {group.gid} {group.in_fmt} {group.out_fmt} {group.sat} {group.in_scale} {group.out_scale} "
            f"{group.quota} {group.timeout} {group.base} {group.count} {group.chunks} {pool_base} "
            f"{group.entries} {expect_base} {group.faulty} {group.reduce}"
        )
        for rank in group.ranks:
            config.append(f"rank {group.gid} {rank} {group.port_of[rank]}")

    loaded = {group.gid for group in groups}
    spare = [gid for gid in range(256) if gid not in loaded]
    config.append(f"free {rng.choice(spare)}")
    config += flags
    config.append("end")

    os.makedirs(opts.out, exist_ok=True)
    for name, lines in (("pool.hex", pool_lines), ("expect_low.hex", low_lines), ("expect_high.hex", high_lines)):
        with open(os.path.join(opts.out, name), "w") as handle:
            handle.write("\n".join(lines) + ("\n" if lines else ""))
    with open(os.path.join(opts.out, "scenario.txt"), "w") as handle:
        handle.write("\n".join(config) + "\n")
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
    opts = parser.parse_args()
    try:
        build(opts)
    except ValueError as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py
# SECDED vectors with single and double bit errors
# ============================================================================

import argparse
import itertools
import os

import numpy as np

CODE_BITS = 39
CHECK_BITS = 6
WORDS_SINGLE = 2000
DOUBLES_PER_WORD = 40
WORDS_ALL_DOUBLES = 16

# Hamming positions 1..38 that are not powers of two carry data, lowest first
DATA_POSITIONS = [p for p in range(1, CODE_BITS) if p & (p - 1)]


def encode(data):
    hamming = [0] * CODE_BITS
    for index, position in enumerate(DATA_POSITIONS):
        hamming[position] = (data >> index) & 1
    for k in range(CHECK_BITS):
        hamming[1 << k] = 0
        hamming[1 << k] = sum(hamming[p] for p in range(1, CODE_BITS) if p >> k & 1) & 1
    hamming[0] = sum(hamming[1:]) & 1
    return sum(bit << position for position, bit in enumerate(hamming))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    words = [0x00000000, 0xFFFFFFFF, 0xAAAAAAAA, 0x55555555]
    words += [int(x) for x in rng.integers(0, 1 << 32, WORDS_SINGLE, dtype=np.uint64)]

    # Each line: data, code, error mask, expected single and double flags
    lines = []
    for word in words:
        code = encode(word)
        lines.append((word, code, 0, 0, 0))
        for position in range(CODE_BITS):
            lines.append((word, code, 1 << position, 1, 0))
        for _ in range(DOUBLES_PER_WORD):
            first, second = rng.choice(CODE_BITS, size=2, replace=False)
            lines.append((word, code, (1 << int(first)) | (1 << int(second)), 0, 1))

    for word in words[:WORDS_ALL_DOUBLES]:
        code = encode(word)
        for first, second in itertools.combinations(range(CODE_BITS), 2):
            lines.append((word, code, (1 << first) | (1 << second), 0, 1))

    os.makedirs(args.out, exist_ok=True)
    path = os.path.join(args.out, "vectors.hex")
    with open(path, "w") as handle:
        for word, code, mask, single, double in lines:
            handle.write(f"{word:08x} {code:010x} {mask:010x} {single:x} {double:x}\n")
    print(f"{len(lines)} vectors written to {path}")


if __name__ == "__main__":
    main()

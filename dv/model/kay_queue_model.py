#!/usr/bin/env python3
# ============================================================================
# kay_queue_model.py
# Finite-buffer discrete-time model of the egress queues
# ============================================================================

import argparse

import numpy as np
from math import comb


def arrivals(sources, load):
    """Binomial arrivals per slot from `sources` with total mean `load`."""
    p = load / sources
    return np.array([comb(sources, k) * p**k * (1 - p) ** (sources - k) for k in range(sources + 1)])


def blocking(a, size):
    """Blocking of a queue of `size` places served one per slot.

    X is the content at the start of a slot. The slot's arrivals take the free
    places and the rest are blocked, then one departs: X' = max(0, min(X + A,
    size) - 1). The carried load is 1 - pi0 * a0, and blocking is the share of
    the offered load that is not carried.
    """
    states = size + 1
    chain = np.zeros((states, states))
    for i in range(states):
        for k, prob in enumerate(a):
            chain[i, max(0, min(i + k, size) - 1)] += prob
    system = chain.T - np.eye(states)
    system[-1, :] = 1.0
    target = np.zeros(states)
    target[-1] = 1.0
    pi = np.linalg.lstsq(system, target, rcond=None)[0]
    offered = float(np.dot(np.arange(len(a)), a))
    carried = 1.0 - pi[0] * a[0]
    return max(0.0, 1.0 - carried / offered), pi


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sources", type=int, default=32)
    parser.add_argument("--loads", default="0.90,0.94,0.97,1.00")
    parser.add_argument("--sizes", default="1,2,3,4,6,8,12,16")
    options = parser.parse_args()
    loads = [float(x) for x in options.loads.split(",")]
    sizes = [int(x) for x in options.sizes.split(",")]
    print("places  " + "  ".join(f"load {x:4.2f}" for x in loads))
    for size in sizes:
        row = [blocking(arrivals(options.sources, load), size)[0] for load in loads]
        print(f"{size:6d}  " + "  ".join(f"{x:9.2e}" for x in row))


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import vectors  # noqa: E402

M_MIN = -8192
M_MAX = 8191
EXP_COUNT = 16
BIAS = 17

# Both pairs sum to -1 - j, and between them each part takes both ends.
PAIRS = (((M_MIN, M_MIN), (M_MAX, M_MAX)),
         ((M_MAX, M_MIN), (M_MIN, M_MAX)))


def words(mode):
    return np.zeros((mode.k, mode.n, 3), dtype=np.int64)


def exp_sweep(beam, mode, rng):
    """Every exponent on every element, each mantissa drawn so that the weight stays near 1/N."""
    w = words(mode)
    for k in range(mode.k):
        for n in range(mode.n):
            exp = (k + 3 * n + 5 * beam) % EXP_COUNT
            limit = max(1, min(M_MAX, int(2.0 ** (BIAS - exp) * 0.75 / mode.n)))
            w[k, n, :2] = rng.integers(-limit, limit + 1, size=2)
            w[k, n, 2] = exp
    return w


def exp_extreme(beam, mode, rng):
    """Every exponent on every element, each part at one end of its range."""
    w = words(mode)
    for k in range(mode.k):
        for n in range(mode.n):
            w[k, n, :2] = rng.choice([M_MIN, M_MAX], size=2)
            w[k, n, 2] = (k + 3 * n + 5 * beam) % EXP_COUNT
    return w


def exp_pairs(beam, mode, rng):
    """Elements 2i and 2i + 1 hold mantissas at the ends of their range that cancel to -1 - j at
    one exponent, so beams of equal inputs stay in range at every exponent. Pair i of beam b in
    bin k takes exponent 4 (b + k) + i, modulo 16."""
    if mode.n % 2:
        raise ValueError("exp_pairs needs an even N")
    w = words(mode)
    for k in range(mode.k):
        for pair in range(mode.n // 2):
            first, second = PAIRS[(pair + beam) % 2]
            exp = (4 * (beam + k) + pair) % EXP_COUNT
            w[k, 2 * pair, :] = (*first, exp)
            w[k, 2 * pair + 1, :] = (*second, exp)
    return w


KINDS = {"exp_sweep": exp_sweep, "exp_extreme": exp_extreme, "exp_pairs": exp_pairs}
model_weights = vectors.make_weights


def make_weights(kind, beam, mode, rng):
    if isinstance(kind, list):
        kind = kind[beam % len(kind)]
    if kind in KINDS:
        return KINDS[kind](beam, mode, rng)
    return model_weights(kind, beam, mode, rng)


# The scenario takes the kinds above besides the model's own.
vectors.make_weights = make_weights

if __name__ == "__main__":
    vectors.main()

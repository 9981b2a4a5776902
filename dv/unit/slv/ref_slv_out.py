#!/usr/bin/env python3
"""Backward solve results and the weight words they must give, with every exponent edge."""

import argparse
import os
import random

V_W = 27
V_FRAC = 20
M_W = 14
BIAS = 17
ROUND = V_FRAC - BIAS
EXP_W = 4


def rnd(x, s):
    return (x + (1 << (s - 1))) >> s if s > 0 else x


def fits(m):
    return -(1 << (M_W - 1)) <= m < (1 << (M_W - 1))


def word(re, im):
    for e in range(1 << EXP_W):
        m_re, m_im = rnd(re, ROUND + e), rnd(im, ROUND + e)
        if fits(m_re) and fits(m_im):
            return (e << (2 * M_W)) | ((m_im & ((1 << M_W) - 1)) << M_W) | (m_re & ((1 << M_W) - 1))
    raise ValueError("no exponent fits")


def edges():
    """Values on both sides of each exponent's limits, and the ends of the v range."""
    top = 1 << (V_W - 1)
    out = [0, 1, -1, top - 1, -top, -top + 1, top - 2]
    for e in range(12):
        s = ROUND + e
        for base in ((1 << (M_W - 1 + s)) - (1 << (s - 1)), -(1 << (M_W - 1 + s)) - (1 << (s - 1))):
            out += [v for v in range(base - 2, base + 3) if -top <= v < top]
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=4096)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    top = 1 << (V_W - 1)
    values = edges()
    pairs = [(a, b) for a in values for b in rng.sample(values, 4)]
    while len(pairs) < args.count:
        bits = rng.randint(1, V_W)
        pairs.append((rng.randrange(-(1 << (bits - 1)), 1 << (bits - 1)),
                      rng.randrange(-(1 << (bits - 1)), 1 << (bits - 1))))
    pairs = pairs[: args.count - args.count % 16]
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "stim.txt"), "w") as handle:
        for re, im in pairs:
            assert -top <= re < top and -top <= im < top
            handle.write(f"{re & (2 * top - 1):x} {im & (2 * top - 1):x} {word(re, im):x}\n")


if __name__ == "__main__":
    main()

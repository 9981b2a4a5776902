#!/usr/bin/env python3
"""Vectors and the exhaustive checksum for the PE float reciprocal testbench."""

import argparse
import os
import re

import numpy as np

RTL = os.path.join(os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))),
                   "rtl")


def package(name, constant):
    text = open(os.path.join(RTL, name)).read()
    return int(re.search(r"localparam int unsigned %s = (\d+);" % constant, text).group(1))


MAN_W = package("ib_pkg.sv", "PF_M_W")
EXP_W = package("ib_sgr_pkg.sv", "PFX_W")  # exponent width at the unit's ports
TOP = 1 << (MAN_W - 1)
MASK64 = (1 << 64) - 1


def reciprocal(man, exp):
    """rcp() of the training PE float: floor(2^47 / m) with its exponent, zero for zero."""
    if man == 0:
        return 0, 0
    quotient = (1 << (2 * MAN_W - 1)) // man
    if quotient == 1 << MAN_W:
        return TOP, 2 - 2 * MAN_W - exp
    return quotient, 1 - 2 * MAN_W - exp


def mantissas(rng, count):
    """Edges, both sides of every quotient step near the ends, and uniform draws."""
    edges = [TOP, TOP + 1, TOP + 2, (1 << MAN_W) - 1, (1 << MAN_W) - 2, 3 << (MAN_W - 2),
             (3 << (MAN_W - 2)) - 1, (3 << (MAN_W - 2)) + 1]
    # m just below and above 2^47 / q for quotients at both ends of the range
    for q in list(range((1 << MAN_W) - 64, 1 << MAN_W)) + list(range(TOP + 1, TOP + 64)):
        m = (1 << (2 * MAN_W - 1)) // q
        edges += [m - 1, m, m + 1]
    # seed table boundaries, where the first step starts from a new entry
    for index in range(64):
        base = TOP + (index << (MAN_W - 7))
        edges += [base, base - 1, base + 1]
    edges = [m for m in edges if TOP <= m < (1 << MAN_W)]
    uniform = rng.integers(TOP, 1 << MAN_W, size=count, dtype=np.int64).tolist()
    return edges + uniform


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=100000)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    values = mantissas(rng, args.count)
    exps = rng.integers(-300, 300, size=len(values)).tolist()
    zeros = set(rng.choice(len(values), size=16, replace=False).tolist())
    with open(os.path.join(args.out, "vectors.txt"), "w") as handle:
        handle.write(f"{len(values)}\n")
        for index, (man, exp) in enumerate(zip(values, exps)):
            if index in zeros:
                man, exp = 0, 0
            out_man, out_exp = reciprocal(man, exp)
            handle.write(f"{man:x} {exp & ((1 << EXP_W) - 1):x} {out_man:x} "
                         f"{out_exp & ((1 << EXP_W) - 1):x}\n")

    # Checksum of floor(2^47 / m) over every mantissa, in order, for the
    # exhaustive run: sum mod 2^64 and a rotating xor.
    m = np.arange(TOP, 1 << MAN_W, dtype=np.int64)
    quotient = ((1 << (2 * MAN_W - 1)) // m).astype(np.uint64)
    total = int(quotient.sum(dtype=np.uint64)) & MASK64
    weights = (m - TOP).astype(np.uint64)
    mixed = int((quotient * (weights | np.uint64(1))).sum(dtype=np.uint64)) & MASK64
    with open(os.path.join(args.out, "checksum.txt"), "w") as handle:
        handle.write(f"{total:x} {mixed:x}\n")


if __name__ == "__main__":
    main()

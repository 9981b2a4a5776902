#!/usr/bin/env python3
"""Scan results, expected jobs and beats for the scan unit testbench."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import scan  # noqa: E402
import sgr  # noqa: E402

EXP_MIN, EXP_MAX = sgr.EXP_MIN, sgr.EXP_MAX  # block exponent e_k
REXP_MIN, REXP_MAX = -2048, 2047  # reciprocal exponent, 12-bit signed
MAN_TOP = 1 << (sgr.PF_M_W - 1)
PAD = scan.F32_MAN_W + 1 - sgr.PF_M_W  # zero bits below r in the binary32 significand
OFFSET = sgr.PF_M_W - 1 + scan.F32_BIAS  # biased exponent = r exponent + e_k + OFFSET

# Actions after the start of a scan: (code, argument)
NONE = (0, 0)


def clear_after_results(count):
    return (1, count)


def clear_after_beats(count):
    return (2, count)


def error_on_job(job):
    return (3, job)


# name: (knobs, scans). Knobs: results sent while idle before the first scan,
# request ready %, data ready %, solver offer %, result latency min and max.
# A scan: (k_log2, D, summed, values, action).
CASES = {
    "bins_d1": ((0, 60, 70, 100, 1, 12), [(4, 1, 0, "spread", NONE), (7, 1, 0, "spread", NONE)]),
    "bins_d4": ((0, 50, 50, 80, 1, 30), [(7, 4, 0, "spread", NONE), (5, 4, 0, "spread", NONE)]),
    "bins_d181": ((0, 80, 90, 100, 1, 8), [(7, 181, 0, "spread", NONE), (4, 181, 0, "spread", NONE)]),
    "bins_d256": ((0, 30, 25, 100, 1, 40), [(4, 256, 0, "spread", NONE), (7, 256, 0, "spread", NONE)]),
    "bins_slow": ((0, 5, 10, 100, 1, 20), [(6, 37, 0, "spread", NONE)]),
    "sum_d1": ((0, 60, 70, 100, 1, 12), [(7, 1, 1, "sum", NONE), (4, 1, 1, "sum", NONE)]),
    "sum_d4": ((0, 50, 50, 100, 1, 30), [(4, 4, 1, "sum", NONE), (7, 4, 1, "sum", NONE)]),
    "sum_d181": ((0, 70, 60, 100, 1, 6), [(7, 181, 1, "sum", NONE), (5, 181, 1, "ties", NONE)]),
    "sum_d256": ((0, 40, 40, 100, 1, 24), [(7, 256, 1, "sum", NONE), (4, 256, 1, "ties", NONE)]),
    "sum_carry": ((0, 70, 70, 100, 1, 10), [(4, 40, 1, "carry", NONE), (5, 9, 1, "carry", NONE)]),
    "reduced": ((3, 70, 70, 100, 1, 16), [
        (5, 20, 0, "spread", NONE),
        (5, 33, 1, "sum", NONE),
        (4, 3, 1, "ties", error_on_job(0)),
        (5, 5, 0, "spread", NONE),
    ]),
    "clear": ((9, 60, 60, 90, 1, 20), [
        (6, 9, 0, "spread", clear_after_beats(50)),
        (5, 7, 1, "sum", clear_after_results(150)),
        (4, 40, 1, "sum", clear_after_beats(3)),
        (4, 12, 0, "spread", clear_after_results(0)),
        (5, 13, 0, "spread", NONE),
        (4, 6, 1, "sum", NONE),
    ]),
    "error": ((0, 60, 60, 90, 1, 20), [
        (6, 21, 0, "spread", error_on_job(1)),
        (4, 5, 0, "spread", error_on_job(0)),
        (5, 30, 1, "sum", error_on_job(0)),
        (5, 11, 0, "spread", NONE),
        (4, 7, 1, "sum", NONE),
    ]),
}


def biased_to_fields(biased, ek):
    """(r exponent, e_k) with r exp + e_k + OFFSET = biased, keeping both in range."""
    r_exp = biased - OFFSET - ek
    if not REXP_MIN <= r_exp <= REXP_MAX:
        raise ValueError(f"biased exponent {biased} out of reach")
    return r_exp


def draw_values(rng, dirs, bins, kind):
    """(zero, e_k, r exponent, r mantissa) arrays of shape (D, K)."""
    ek = rng.integers(EXP_MIN, EXP_MAX + 1, size=bins)
    zero = np.zeros((dirs, bins), dtype=bool)
    biased = np.zeros((dirs, bins), dtype=np.int64)
    man = MAN_TOP | rng.integers(0, MAN_TOP, size=(dirs, bins))
    if kind == "spread":
        # Mostly normal results, with every clamp edge and the far ends of
        # the exponent fields.
        biased[:] = rng.integers(1, 255, size=(dirs, bins))
        edge = rng.random((dirs, bins))
        choices = np.array([-1, 0, 1, 254, 255, 256])
        biased[edge < 0.15] = rng.choice(choices, size=int((edge < 0.15).sum()))
        zero[(edge >= 0.15) & (edge < 0.19)] = True
    else:
        # Each direction clusters near its own exponent, so most additions
        # shift by a few places and round; some directions overflow to +Inf,
        # and some hold +0 or zero-flag results.
        centre = rng.integers(20, 200, size=dirs)
        hot = rng.random(dirs)
        centre[hot < 0.12] = rng.integers(246, 255, size=int((hot < 0.12).sum()))
        spread = 1 if kind == "ties" else 6
        biased[:] = centre[:, None] + rng.integers(-spread, 2, size=(dirs, bins))
        biased = np.clip(biased, 1, 254)
        edge = rng.random((dirs, bins))
        biased[edge < 0.02] = rng.choice([-3, 0], size=int((edge < 0.02).sum()))
        zero[(edge >= 0.02) & (edge < 0.025)] = True
        if kind == "ties":
            # Odd mantissas, and every odd bin PAD + 1 exponents below the
            # even ones, so the LSB of r in an odd bin sits half an LSB below
            # the running sum and most sums fall halfway.
            man |= 1
            biased[:, 1::2] -= PAD + 1
        if kind == "carry" and bins > 2:
            # An all-ones first bin, a second bin that fills the PAD zero bits
            # below it, and a third of half an LSB or more, which rounds up
            # past the top of the significand, so the exponent must step.
            biased[:, 0] = np.clip(centre, 25, 253)
            man[:, 0] = 2 * MAN_TOP - 1
            biased[:, 1] = biased[:, 0] - sgr.PF_M_W
            man[:, 1] = ((1 << PAD) - 1) << (sgr.PF_M_W - PAD)
            biased[:, 2] = biased[:, 0] - 24
            zero[:, :3] = False
    r_exp = np.zeros((dirs, bins), dtype=np.int64)
    for k in range(bins):
        for d in range(dirs):
            r_exp[d, k] = biased_to_fields(int(biased[d, k]), int(ek[k]))
    # The far ends of the reciprocal exponent, clamped either way.
    if kind == "spread" and dirs * bins > 40:
        for _ in range(4):
            d, k = rng.integers(dirs), rng.integers(bins)
            r_exp[d, k] = rng.choice([REXP_MIN, REXP_MAX])
    # A zero flag ignores r; the solver gives a zero mantissa, but any value must do.
    junk = zero & (rng.random((dirs, bins)) < 0.5)
    man[zero & ~junk] = 0
    r_exp[zero & ~junk] = 0
    return zero, np.broadcast_to(ek, (dirs, bins)), r_exp, man


def words_of(zero, ek, r_exp, man):
    dirs, bins = zero.shape
    words = np.zeros((dirs, bins), dtype=np.uint32)
    for d in range(dirs):
        for k in range(bins):
            r = (int(man[d, k]) << PAD, int(r_exp[d, k]) - PAD)
            words[d, k] = scan.binary32(r, int(ek[d, k]), bool(zero[d, k]))
    return words


def tie_count(words):
    """Additions of the summed scan whose exact sum lies halfway between two binary32 values."""
    values = scan.as_float(words).astype(np.float64)
    total = values[:, 0].astype(np.float32)
    ties = 0
    with np.errstate(over="ignore", invalid="ignore"):
        for k in range(1, values.shape[1]):
            exact = total.astype(np.float64) + values[:, k]
            rounded = (total + values[:, k].astype(np.float32)).astype(np.float64)
            finite = np.isfinite(rounded) & np.isfinite(exact) & (rounded > 0)
            half = np.spacing(rounded.astype(np.float32)).astype(np.float64) / 2
            ties += int(np.sum(finite & (np.abs(exact - rounded) == half)))
            total = total + values[:, k].astype(np.float32)
    return ties


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    knobs, scans = CASES[args.case]
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "scan.txt"), "w") as out:
        out.write("T " + " ".join(str(value) for value in knobs) + "\n")
        for k_log2, dirs, summed, kind, (action, argument) in scans:
            bins = 1 << k_log2
            zero, ek, r_exp, man = draw_values(rng, dirs, bins, kind)
            words = words_of(zero, ek, r_exp, man)
            jobs = scan.jobs(0, bins, dirs, summed)
            total = sum(beats for _, beats in jobs)
            top = (1 << 28) - total
            base = int(rng.integers(0, top)) if rng.random() < 0.8 else top
            base *= scan.BEAT_BYTES
            image = scan.image(words, base, bool(summed))
            if summed:
                sums = scan.as_float(scan.sums(words))
                print(f"summed scan K = {bins} D = {dirs}: {tie_count(words)} ties, "
                      f"{int(np.sum(np.isinf(sums)))} sums at +Inf")
            jobs = scan.jobs(base, bins, dirs, summed)
            out.write(f"S {k_log2} {dirs - 1} {summed} {base // scan.BEAT_BYTES:x} "
                      f"{action} {argument}\n")
            for d in range(dirs):
                for k in range(bins):
                    out.write(f"R {int(zero[d, k])} {int(ek[d, k])} {int(r_exp[d, k])} "
                              f"{int(man[d, k]):x}\n")
            for address, beats in jobs:
                out.write(f"J {address:x} {beats}\n")
                for beat in range(beats):
                    out.write(f"B {image[address + beat]:032x}\n")
        out.write("E\n")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Stimulus and expected beats for the calibration and corner turn testbench."""

import argparse
import os

import numpy as np

DP_W = 20
CAL_W = 16
CAL_SHIFT = 14

# Segments of traffic: (N, K_LOG2, P, frames, gap) where gap is the largest
# random idle time before a block (0 means 100 % load when P = ceil(N/4)).
CASES = {
    "full": [
        [(2, 7, 1, 4, 0)],
        [(4, 6, 1, 6, 0)],
        [(5, 5, 2, 10, 0)],
        [(8, 7, 2, 4, 0)],
        [(16, 7, 4, 4, 0)],
        [(16, 4, 4, 24, 0)],
        [(13, 6, 4, 6, 0)],
        [(16, 5, 6, 8, 40)],
        [(3, 4, 1, 20, 12)],
    ],
    "modes": [
        [(16, 7, 4, 3, 0), (16, 4, 4, 40, 0), (16, 7, 4, 4, 0)],
        [(16, 7, 4, 3, 0), (4, 4, 1, 60, 0), (16, 7, 4, 3, 0), (5, 6, 2, 8, 0),
         (2, 4, 1, 40, 0), (16, 7, 4, 4, 0)],
        [(8, 7, 2, 3, 0), (16, 4, 4, 30, 0), (6, 5, 2, 12, 0), (16, 7, 4, 3, 0)],
    ],
}


def rnd_sat(value, shift, width):
    value = (value + (1 << (shift - 1))) >> shift
    return np.clip(value, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def draw(rng, shape, width, edge):
    """Uniform values with a share of full-scale extremes."""
    values = rng.integers(-(1 << (width - 1)), 1 << (width - 1), size=shape, dtype=np.int64)
    mask = rng.random(shape) < edge
    extremes = rng.choice([-(1 << (width - 1)), (1 << (width - 1)) - 1], size=shape)
    return np.where(mask, extremes, values)


def hexw(value, width):
    return format(int(value) & ((1 << width) - 1), "x")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", choices=sorted(CASES), required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    # calibration tables, two banks, coef[bank][element][bin] as (re, im)
    coef = draw(rng, (2, 16, 128, 2), CAL_W, 0.05)
    with open(os.path.join(args.out, "tbl.txt"), "w") as handle:
        for bank in range(2):
            for element in range(16):
                for k in range(128):
                    word = (int(coef[bank, element, k, 1]) & 0xFFFF) << 16 | (int(coef[bank, element, k, 0]) & 0xFFFF)
                    handle.write(f"{bank} {(k << 4) | element:x} {word:08x}\n")

    stim = open(os.path.join(args.out, "stim.txt"), "w")
    expect = open(os.path.join(args.out, "exp.txt"), "w")
    gen = 0
    segment = 0
    for group in CASES[args.case]:
        full = len(group) == 1 and group[0][4] == 0 and group[0][2] == (group[0][0] + 3) // 4
        first_block = True
        for n_elem, k_log2, period, frames, gap in group:
            gen ^= 1
            tbl = int(rng.integers(0, 2))
            stim.write(f"M {gen} {n_elem} {k_log2} {tbl}\n")
            half = 1 << (k_log2 - 1)
            slots = (n_elem + 3) // 4
            for frame in range(frames):
                commit = int(rng.integers(0, 2))
                rot = int(frame % 2 == 0)
                x = draw(rng, (slots * 4, 1 << k_log2, 2), DP_W, 0.05)
                for slot in range(slots):
                    lane_en = sum(1 << lane for lane in range(4) if 4 * slot + lane < n_elem)
                    idle = int(rng.integers(0, gap + 1)) if gap else 0
                    if first_block:
                        idle = 700
                        first_block = False
                    for p in range(half):
                        words = []
                        for lane in range(4):
                            for side in range(2):
                                words += [hexw(x[4 * slot + lane, p + side * half, 0], DP_W),
                                          hexw(x[4 * slot + lane, p + side * half, 1], DP_W)]
                        sof = int(slot == 0)
                        stim.write(f"D {idle if p == 0 else 0} {int(p == 0)} {sof} {gen} {commit} {rot} "
                                   f"{slot} {lane_en:x} " + " ".join(words) + "\n")
                # expected, pair-major
                re = x[..., 0]
                im = x[..., 1]
                c_re = np.zeros_like(re)
                c_im = np.zeros_like(im)
                elements = min(slots * 4, 16)
                c_re[:elements] = coef[tbl, :elements, : 1 << k_log2, 0]
                c_im[:elements] = coef[tbl, :elements, : 1 << k_log2, 1]
                y_re = rnd_sat(re * c_re - im * c_im, CAL_SHIFT, DP_W)
                y_im = rnd_sat(re * c_im + im * c_re, CAL_SHIFT, DP_W)
                for p in range(half):
                    for slot in range(slots):
                        lane_en = sum(1 << lane for lane in range(4) if 4 * slot + lane < n_elem)
                        words = []
                        for lane in range(4):
                            element = 4 * slot + lane
                            for side in range(2):
                                if lane_en >> lane & 1:
                                    words += [hexw(y_re[element, p + side * half], DP_W),
                                              hexw(y_im[element, p + side * half], DP_W)]
                                else:
                                    words += ["0", "0"]
                        sof = int(p == 0 and slot == 0)
                        expect.write(f"{segment} {int(full)} {sof} {gen} {commit} {rot} {p} {slot} "
                                     f"{int(slot == slots - 1)} {lane_en:x} " + " ".join(words) + "\n")
        segment += 1
    stim.close()
    expect.close()


if __name__ == "__main__":
    main()

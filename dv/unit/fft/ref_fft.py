#!/usr/bin/env python3
import argparse
import math
import os
import sys

import numpy as np

DP_W = 20
TW_POINTS = 128
TW_ONE = 1 << 14
FWD_SHIFT = 15
INV_SHIFT = 14
K_LOG2_SIZES = (4, 5, 6, 7)
FULL_SCALE = 1 << (DP_W - 1)

# Float check limits in LSB of the data format, per real or imaginary part, with
# peak the largest input part over full scale. The round trip term in K comes from
# the bias of round half up, which lands on r = 0.
def forward_limit(peak):
    return 3.0 + 8.0 * peak


def round_trip_limit(size, peak):
    return 0.75 * size + 4.0 + 24.0 * peak


# FIXED-POINT MODEL

def rnd(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    clipped = np.clip(value, low, high)
    return clipped, int(np.count_nonzero(clipped != value))


def round_away(value):
    return int(math.copysign(math.floor(abs(value) + 0.5), value))


TWIDDLE = np.array([(round_away(TW_ONE * math.cos(2 * math.pi * e / TW_POINTS)),
                     round_away(-TW_ONE * math.sin(2 * math.pi * e / TW_POINTS)))
                    for e in range(TW_POINTS // 2)], dtype=np.int64)


def bitrev(value, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def fft_fixed(re, im, inverse):
    size = len(re)
    k_log2 = size.bit_length() - 1
    a_re = np.array(re, dtype=np.int64)
    a_im = np.array(im, dtype=np.int64)
    clipped = 0
    for stage in range(k_log2):
        span = size >> (stage + 1)
        for base in range(0, size, 2 * span):
            i = np.arange(span)
            top = base + i
            bottom = top + span
            w_re = TWIDDLE[i * (1 << stage) * TW_POINTS // size, 0]
            w_im = TWIDDLE[i * (1 << stage) * TW_POINTS // size, 1]
            x_re, x_im = a_re[top], a_im[top]
            y_re, y_im = a_re[bottom], a_im[bottom]
            d_re, d_im = x_re - y_re, x_im - y_im
            if inverse:
                w_im = -w_im
                s_re, n0 = sat(x_re + y_re, DP_W)
                s_im, n1 = sat(x_im + y_im, DP_W)
                shift = INV_SHIFT
            else:
                s_re, n0 = sat(rnd(x_re + y_re, 1), DP_W)
                s_im, n1 = sat(rnd(x_im + y_im, 1), DP_W)
                shift = FWD_SHIFT
            p_re, n2 = sat(rnd(d_re * w_re - d_im * w_im, shift), DP_W)
            p_im, n3 = sat(rnd(d_re * w_im + d_im * w_re, shift), DP_W)
            a_re[top], a_im[top] = s_re, s_im
            a_re[bottom], a_im[bottom] = p_re, p_im
            clipped += n0 + n1 + n2 + n3
    order = [bitrev(k, k_log2) for k in range(size)]
    return a_re[order], a_im[order], clipped


# STIMULUS

class Block:
    def __init__(self, k_log2, re, im, side, gap=0, clear_gap=-1, clear_beat=-1, reset=0):
        self.k_log2 = k_log2
        self.re = re
        self.im = im
        self.side = side
        self.gap = gap
        self.clear_gap = clear_gap
        self.clear_beat = clear_beat
        self.reset = reset


def draw_data(rng, size, kind):
    if kind == "random":
        amplitude = int(rng.choice([FULL_SCALE, 1 << 17, 1 << 12]))
        re = rng.integers(-amplitude, amplitude, size)
        im = rng.integers(-amplitude, amplitude, size)
    elif kind == "tone":
        amplitude = rng.uniform(0.1, 0.7) * FULL_SCALE
        freq = rng.integers(0, size) + rng.choice([0.0, rng.uniform(-0.5, 0.5)])
        phase = rng.uniform(0, 2 * math.pi)
        wave = amplitude * np.exp(1j * (2 * math.pi * freq * np.arange(size) / size + phase))
        re = np.round(wave.real).astype(np.int64)
        im = np.round(wave.imag).astype(np.int64)
    elif kind == "impulse":
        re = np.zeros(size, dtype=np.int64)
        im = np.zeros(size, dtype=np.int64)
        where = rng.integers(0, size)
        re[where] = rng.choice([FULL_SCALE - 1, -FULL_SCALE])
        im[where] = rng.choice([FULL_SCALE - 1, -FULL_SCALE, 0])
    elif kind == "extreme":
        re = rng.choice([FULL_SCALE - 1, -FULL_SCALE], size)
        im = rng.choice([FULL_SCALE - 1, -FULL_SCALE], size)
    elif kind == "constant":
        level = int(rng.choice([FULL_SCALE - 1, -FULL_SCALE]))
        re = np.full(size, level, dtype=np.int64)
        im = np.full(size, -level - 1, dtype=np.int64)
    elif kind == "alternate":
        re = np.where(np.arange(size) % 2 == 0, FULL_SCALE - 1, -FULL_SCALE)
        im = np.where(np.arange(size) % 4 < 2, -FULL_SCALE, FULL_SCALE - 1)
    else:
        raise ValueError(kind)
    return np.asarray(re, dtype=np.int64), np.asarray(im, dtype=np.int64)


def make_block(rng, k_log2, kinds, gap=0):
    kind = str(rng.choice(kinds))
    re, im = draw_data(rng, 1 << k_log2, kind)
    return Block(k_log2, re, im, int(rng.integers(0, 1 << 16)), gap)


NORMAL = ["random", "random", "tone", "tone", "impulse"]
LOUD = ["extreme", "constant", "alternate", "random"]


def draw_gap(rng):
    pick = rng.random()
    if pick < 0.4:
        return 0
    if pick < 0.6:
        return int(rng.integers(1, 4))
    if pick < 0.9:
        return int(rng.integers(4, 40))
    return int(rng.integers(40, 300))


def case_sizes(rng):
    blocks = []
    for k_log2 in K_LOG2_SIZES:
        for index in range(24):
            blocks.append(make_block(rng, k_log2, NORMAL, 300 if index == 0 else 0))
    return blocks


def case_changes(rng):
    # Every ordered pair of sizes, then the queueing patterns, then random runs.
    sequence = [4, 4, 5, 4, 6, 4, 7, 5, 5, 6, 5, 7, 6, 6, 7, 7, 4]
    sequence += [7, 4, 7] + [4, 5, 6, 7] + [7, 6, 5, 4] + [4, 6, 4, 7, 5, 7, 6]
    sequence += [7] + [4] * 24 + [7] + [5] * 12 + [7, 7] + [4] * 10 + [6] * 3 + [7]
    sequence += [7, 6, 6, 5, 5, 5, 5, 4, 4, 4, 4, 4, 4, 4, 4, 7]
    sequence += [int(rng.choice(K_LOG2_SIZES)) for _ in range(300)]
    return [make_block(rng, k_log2, NORMAL) for k_log2 in sequence]


def case_gaps(rng):
    return [make_block(rng, int(rng.choice(K_LOG2_SIZES)), NORMAL, draw_gap(rng))
            for _ in range(400)]


def case_saturate(rng):
    blocks = []
    for _ in range(240):
        gap = 0 if rng.random() < 0.7 else draw_gap(rng)
        blocks.append(make_block(rng, int(rng.choice(K_LOG2_SIZES)), LOUD, gap))
    return blocks


def case_clear(rng, reset=0):
    # A cut at beat D lands on the clock after the last beat. The block after a
    # reset often starts on the first clock out of reset.
    blocks = []
    after_cut = False
    for index in range(400):
        gap = 0 if after_cut and rng.random() < 0.5 else draw_gap(rng)
        block = make_block(rng, int(rng.choice(K_LOG2_SIZES)), NORMAL, gap)
        after_cut = index > 3 and rng.random() < 0.12
        if after_cut:
            size = 1 << (block.k_log2 - 1)
            block.reset = reset
            if gap > 0 and rng.random() < 0.4:
                block.clear_gap = int(rng.integers(0, gap))
            else:
                block.clear_beat = int(rng.integers(0, size + 1))
        blocks.append(block)
    return blocks


def case_reset(rng):
    return case_clear(rng, reset=1)


CASES = {
    "sizes": case_sizes,
    "changes": case_changes,
    "gaps": case_gaps,
    "saturate": case_saturate,
    "clear": case_clear,
    "reset": case_reset,
}


# FLOAT CHECK

def float_check(blocks):
    worst_fwd = 0.0
    worst_trip = {k_log2: 0.0 for k_log2 in K_LOG2_SIZES}
    failures = []
    for index, block in enumerate(blocks):
        size = 1 << block.k_log2
        f_re, f_im, clipped = fft_fixed(block.re, block.im, inverse=False)
        if clipped:
            continue
        peak = max(np.max(np.abs(block.re)), np.max(np.abs(block.im))) / FULL_SCALE
        exact = np.fft.fft(block.re + 1j * block.im) / size
        error = max(np.max(np.abs(f_re - exact.real)), np.max(np.abs(f_im - exact.imag)))
        worst_fwd = max(worst_fwd, error)
        if error > forward_limit(peak):
            failures.append(f"block {index}: forward error {error:.2f} LSB")
        b_re, b_im, clipped = fft_fixed(f_re, f_im, inverse=True)
        if clipped:
            continue
        trip = max(np.max(np.abs(b_re - block.re)), np.max(np.abs(b_im - block.im)))
        worst_trip[block.k_log2] = max(worst_trip[block.k_log2], trip)
        if trip > round_trip_limit(size, peak):
            failures.append(f"block {index}: round trip error {trip} LSB at K={size}")
    return worst_fwd, worst_trip, failures


# FILES

def pairs(re, im):
    half = len(re) // 2
    return [(re[p], im[p], re[p + half], im[p + half]) for p in range(half)]


def write_files(blocks, out):
    with open(os.path.join(out, "stim.txt"), "w") as stim, \
            open(os.path.join(out, "exp_fwd.txt"), "w") as fwd, \
            open(os.path.join(out, "exp_inv.txt"), "w") as inv:
        beats = sum(1 << (block.k_log2 - 1) for block in blocks)
        stim.write(f"{len(blocks)} {beats}\n")
        for block in blocks:
            stim.write(f"{block.gap} {block.clear_gap} {block.k_log2} {block.side} "
                       f"{block.clear_beat} {block.reset}\n")
            for beat in pairs(block.re, block.im):
                stim.write("%d %d %d %d\n" % beat)
            for inverse, handle in ((False, fwd), (True, inv)):
                x_re, x_im, _ = fft_fixed(block.re, block.im, inverse)
                for beat in pairs(x_re, x_im):
                    handle.write("%d %d %d %d\n" % beat)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--case", choices=sorted(CASES), required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    blocks = CASES[args.case](rng)
    worst_fwd, worst_trip, failures = float_check(blocks)
    clipped = [sum(1 for block in blocks if fft_fixed(block.re, block.im, inverse)[2])
               for inverse in (False, True)]
    print(f"{len(blocks)} blocks, {clipped[0]} saturate forward, {clipped[1]} inverse")
    print(f"float check: forward error {worst_fwd:.3f} LSB, round trip "
          + ", ".join(f"K={1 << k}: {worst_trip[k]:.0f}" for k in K_LOG2_SIZES) + " LSB")
    for line in failures[:10]:
        print("float check failed:", line)
    os.makedirs(args.out, exist_ok=True)
    write_files(blocks, args.out)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
import argparse
import os
import random
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import sgr  # noqa: E402

DP_W = 20
LANES = 4
BUF_WORDS = 96  # words of one chain in a buffer: ceil(N/4) K/4, largest over legal training modes


def hexw(value, width=DP_W):
    return format(value & ((1 << width) - 1), "x")


def fits(n, k_log2):
    return (n + 3) // 4 * (1 << k_log2) // 4 <= BUF_WORDS


# Segments of traffic. A segment starts a new generation unless "same" is set.
# pace is (take, read) probability per clock for the array model; p is the
# snapshot period, so a frame lasts K/2 P clocks; en lists (frame, beat, value)
# changes of CTRL.TRAIN_EN; clear is (frame, beat) of a soft reset.
CASES = {
    "select": [
        dict(n=4, k_log2=4, p=2, r=1, train=1, frames=12, pace=(0.5, 0.9)),
        dict(n=4, k_log2=4, p=2, r=3, train=1, frames=14, pace=(0.5, 0.9)),
        dict(n=5, k_log2=5, p=4, r=3, train=0, frames=5, pace=(0.5, 0.9)),
        dict(n=2, k_log2=4, p=1, r=4096, train=1, frames=12, pace=(0.5, 0.9)),
        dict(n=8, k_log2=5, p=2, r=1, train=1, frames=10, pace=(0.6, 1.0),
             en=[(2, 5, 0), (4, 0, 1), (6, 3, 0), (6, 20, 1), (8, 0, 0)]),
        dict(n=3, k_log2=6, p=1, r=2, train=1, frames=8, pace=(0.6, 1.0), same=True),
    ],
    "release": [
        dict(n=6, k_log2=5, p=2, r=1, train=1, frames=16, pace=(0.2, 0.5)),
        dict(n=11, k_log2=7, p=3, r=1, train=1, frames=6, pace=(0.3, 0.4)),
        dict(n=2, k_log2=4, p=1, r=1, train=1, frames=40, pace=(0.1, 0.3)),
        dict(n=9, k_log2=6, p=3, r=2, train=1, frames=10, pace=(0.9, 1.0)),
        dict(n=16, k_log2=5, p=4, r=1, train=1, frames=10, pace=(0.05, 0.2)),
    ],
    "gen": [
        dict(n=4, k_log2=5, p=1, r=1, train=1, frames=8, pace=(0.05, 0.3)),
        dict(n=7, k_log2=4, p=2, r=1, train=1, frames=8, pace=(0.05, 0.3)),
        dict(n=7, k_log2=4, p=2, r=2, train=1, frames=9, pace=(0.3, 0.6), same=True,
             clear=(5, 11)),
        dict(n=12, k_log2=6, p=3, r=1, train=1, frames=4, pace=(0.1, 0.5)),
        dict(n=16, k_log2=7, p=4, r=1, train=1, frames=3, pace=(0.1, 0.5)),
        dict(n=5, k_log2=4, p=2, r=1, train=1, frames=10, pace=(0.02, 0.2), clear=(3, 12)),
        dict(n=4, k_log2=5, p=1, r=1, train=1, frames=6, pace=(0.5, 1.0)),
    ],
    "change": [
        dict(n=2, k_log2=4, p=1, r=4, train=1, frames=5, pace=(0.9, 1.0)),
        dict(n=4, k_log2=4, p=1, r=1, train=0, frames=4, pace=(0.3, 0.6)),
        dict(n=4, k_log2=4, p=1, r=1, train=1, frames=3, pace=(0.3, 0.6)),
        dict(n=6, k_log2=5, p=2, r=1, train=0, frames=8, pace=(0.3, 0.6)),
        dict(n=3, k_log2=4, p=1, r=2, train=1, frames=4, pace=(0.5, 0.9)),
        dict(n=4, k_log2=4, p=1, r=1, train=1, frames=2, pace=(0.02, 0.2), same=True),
        dict(n=7, k_log2=4, p=2, r=1, train=1, frames=10, pace=(0.3, 0.8), en=[(0, 0, 0)]),
        dict(n=8, k_log2=5, p=2, r=1, train=1, frames=3, pace=(0.5, 0.9), en=[(0, 0, 1)]),
        dict(n=2, k_log2=4, p=1, r=1, train=1, frames=2, pace=(0.05, 0.3), clear=(1, 3)),
        dict(n=5, k_log2=4, p=2, r=1, train=0, frames=4, pace=(0.5, 0.9)),
    ],
    "drop": [
        dict(n=4, k_log2=4, p=12, r=1, train=1, frames=3, pace=(0.05, 0.3)),
        dict(n=6, k_log2=4, p=14, r=1, train=1, frames=2, pace=(0.05, 0.3)),
        dict(n=5, k_log2=4, p=12, r=1, train=1, frames=3, pace=(0.1, 0.5)),
        dict(n=4, k_log2=4, p=14, r=1, train=1, frames=2, pace=(0.05, 0.3)),
        dict(n=6, k_log2=4, p=12, r=1, train=1, frames=3, pace=(0.02, 0.2)),
        dict(n=5, k_log2=4, p=14, r=1, train=1, frames=2, pace=(0.05, 0.3)),
        dict(n=4, k_log2=4, p=12, r=1, train=1, frames=3, pace=(0.1, 0.4)),
    ],
    "hold": [
        dict(n=4, k_log2=4, p=2, r=1, train=1, frames=60, pace=(0.5, 0.9)),
        dict(n=8, k_log2=5, p=2, r=2, train=1, frames=40, pace=(0.6, 1.0)),
        dict(n=16, k_log2=6, p=4, r=1, train=1, frames=16, pace=(0.8, 1.0)),
    ],
    "full": [
        dict(n=16, k_log2=6, p=4, r=1, train=1, frames=24, pace=(0.8, 1.0)),
        dict(n=16, k_log2=6, p=4, r=6, train=1, frames=30, pace=(0.8, 1.0), same=True),
    ],
}


def draw(rng, edge=0.05):
    top = 1 << (DP_W - 1)
    if rng.random() < edge:
        return rng.choice([-top, top - 1])
    return rng.randrange(-top, top) >> rng.randint(0, 16)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", choices=sorted(CASES), required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)

    stim = []
    rows = []
    gen = 0
    frame_id = 0
    started = False
    last_gen = None
    count = 0
    enable = 1
    selected = 0
    stim.append("E 1")
    stim += ["I"] * 8
    for segment in CASES[args.case]:
        n, k_log2, period = segment["n"], segment["k_log2"], segment["p"]
        if not segment.get("same"):
            gen ^= 1
        stim.append(f"M {gen} {n} {k_log2} {segment['r']} {segment['train']}")
        stim.append("A {:.3f} {:.3f}".format(*segment["pace"]))
        half = 1 << (k_log2 - 1)
        slots = (n + 3) // 4
        spare = max(0, half * period - slots * half)
        toggles = {(f, b): v for f, b, v in segment.get("en", [])}
        clear = segment.get("clear")
        for frame in range(segment["frames"]):
            if not started or gen != last_gen:
                count = 0
            started, last_gen = True, gen
            x = [[(draw(rng), draw(rng)) for _ in range(1 << k_log2)] for _ in range(slots * 4)]
            beat = 0
            cut = False
            sel = None
            for slot in range(slots):
                lane_en = sum(1 << lane for lane in range(4) if 4 * slot + lane < n)
                gap = spare // slots
                if spare and rng.random() < 0.5:
                    gap = rng.randint(0, 2 * gap)
                stim += ["I"] * gap
                for p in range(half):
                    if (frame, beat) in toggles:
                        enable = toggles[(frame, beat)]
                        stim.append(f"E {enable}")
                    if clear == (frame, beat):
                        stim.append("X")
                        started = False
                        cut = True
                        break
                    if sel is None:
                        sel = int(count % segment["r"] == 0 and segment["train"] == 1
                                  and enable == 1 and fits(n, k_log2))
                        count += 1
                    words = []
                    for lane in range(4):
                        for side in range(2):
                            re, im = x[4 * slot + lane][p + side * half]
                            words += [hexw(re), hexw(im)]
                    stim.append(f"B {frame_id} {int(p == 0)} {int(slot == 0)} {gen} {slot} "
                                f"{lane_en:x} {sel} " + " ".join(words))
                    beat += 1
                if cut:
                    break
            if sel and not cut:
                selected += 1
                for k in range(1 << k_log2):
                    row = [x[e][k] for e in range(n)]
                    values = " ".join(f"{hexw(re)} {hexw(im)}" for re, im in row)
                    rows.append(f"R {frame_id} {k} {n} {sgr.row_energy(row):x} {values}")
            frame_id += 1
    stim.append("A 0.900 1.000")
    stim += ["I"] * 40
    with open(os.path.join(args.out, "stim.txt"), "w") as handle:
        handle.write("\n".join(stim) + "\n")
    with open(os.path.join(args.out, "rows.txt"), "w") as handle:
        handle.write("\n".join(rows) + "\n")
    print(f"{frame_id} frames, {selected} selected, {len(stim)} stimulus lines")


if __name__ == "__main__":
    main()

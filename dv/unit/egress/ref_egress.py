#!/usr/bin/env python3
import argparse
import os

import numpy as np

LANES = 4
BEAMS = 8


def lane_word(values, beams, lane):
    """tdata, tkeep and presence of lane e for one sample; values holds (I, Q) per beam."""
    def pack(beam):
        re, im = values[beam]
        return ((im & 0xFFFF) << 16) | (re & 0xFFFF)
    upper = lane + LANES < beams
    data = pack(lane) | ((pack(lane + LANES) if upper else 0) << 32)
    keep = 0xF | (0xF0 if upper else 0)
    return data, keep


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--period", type=int, choices=[1, 2], required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    # Segments of (beams, k_log2, frames); the generation flips at each.
    segments = [(8, 7, 6), (5, 4, 40), (3, 5, 16), (1, 6, 8), (4, 7, 6), (6, 4, 40),
                (2, 5, 16), (7, 7, 8), (8, 4, 60)]
    samples = []
    cycle = 20
    phases = []
    for index, (beams, k_log2, frames) in enumerate(segments):
        hop = 1 << (k_log2 - 1)
        gen = index % 2
        start = cycle
        for frame in range(frames):
            for n in range(hop):
                values = [(int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768)))
                          if beam < beams else (0, 0) for beam in range(BEAMS)]
                samples.append((cycle, gen, int(n == 0), beams, values))
                cycle += 1
            if args.period == 2:
                cycle += hop
        # Sink behaviour for this segment, placed from its first sample.
        if index == 0:
            phases.append(f"S {start + 40} 50 15 0")
        elif index == 1:
            phases.append(f"S {start + 100} 200 1 1")
        elif index == 2:
            phases.append(f"H {start + 2}")
        elif index == 3:
            phases.append(f"C {start + 200}")
        elif index == 4 and args.period == 2:
            phases.append(f"S {start + 10} 120 15 0")
        elif index == 5 and args.period == 2:
            phases.append(f"J {start} {cycle - start}")
        elif index == 6:
            phases.append(f"S {start + 5} 300 2 1")
        elif index == 7 and args.period == 1:
            phases.append(f"S {start + 20} 60 15 0")
        elif index == 8 and args.period == 2:
            phases.append(f"S {start + 13} 120 15 0")
        # Idle time between segments lets a backlog drain, as around a mode change.
        cycle += 400

    with open(os.path.join(args.out, "samples.txt"), "w") as handle:
        for at, gen, sof, beams, values in samples:
            flat = " ".join(f"{re} {im}" for re, im in values)
            handle.write(f"{at} {gen} {sof} {beams} {flat}\n")
    for lane in range(LANES):
        with open(os.path.join(args.out, f"lane{lane}.txt"), "w") as handle:
            for index, (_, _, sof, beams, values) in enumerate(samples):
                if lane < beams:
                    data, keep = lane_word(values, beams, lane)
                    handle.write(f"{index} {data >> 32:08x} {data & 0xFFFFFFFF:08x} {keep:02x} {sof}\n")
    with open(os.path.join(args.out, "phases.txt"), "w") as handle:
        handle.write("\n".join(phases) + f"\nE {cycle + 200}\n")


if __name__ == "__main__":
    main()

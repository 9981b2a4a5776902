#!/usr/bin/env python3
"""Vectors for a host commit whose frame the testbench has to find.

The scenario runs once per candidate frame of one commit. host.txt and the input
come from the real frame, the nominal output from the earliest candidate, and
switch.txt lists every candidate's output over the beats where they differ.
"""

import argparse
import copy
import json
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import vectors  # noqa: E402

LANES = 4


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scenario", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--commit", type=int, default=0, help="index into the scenario's commits")
    parser.add_argument("--before", type=int, default=2, help="candidates ahead of the real frame")
    parser.add_argument("--after", type=int, default=2, help="candidates after the real frame")
    args = parser.parse_args()
    with open(args.scenario) as handle:
        spec = json.load(handle)

    real = spec["commits"][args.commit]["frame"]
    frames = list(range(real - args.before, real + args.after + 1))
    runs = []
    for frame in frames:
        variant = copy.deepcopy(spec)
        variant["commits"][args.commit]["frame"] = frame
        scenario = vectors.Scenario(variant)
        scenario.run()
        runs.append(scenario)

    # The nominal stream is deliberately not the real one.
    candidates = [run.tx for run in runs]
    truth = runs[args.before]
    truth.tx = candidates[0]
    truth.write(args.out)

    lines = [f"SWITCH 0 {frames[0]} {len(frames)}"]
    for lane in range(LANES):
        streams = [tx[lane] for tx in candidates]
        if len({len(stream) for stream in streams}) != 1:
            raise ValueError(f"candidates give tx{lane} streams of different lengths")
        differ = [index for index in range(len(streams[0]))
                  if len({stream[index] for stream in streams}) > 1]
        if not differ:
            continue
        first, last = differ[0], differ[-1]
        lines.append(f"REGION {lane} {first} {last - first + 1}")
        for variant, stream in enumerate(streams):
            path = os.path.join(args.out, f"sw0_{variant}_tx{lane}.txt")
            with open(path, "w") as handle:
                handle.write("\n".join(stream[first:last + 1]) + "\n")
    with open(os.path.join(args.out, "switch.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{os.path.basename(args.scenario)}: commit at frame {real}, candidates {frames[0]} to "
          f"{frames[-1]}")


if __name__ == "__main__":
    main()

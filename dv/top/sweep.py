#!/usr/bin/env python3
import argparse
import concurrent.futures
import json
import os
import sys
import tomllib

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv"))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import ib_model as im  # noqa: E402

FRAMES = 20  # frames of every mode
PREPARE_AT = 17  # local frame at which the next mode is prepared
PARTS = 8  # runs of make sweep
SEED = 2027


# MODES
def smallest_p(n, m):
    return max((n + 3) // 4, -(-2 * n * m // 32))


def legal_modes():
    modes = []
    for k in (16, 32, 64, 128):
        for n in range(2, 17):
            for m in range(1, 9):
                mode = im.Mode(n=n, klog=k.bit_length() - 1, m=m, p=smallest_p(n, m))
                if im.legality(mode) == 0:
                    modes.append((n, k, m))
    return modes


def hard(mode):
    """Modes whose engine words span about two bins."""
    n, k, m = mode
    return m == 1 and ((n == 11 and k >= 64) or 13 <= n <= 15)


def ci_slice(modes):
    """Every hard mode, each entered from and left for a mode with small frames."""
    rng = np.random.default_rng(SEED)
    small = [mode for mode in modes if mode[1] == 16 and not hard(mode)]
    order = []
    for mode in sorted((mode for mode in modes if hard(mode)), key=lambda item: (-item[1], item[0])):
        order.append(mode)
        order.append(small[int(rng.integers(len(small)))])
    return order


def rest_parts(modes):
    ci = set(ci_slice(modes))
    rest = [mode for mode in modes if mode not in ci]
    rng = np.random.default_rng(SEED + 1)
    rest = [rest[index] for index in rng.permutation(len(rest))]
    return [rest[part::PARTS] for part in range(PARTS)]


# Modes the smallest P never gives: long periods, R above 1 and training.
# A segment keeps the full FRAMES, because a change stays in flight until the
# new mode's first output sample and the next PREPARE waits for that. So a P
# of 4096 costs 20 x K/2 x 4096 clocks and runs at K = 16 only.
# Fields are N, K, M, P, R and TRAIN.
EDGE_PARTS = {
    "period_a": [
        (2, 16, 1, 3, 2, 0),
        (2, 16, 1, 4096, 2, 0),
        (3, 16, 2, 3, 1, 0),
        (3, 16, 2, 4096, 1, 0),
        (4, 16, 3, 3, 4096, 0),
        (4, 16, 3, 4096, 4096, 0),
        (5, 16, 4, 4, 1, 0),
        (5, 16, 4, 4096, 1, 0),
        (6, 16, 4, 5, 1, 0),
        (6, 16, 5, 4096, 1, 0),
        (7, 16, 4, 8, 1, 0),
        (7, 16, 6, 4096, 1, 0),
        (8, 16, 2, 16, 1, 0),
        (8, 16, 7, 4096, 1, 0),
        (2, 16, 8, 5, 1, 0),
        (9, 16, 8, 4096, 1, 0),
    ],
    "period_b": [
        (13, 16, 1, 4, 1, 0),
        (10, 16, 1, 4096, 1, 0),
        (14, 16, 1, 4, 1, 0),
        (11, 16, 2, 4096, 1, 0),
        (15, 16, 1, 4, 1, 0),
        (12, 16, 3, 4096, 1, 0),
        (2, 32, 1, 17, 1, 0),
        (13, 16, 4, 4096, 1, 0),
        (3, 32, 4, 20, 3, 0),
        (14, 16, 5, 4096, 1, 0),
        (4, 64, 6, 33, 1, 0),
        (15, 16, 6, 4096, 1, 0),
        (5, 16, 7, 100, 1, 0),
        (6, 32, 8, 17, 1, 0),
        (7, 64, 1, 24, 1, 0),
        (8, 16, 4, 40, 1, 0),
        (9, 32, 6, 19, 1, 0),
        (10, 16, 7, 25, 1, 0),
        (11, 32, 8, 17, 1, 0),
        (12, 16, 1, 64, 1, 0),
        (13, 32, 4, 18, 1, 0),
        (14, 16, 6, 30, 1, 0),
        (15, 16, 7, 21, 1, 0),
        (16, 16, 8, 17, 1, 0),
        (16, 16, 8, 4096, 1, 0),
    ],
    "train": [
        (10, 128, 3, 3, 6, 1),
        (13, 32, 4, 4, 6, 1),
        (14, 64, 2, 4, 6, 1),
        (15, 64, 1, 4, 6, 1),
        (4, 16, 2, 1, 4096, 1),
        (10, 64, 1, 3, 6, 1),
    ],
}
EDGE_FRAMES = 3  # frames of the last segment of an edge part


def part_modes(name):
    modes = legal_modes()
    if name == "ci":
        return ci_slice(modes)
    if name in EDGE_PARTS:
        return EDGE_PARTS[name]
    return rest_parts(modes)[int(name) - 1]


def part_seed(name):
    if name == "ci":
        return SEED
    if name in EDGE_PARTS:
        return SEED + PARTS + 1 + list(EDGE_PARTS).index(name)
    return SEED + int(name)


def scenario(order, seed):
    segments = []
    first = 0
    for index, mode in enumerate(order):
        n, k, m = mode[:3]
        p, r, train = mode[3:] if len(mode) > 3 else (smallest_p(n, m), 1, 0)
        frames = EDGE_FRAMES if len(mode) > 3 and index == len(order) - 1 else FRAMES
        seg = {"n": n, "k": k, "m": m, "p": p, "frames": frames,
               "weights": "random", "cal": "random", "signal": {"kind": "noise", "rms": 0.12}}
        if r != 1 or train:
            seg.update(r=r, train=train)
        if index > 0:
            seg["prepare_at"] = first - FRAMES + PREPARE_AT
        segments.append(seg)
        first += frames
    spec = {"seed": seed, "sink": "full", "segments": segments}
    if any(seg.get("train") for seg in segments):
        bins = segments[-1]["k"]
        spec["state_readback"] = {"bins": [0, bins // 2 - 1, bins - 1]}
    return spec


# RUNS OF MAKE SWEEP
def run_parts(args):
    import run

    with open(os.path.join(HERE, "sweep.toml"), "rb") as handle:
        tests = tomllib.load(handle)["test"]
    if args.names:
        tests = [test for test in tests if test["name"] in args.names]
    for test in tests:
        test["dir"] = HERE
    run.COVERAGE = args.coverage
    build = os.path.abspath(args.build)
    passed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.j) as pool:
        jobs = [pool.submit(run.one, test, args.python, build) for test in tests]
        for job in concurrent.futures.as_completed(jobs):
            test, verdict = job.result()
            note = ""
            if test.get("known_issue") and verdict != "PASS":
                known += 1
                note = " (known issue, not counted)"
            elif verdict == "PASS":
                passed += 1
            else:
                failed += 1
            print(f"{verdict:28s} {test['name']}{note}", flush=True)
    print(f"known issues failing: {known}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not tests else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    make = sub.add_parser("scenario")
    make.add_argument("--part", required=True, help="ci, 1 to the number of parts, or a name of EDGE_PARTS")
    make.add_argument("--out", required=True)
    runs = sub.add_parser("run")
    runs.add_argument("names", nargs="*")
    runs.add_argument("--python", default=sys.executable)
    runs.add_argument("--build", default=os.path.join(ROOT, "build", "sweep"))
    runs.add_argument("-j", type=int, default=2)
    runs.add_argument("--coverage", action="store_true", help="run on the coverage build")
    args = parser.parse_args()
    if args.command == "run":
        return run_parts(args)
    order = part_modes(args.part)
    seed = part_seed(args.part)
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as handle:
        json.dump(scenario(order, seed), handle, indent=1)
    print(f"sweep part {args.part}: {len(order)} modes, {len(order) - 1} mode changes")
    return 0


if __name__ == "__main__":
    sys.exit(main())

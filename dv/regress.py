#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import run  # noqa: E402

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "model"))
from random_scenario import VERSION  # noqa: E402

TOP_FILES = ["dv/top/ib_top_if.sv", "dv/top/ib_top_tb_pkg.sv", "dv/top/ib_axi_mem.sv", "dv/top/tb_top.sv"]
REDUCED_EVERY = 4  # seeds divisible by this run on the IB_REDUCED build


def reduced(seed):
    return seed % REDUCED_EVERY == 0


def name(seed):
    return f"regress_reduced_{seed}" if reduced(seed) else f"regress_{seed}"


def entry(seed):
    return {
        "name": name(seed),
        "top": "tb_top",
        "filelists": ["rtl/ib_top.f", "rtl/ib_chk.f"],
        "files": TOP_FILES,
        "vflags": ["--timescale", "1ns/1ps"] + (["+define+IB_REDUCED"] if reduced(seed) else []),
        "gen": [f"dv/model/random_scenario.py --seed {seed} --version {VERSION} --out {{build}}"
                + (" --reduced" if reduced(seed) else "")],
        "plusargs": [f"+seed={seed}"],
        "timeout": 900,
        "dir": os.path.join(run.ROOT, "dv", "top"),
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=4, help="new seeds to draw")
    parser.add_argument("--seeds", type=int, nargs="*", default=[], help="run these seeds as well")
    parser.add_argument("--python", default=sys.executable)
    parser.add_argument("--build", default=os.path.join(run.ROOT, "build", "tests"))
    parser.add_argument("-j", type=int, default=2)
    args = parser.parse_args()
    draw = random.SystemRandom()
    seeds = list(args.seeds) + [draw.randrange(1, 1 << 31) for _ in range(args.count)]
    build = os.path.abspath(args.build)
    print("seeds " + " ".join(str(seed) for seed in seeds), flush=True)
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.j) as pool:
        jobs = {pool.submit(run.one, entry(seed), args.python, build): seed for seed in seeds}
        for job in concurrent.futures.as_completed(jobs):
            _, verdict = job.result()
            failed += verdict != "PASS"
            log = os.path.join(build, name(jobs[job]), "run.log")
            print(f"SEED {jobs[job]:<11d} {verdict:28s} {log}", flush=True)
    print(f"{len(seeds) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

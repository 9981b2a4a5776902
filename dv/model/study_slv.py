#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import mvdr  # noqa: E402
import sgr  # noqa: E402

SINR_LOSS_DB = 0.5
RESIDUAL_DB = 1.0
GAIN_DB = 0.05
LAMBDA = 0xFF00
EPS = 0x0010
FLOOR = 0x0001
STATE_ENTRIES_MAX = 8704
ELEMENTS = (2, 4, 8, 16)
BINS = (16, 32, 64, 128)


def trains(elements, bins):
    return bins * elements * (elements + 1) // 2 <= STATE_ENTRIES_MAX


def train(scene):
    state = sgr.TrainState(scene.elements, scene.bins)
    for frame in range(scene.ints.shape[0]):
        for k in range(scene.bins):
            state.train_row(k, scene.bin_ints(k, frame), LAMBDA)
    return state


def factor_weights(scene, state, eps, floor):
    """Float64 solve of the trained fixed-point factor, with the loading taken from its trace."""
    factors = [state.covariance(k) for k in range(scene.bins)]
    traces = [state.t[k] * 2.0 ** state.e[k] for k in range(scene.bins)]
    return mvdr.weights_from_factor(factors, traces, scene.steering, eps, floor)


def solver_weights(scene, state, eps, floor):
    """Bit-exact weights of the steering generator and solver models, or None before they exist."""
    try:
        import slv
        import stg
    except ImportError:
        return None
    fc_fs = int(round(scene.fc_fs * (1 << mvdr.FCFS_FRAC)))
    delays = [int(round(tau * (1 << mvdr.DELAY_FRAC))) for tau in scene.look]
    a = stg.steering_table(delays, fc_fs, scene.bins)
    w = slv.solve_bins(state, a, eps, floor)
    return mvdr.weights_of_ints(w)


def figures(w, scene):
    return (mvdr.sinr_db(w, scene), mvdr.residual_db(w, scene),
            float(np.max(np.abs(mvdr.gain_db(w, scene.steering)))))


def run(elements, bins, frames, eps, floor, seed):
    scene = mvdr.Scene(elements, bins, frames=frames, seed=seed)
    rows = [scene.bin_rows(k) for k in range(bins)]
    reference = figures(mvdr.weights(rows, LAMBDA / 65536, scene.steering, eps, floor), scene)
    state = train(scene)
    factor = factor_weights(scene, state, eps, floor)
    results = {"float64": reference, "factor": figures(factor, scene),
               "factor rounded": figures(mvdr.weights_of_ints(mvdr.quantize_weights(factor)), scene)}
    solved = solver_weights(scene, state, eps, floor)
    if solved is not None:
        results["solver"] = figures(solved, scene)
    return results


def verdict(reference, got):
    loss = reference[0] - got[0]
    residual = got[1] - reference[1]
    ok = loss <= SINR_LOSS_DB and abs(residual) <= RESIDUAL_DB and got[2] <= GAIN_DB
    return loss, residual, ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--elements", type=int, nargs="+", default=list(ELEMENTS))
    parser.add_argument("--bins", type=int, nargs="+", default=list(BINS))
    parser.add_argument("--frames", type=int, default=200)
    parser.add_argument("--eps", type=lambda text: int(text, 0), default=EPS)
    parser.add_argument("--floor", type=lambda text: int(text, 0), default=FLOOR)
    parser.add_argument("--seed", type=int, default=2)
    args = parser.parse_args()

    print(f"LAMBDA {LAMBDA:#06x}, EPS {args.eps:#06x}, S_FLOOR {args.floor:#06x}, {args.frames - 16} rows a bin")
    print(f"{'N':>3} {'K':>4}  {'weights':15s} {'SINR':>8} {'loss':>7} {'resid':>8} {'diff':>7} "
          f"{'|w^H a|':>8}  result")
    failed = []
    missing = False
    for elements in args.elements:
        for bins in args.bins:
            if not trains(elements, bins):
                print(f"{elements:3d} {bins:4d}  not run: K N (N+1)/2 exceeds the state store (rule 9)")
                continue
            results = run(elements, bins, args.frames, args.eps, args.floor, args.seed)
            reference = results["float64"]
            print(f"{elements:3d} {bins:4d}  {'float64':15s} {reference[0]:8.2f} {'':7s} {reference[1]:8.2f} "
                  f"{'':7s} {reference[2]:8.1e}")
            for name, got in results.items():
                if name == "float64":
                    continue
                loss, residual, ok = verdict(reference, got)
                print(f"{'':9s} {name:15s} {got[0]:8.2f} {loss:7.3f} {got[1]:8.2f} {residual:7.3f} "
                      f"{got[2]:8.1e}  {'pass' if ok else 'FAIL'}", flush=True)
                if not ok:
                    failed.append((elements, bins, name))
            if "solver" not in results:
                missing = True

    if missing:
        print("bit-exact solver not run: slv.py or stg.py is missing")
    for elements, bins, name in failed:
        print(f"FAIL N = {elements} K = {bins} {name}")
    return 1 if failed or missing else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
import argparse
import multiprocessing
import os
import sys
from dataclasses import replace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import mvdr  # noqa: E402
import scan  # noqa: E402
import sgr  # noqa: E402
import slv  # noqa: E402
import stg  # noqa: E402
from study_slv import (EPS, FLOOR, GAIN_DB, LAMBDA, RESIDUAL_DB, SINR_LOSS_DB, figures,  # noqa: E402
                       trains)

PEAK_DEG = 1.0  # one step of the thesis scan grid
U_INT = sgr.SGR_U_W - sgr.SGR_U_FRAC
TRAINING = ("x", "u", "d", "man", "rcp")

# BLOCKS, FROM THE PACKAGE WIDTH DOWN
LOWEST = {"x": 14, "u": 12, "d": 20, "man": 6, "rcp": 6, "load": 6, "solve": 12, "v": 14, "norm": 6,
          "s": 6, "p": 6}


def sweep_widths(block):
    return list(range(getattr(sgr.SPEC, block), LOWEST[block] - 1, -1))


SWEEPS = {block: sweep_widths(block) for block in ("d", "man", "rcp", "u", "x", "load", "solve", "v", "norm",
                                                  "s", "p")}
SWEEP_MODES = [(n, 16) for n in (2, 4, 8, 16)]
CHECK_MODES = [(n, k) for n in (2, 4, 8, 16) for k in (16, 32, 64, 128) if trains(n, k)]
CAPON_SEEDS = (1, 2, 3)
FEW_ROWS = [(8, rows) for rows in (1, 3, 5, 7)] + [(16, rows) for rows in (3, 9, 15)]
RANDOM_FACTORS = [(2, 16), (5, 32), (11, 16), (16, 16)]
WEIGHT_ERROR_LSB = 1.0


def widths_of(block, width, base):
    if block == "u":
        return replace(base, u=width, u_frac=width - U_INT, copy_u=width, copy_u_frac=width - U_INT)
    if block == "solve":
        return replace(base, solve=width, solve_frac=width - (sgr.SGR_X_W - sgr.DP_FRAC))
    if block == "v":
        return replace(base, v=width, v_frac=width - (sgr.SLV_V_W - sgr.SLV_V_FRAC))
    if block == "d":
        return replace(base, d=width, head=width - 2)
    return replace(base, **{block: width})


def training_key(widths):
    return tuple(getattr(widths, name) for name in ("x", "u", "u_frac", "d", "head", "man", "rcp"))


# SCENES
class Beamforming:
    """One mode of the beamforming scene with its float64 figures."""

    def __init__(self, elements, bins, frames):
        self.scene = mvdr.Scene(elements, bins, frames=frames)
        rows = [self.scene.bin_rows(k) for k in range(bins)]
        self.reference = figures(mvdr.weights(rows, LAMBDA / 65536, self.scene.steering, EPS, FLOOR),
                                 self.scene)
        fc_fs = int(round(self.scene.fc_fs * (1 << mvdr.FCFS_FRAC)))
        delays = [int(round(tau * (1 << mvdr.DELAY_FRAC))) for tau in self.scene.look]
        self.steering = stg.steering_table(delays, fc_fs, bins)
        self.states = {}

    def state(self, widths):
        key = training_key(widths)
        if key not in self.states:
            scene = self.scene
            state = sgr.TrainState(scene.elements, scene.bins, widths)
            for frame in range(scene.ints.shape[0]):
                for k in range(scene.bins):
                    state.train_row(k, scene.bin_ints(k, frame), LAMBDA)
            self.states = {key: state}
        return self.states[key]

    def measure(self, widths):
        """SINR loss, residual difference and largest |w^H a| in dB."""
        w = slv.solve_bins(self.state(widths), self.steering, EPS, FLOOR, widths)
        got = figures(mvdr.weights_of_ints(w), self.scene)
        return self.reference[0] - got[0], got[1] - self.reference[1], got[2]


class Capon:
    """Thesis scenario: the source bin only, against the float64 spectrum of the same rows."""

    def __init__(self, seed):
        import fixed
        import proto
        self.scenario = sc = mvdr.thesis_scenario(seed)
        h, _ = proto.load(mvdr.CASES, sc.k)
        cal = np.zeros((sc.n, sc.k, 2), dtype=np.int64)
        cal[..., 0] = 1 << 14
        ints = fixed.front(sc.samples, sc.frames, h, cal)[:, :, sc.bin]
        self.rows = [[tuple(int(part) for part in ints[f, n]) for n in range(sc.n)] for f in range(sc.frames)]
        exact = mvdr.thesis_reference(sc, ints[..., 0] + 1j * ints[..., 1], EPS, FLOOR)
        self.expected = mvdr.peak_angles(sc, exact)
        self.steering = scan.steering_rows(sc.delays, sc.fc_fs, sc.k)

    def measure(self, widths):
        """Largest distance in degrees between the peaks and the float64 peaks."""
        sc = self.scenario
        state = sgr.TrainState(sc.n, sc.k, widths)
        for row in self.rows:
            state.train_row(sc.bin, row, sc.lam)
        words = [scan.binary32(r, exp, zero) for r, zero, exp in
                 scan.bin_results(state, sc.bin, self.steering, EPS, FLOOR, widths)]
        found = mvdr.peak_angles(sc, scan.as_float(words).astype(float))
        if len(found) < len(self.expected):
            return float("inf")
        return max(abs(one - other) for one, other in zip(found, self.expected))


class Study:
    def __init__(self, modes, frames):
        self.beamforming = {mode: Beamforming(*mode, frames) for mode in modes}
        self.capon = [Capon(seed) for seed in CAPON_SEEDS]
        self.errors = {}

    def measure(self, widths, every_eps=False):
        worst = [-np.inf, 0.0, 0.0, 0.0]
        for beam in self.beamforming.values():
            try:
                loss, residual, gain = beam.measure(widths)
            except (np.linalg.LinAlgError, ZeroDivisionError):
                loss, residual, gain = np.inf, np.inf, np.inf
            worst[0] = max(worst[0], loss)
            worst[1] = max(worst[1], abs(residual))
            worst[2] = max(worst[2], gain)
        worst[3] = max(capon.measure(widths) for capon in self.capon)
        # The scan result does not reach the weights.
        key = (replace(widths, p=sgr.SPEC.p), every_eps)
        if key not in self.errors:
            self.errors[key] = accuracy(*key)
        return tuple(worst) + (self.errors[key],)


# SOLVER ACCURACY
def weight_error(state, steering, eps, widths):
    """Largest weight error against float64 of the loaded stored factor, over each weight's tolerance."""
    from test_slv import float_weights, weight_errors
    want = float_weights(state, steering, eps, FLOOR)
    return float(np.max(weight_errors(slv.solve_bins(state, steering, eps, FLOOR, widths), want)))


def accuracy(widths, every_eps=True):
    """Largest weight error of the solver accuracy cases of test_slv.py: random factors of 3N rows,
    and bins with fewer random or scene rows than N. The sweeps take the random factors at one EPS."""
    from test_sgr import gaussian_row
    from test_slv import steering_ints
    epsilons = (0x0001, 0x0010, 0x0400) if every_eps else (0x0010,)
    cases = [(n, k, 3 * n, n * 31 + eps, eps, -40.0) for n, k in RANDOM_FACTORS for eps in epsilons]
    cases += [(n, 16, rows, rows, EPS, 10.0) for n, rows in FEW_ROWS]
    worst = 0.0
    for elements, bins, rows, seed, eps, angle in cases:
        rng = np.random.default_rng(seed)
        state = sgr.TrainState(elements, bins, widths)
        for k in range(bins):
            for _ in range(rows):
                state.train_row(k, gaussian_row(rng, elements, 3000.0), LAMBDA)
        worst = max(worst, weight_error(state, steering_ints(elements, bins, angle), eps, widths))
    for rows in (1, 3, 5, 7):
        scene = mvdr.Scene(8, 16, frames=16 + rows)
        state = sgr.TrainState(8, 16, widths)
        for frame in range(rows):
            for k in range(16):
                state.train_row(k, scene.bin_ints(k, frame), LAMBDA)
        for eps in (0x0010, 0x0400):
            worst = max(worst, weight_error(state, steering_ints(8, 16), eps, widths))
    return worst


def passes(result):
    loss, residual, gain, peak, error = result
    return (loss <= SINR_LOSS_DB and abs(residual) <= RESIDUAL_DB and gain <= GAIN_DB and peak <= PEAK_DEG
            and error <= WEIGHT_ERROR_LSB)


def show(label, result):
    verdict = "pass" if passes(result) else "FAIL"
    return f"{label:12s} {result[0]:8.3f} {result[1]:8.3f} {result[2]:9.4f} {result[3]:6.1f} {result[4]:7.2f}  {verdict}"


# WORKERS
STUDY = None


def start(modes, frames):
    global STUDY
    STUDY = Study(modes, frames)


def sweep_block(block):
    """Results of one block from its specified width down, two failures past the last pass."""
    out = []
    failures = 0
    for width in SWEEPS[block]:
        result = STUDY.measure(widths_of(block, width, sgr.SPEC))
        out.append((width, result))
        print(show(f"{block} {width}", result), flush=True)
        failures = failures + 1 if not passes(result) else 0
        if failures == 2:
            break
    return block, out


def narrowest(results):
    """Narrowest width at which it and every wider width pass."""
    best = None
    for width, result in results:
        if not passes(result):
            break
        best = width
    return best


# EXPONENT RANGE
def exponent_range(study):
    """Smallest and largest PE float exponent of every result, over the beamforming modes."""
    seen = [0, 0]

    def track(function):
        def wrapped(*args, **kwargs):
            result = function(*args, **kwargs)
            if result[0]:
                seen[0], seen[1] = min(seen[0], result[1]), max(seen[1], result[1])
            return result
        return wrapped

    names = ("pf_of", "pf_mul", "pf_add", "pf_rcp", "pf_sh")
    saved = {(module, name): getattr(module, name) for module in (sgr, slv) for name in names
             if hasattr(module, name)}
    for (module, name), function in saved.items():
        setattr(module, name, track(function))
    try:
        for beam in study.beamforming.values():
            beam.states = {}
            beam.measure(sgr.SPEC)
    finally:
        for (module, name), function in saved.items():
            setattr(module, name, function)
    return seen


def stored_exponents(widths=sgr.SPEC):
    """Range of a stored q = rcp(pf(d)) exponent over every nonzero d."""
    return 1 - widths.man - widths.d, 1 - widths.man


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--blocks", nargs="+", default=list(SWEEPS))
    parser.add_argument("--frames", type=int, default=200)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--check-only", action="store_true", help="only the package widths on every mode")
    args = parser.parse_args()

    header = f"{'':12s} {'SINR loss':>8s} {'resid':>8s} {'|w^H a|':>9s} {'peak':>6s} {'error':>7s}"
    print(f"LAMBDA {LAMBDA:#06x}, EPS {EPS:#06x}, S_FLOOR {FLOOR:#06x}, {args.frames - 16} rows a bin, "
          f"Capon seeds {CAPON_SEEDS}")
    print(f"limits: SINR loss {SINR_LOSS_DB} dB, residual {RESIDUAL_DB} dB, |w^H a| {GAIN_DB} dB, "
          f"peaks {PEAK_DEG} deg, solver weight error {WEIGHT_ERROR_LSB} of its tolerance")
    failed = False
    if not args.check_only:
        print(f"sweep modes (N, K): {SWEEP_MODES}")
        print(header, flush=True)
        with multiprocessing.Pool(args.jobs, start, (SWEEP_MODES, args.frames)) as pool:
            found = dict(pool.map(sweep_block, args.blocks, chunksize=1))
        print("narrowest passing:", {block: narrowest(found[block]) for block in args.blocks})
        study = Study(SWEEP_MODES[:0], args.frames)
        study.beamforming = {mode: Beamforming(*mode, args.frames) for mode in SWEEP_MODES}
        low, high = exponent_range(study)
        print(f"PE float exponents seen: {low} to {high}; stored q exponents {stored_exponents()}")

    print(f"package widths {sgr.SPEC}")
    print("check modes (N, K): every mode the state store trains, N in {2, 4, 8, 16}")
    print(f"{'N':>3s} {'K':>4s} {header}")
    start(CHECK_MODES[:0], args.frames)
    for mode in CHECK_MODES:
        STUDY.beamforming = {mode: Beamforming(*mode, args.frames)}
        result = STUDY.measure(sgr.SPEC, every_eps=True)
        print(f"{mode[0]:3d} {mode[1]:4d} {show('', result)}", flush=True)
        failed |= not passes(result)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
import argparse
import multiprocessing
import os
import sys
import time
from contextlib import contextmanager
from dataclasses import replace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import fixed  # noqa: E402
import mvdr  # noqa: E402
import reference  # noqa: E402
import sgr  # noqa: E402
import slv  # noqa: E402
import stg  # noqa: E402
from study_slv import GAIN_DB, RESIDUAL_DB, SINR_LOSS_DB, trains  # noqa: E402
from test_range import (EPS, FLOOR, few_rows_state, interferer_figures, line_steering,  # noqa: E402
                        near_look_state, solve_weights)
from test_slv import as_complex, float_weights, weight_errors  # noqa: E402

ERROR_LSB = 2.0  # times the tolerance of test_slv.py, to leave room for narrowed words
FRAMES = 96

# Every word has the package LSB and a range far beyond any value seen. The saturation
# widths differ from word to word, so that the recorder can tell the words apart.
WIDE = replace(sgr.SPEC, u=44, copy_u=45, solve=46, v=48)

# BLOCKS
# Integer bits count the sign.
BLOCKS = {
    "u": ("u", "u_frac"),
    "copy_u": ("copy_u", "copy_u_frac"),
    "solve": ("solve", "solve_frac"),
    "v": ("v", "v_frac"),
}
WORDS = {"u": ("stored u",), "copy_u": ("working copy u",), "solve": ("loading stream", "forward stream"),
         "v": ("v",)}
FINEST = {"u": sgr.SGR_U_FRAC, "copy_u": sgr.SGR_U_FRAC, "solve": sgr.DP_FRAC, "v": sgr.SLV_V_FRAC}


def integer_bits(widths, block):
    width, frac = BLOCKS[block]
    return getattr(widths, width) - getattr(widths, frac)


def fraction_bits(widths, block):
    return getattr(widths, BLOCKS[block][1])


def with_block(base, block, integer, fraction):
    width, frac = BLOCKS[block]
    return replace(base, **{width: integer + fraction, frac: fraction})


def training_key(widths):
    return tuple(getattr(widths, name) for name in ("x", "u", "u_frac", "d", "head", "man", "rcp"))


# SCENES
SPREADS = {"apart": (35.0, 60.0), "near": (8.0, 15.0), "inside": (1.0, 3.0)}
LAMBDAS = (0xF000, 0xFF00)
MODES = [(n, k) for n in (2, 4, 8, 16) for k in (16, 32, 64, 128) if trains(n, k)]
FEW_ROWS = [(8, 1), (8, 3), (8, 7), (10, 5), (15, 3), (16, 3), (16, 9), (16, 12), (16, 15)]


def scene_list():
    scenes = []
    for n, k in MODES:
        for lam in LAMBDAS:
            for spread in SPREADS if k == 32 else ("apart",):
                scenes.append(("interferers", dict(elements=n, bins=k, lam=lam, spread=spread, seed=n + k)))
    for n, k in ((16, 16), (4, 64)):
        scenes.append(("interferers", dict(elements=n, bins=k, lam=0xFF00, spread="apart", seed=3, zero_bin=5)))
    for n, k in ((16, 32), (8, 64), (2, 128)):
        for lam in LAMBDAS:
            scenes.append(("interferers", dict(elements=n, bins=k, lam=lam, spread="apart", seed=4, onset=64,
                                               peak_rms=0.25)))
    for seed in (1, 2, 3, 4):
        scenes.append(("near_look", dict(seed=seed)))
    for n, rows in FEW_ROWS:
        for seed in (1, 2):
            scenes.append(("few_rows", dict(elements=n, rows=rows, seed=seed)))
    return scenes


def label(kind, params):
    if kind == "interferers":
        text = f"N{params['elements']} K{params['bins']} {params['lam']:#06x} {params['spread']}"
        if "zero_bin" in params:
            text += " zero bin"
        if "onset" in params:
            text += " jammer"
        return text
    if kind == "near_look":
        return f"near look {params['seed']}"
    return f"N{params['elements']} {params['rows']} rows {params['seed']}"


class Interferers:
    def __init__(self, elements, bins, lam, spread, seed, zero_bin=None, onset=0, peak_rms=0.2):
        rng = np.random.default_rng(seed)
        look = rng.uniform(-30, 30)
        sides = rng.uniform(*SPREADS[spread], 2) * np.array([1, -1])
        line = np.arange(elements)
        self.lam = lam
        self.scene = mvdr.Scene(elements, bins, frames=FRAMES + 16, seed=seed, fc_fs=0.0,
                                look=line * np.sin(np.radians(look)),
                                interferers=[line * np.sin(np.radians(look + side)) for side in sides],
                                inr_db=50.0, tones=True, onset=onset, peak_rms=peak_rms)
        if zero_bin is not None:
            scene = self.scene
            for array in (scene.ints, scene.rows, scene.desired, scene.interference, scene.noise):
                array[:, :, zero_bin] = 0
        self.states = {}

    def measure(self, widths):
        loss, residual, gain, state = interferer_figures(self.scene, self.lam, widths, self.states)
        return {"loss": loss, "residual": residual, "gain": gain}


class NearLook:
    def __init__(self, seed):
        self.seed = seed
        self.steering = line_steering(2, 16, 1.0, 0.0)
        self.states = {}

    def measure(self, widths):
        key = training_key(widths)
        if key not in self.states:
            self.states[key] = near_look_state(self.seed, widths=widths)
        state = self.states[key]
        got = fixed.weight_values(solve_weights(state, self.steering, widths))
        want = float_weights(state, self.steering, EPS, FLOOR)
        gain = np.max(np.abs(mvdr.gain_db(got, as_complex(self.steering, stg.STG_FRAC))))
        return {"gain": float(gain), "weight": float(np.max(np.abs(np.stack([want.real, want.imag]))))}


class FewRows:
    def __init__(self, elements, rows, seed):
        self.elements, self.rows, self.seed = elements, rows, seed
        self.states = {}

    def measure(self, widths):
        key = training_key(widths)
        if key not in self.states:
            self.states[key] = few_rows_state(self.seed, self.elements, self.rows, widths=widths)
        state, angles = self.states[key]
        gain = error = 0.0
        for angle in angles:
            steering = line_steering(self.elements, 16, 0.5, angle)
            weights = solve_weights(state, steering, widths)
            got = fixed.weight_values(weights)
            want = float_weights(state, steering, EPS, FLOOR)
            gain = max(gain, float(np.max(np.abs(mvdr.gain_db(got, as_complex(steering, stg.STG_FRAC))))))
            error = max(error, float(np.max(weight_errors(weights, want))))
        return {"gain": gain, "error": error}


KINDS = {"interferers": Interferers, "near_look": NearLook, "few_rows": FewRows}


def passes(result):
    return (result.get("loss", 0.0) <= SINR_LOSS_DB and abs(result.get("residual", 0.0)) <= RESIDUAL_DB
            and result["gain"] <= GAIN_DB and result.get("error", 0.0) <= ERROR_LSB)


# LARGEST VALUES
QUANTITIES = {("load", WIDE.copy_u): "working copy u",
              ("load", WIDE.solve): "loading stream", ("forward", WIDE.solve): "forward stream",
              ("backward", WIDE.v): "v"}


@contextmanager
def recorder(peaks, widths):
    """Record the largest magnitude offered to each saturation, by step and width.

    The model saturates every word in one helper, so wrapping it in both modules and noting
    which solver step runs sees every value before it clips. In training only the stream and
    u saturate, and the stream keeps the package width. The weights never saturate, so their
    largest part and exponent are taken from the solver's result.
    """
    step = ["train"]
    saved_sat, saved = sgr.sat, {name: getattr(slv, name) for name in ("load", "forward", "backward", "weights_of")}

    def sat(value, width):
        if step[0] == "train":
            # A stored u as wide as the stream cannot be told from it, so neither is recorded then.
            key = None if widths.u == widths.x else "training stream" if width == widths.x else "stored u"
        else:
            key = QUANTITIES.get((step[0], width))
        if key:
            peaks[key] = max(peaks.get(key, 0), abs(value))
        return saved_sat(value, width)

    def during(name, function):
        def wrapped(*args, **kwargs):
            outer, step[0] = step[0], name
            try:
                return function(*args, **kwargs)
            finally:
                step[0] = outer
        return wrapped

    sgr.sat = slv.sat = sat
    def weights_of(v, widths=sgr.SPEC):
        weights = saved["weights_of"](v, widths)
        for re, im, exp in weights:
            peaks["weights"] = max(peaks.get("weights", 0), max(abs(re), abs(im)) << exp)
            peaks["weight EXP"] = max(peaks.get("weight EXP", 0), exp)
        return weights

    for name, step_name in (("load", "load"), ("forward", "forward"), ("backward", "backward")):
        setattr(slv, name, during(step_name, saved[name]))
    slv.weights_of = weights_of
    try:
        yield
    finally:
        sgr.sat = slv.sat = saved_sat
        for name, function in saved.items():
            setattr(slv, name, function)


UNITS = {"training stream": sgr.DP_FRAC, "stored u": WIDE.u_frac, "working copy u": WIDE.copy_u_frac,
         "loading stream": sgr.DP_FRAC, "forward stream": sgr.DP_FRAC, "v": sgr.SLV_V_FRAC,
         "weights": sgr.WGT_BIAS, "weight EXP": 0}


# WORKERS
# Each worker keeps its own share of the scenes for the whole run, so trained states are reused.
def worker(indices, connection):
    scenes = {}
    catalogue = scene_list()
    while True:
        request = connection.recv()
        if request is None:
            return
        widths, record = request
        out = {}
        for index in indices:
            if index not in scenes:
                kind, params = catalogue[index]
                scenes[index] = KINDS[kind](**params)
            peaks = {}
            if record:
                with recorder(peaks, widths):
                    scenes[index].states.clear()
                    result = scenes[index].measure(widths)
                scenes[index].states.clear()
            else:
                result = scenes[index].measure(widths)
            out[index] = (result, {key: value / 2.0 ** UNITS[key] for key, value in peaks.items()})
        connection.send(out)


class Pool:
    def __init__(self, jobs, count):
        self.links = []
        for job in range(jobs):
            mine, theirs = multiprocessing.Pipe()
            process = multiprocessing.Process(target=worker, args=(list(range(job, count, jobs)), theirs))
            process.start()
            self.links.append((mine, process))

    def run(self, widths, record=False):
        for link, _ in self.links:
            link.send((widths, record))
        out = {}
        for link, _ in self.links:
            out.update(link.recv())
        return out

    def close(self):
        for link, process in self.links:
            link.send(None)
            process.join()


# SEARCH
def verdict(results):
    failed = [index for index, (result, _) in results.items() if not passes(result)]
    return not failed, failed


def narrowest(pool, base, block, values, make):
    """Results from the first value down, stopping two failures past the last pass."""
    found = []
    failures = 0
    for value in values:
        ok, failed = verdict(pool.run(make(value)))
        found.append((value, ok, len(failed)))
        names = ", ".join(label(*scene_list()[index]) for index in failed) if len(failed) <= 4 else ""
        print(f"  {block:7s} {value:3d}  {'pass' if ok else f'FAIL ({len(failed)} scenes) {names}'}", flush=True)
        failures = 0 if ok else failures + 1
        if failures == 2:
            break
    best = None
    for value, ok, _ in found:
        if not ok:
            break
        best = value
    return best


def show_scenes(scenes, results):
    print(f"{'scene':32s} {'loss':>7s} {'resid':>7s} {'|w^H a|':>8s} {'error':>7s}  "
          + " ".join(f"{name[:10]:>10s}" for name in UNITS))
    for index, (kind, params) in enumerate(scenes):
        result, peaks = results[index]
        cells = [f"{result[key]:7.2f}" if key in result else f"{'':7s}" for key in ("loss", "residual")]
        cells.append(f"{result['gain']:8.3f}")
        cells.append(f"{result['error']:7.2f}" if "error" in result else f"{'':7s}")
        print(f"{label(kind, params):32s} " + " ".join(cells) + "  "
              + " ".join(f"{peaks[name]:10.2f}" if name in peaks else f"{'':10s}" for name in UNITS), flush=True)


def sweep_ranges(pool, base, blocks, peaks, scenes):
    ranges = {}
    for block in blocks:
        needed = max(int(np.ceil(np.log2(peaks[name]))) + 1 for name in WORDS[block])
        top = max(needed, integer_bits(sgr.SPEC, block)) + 1
        fraction = fraction_bits(sgr.SPEC, block)
        ranges[block] = narrowest(pool, base, block, range(top, 0, -1),
                                  lambda value: with_block(base, block, value, fraction)) or top
        print(f"  {block}: values need {needed}, narrowest passing {ranges[block]}", flush=True)
    return ranges


def largest(results, scenes, skip=()):
    return {name: max(peaks.get(name, 0.0) for index, (_, peaks) in results.items() if scenes[index][0] not in skip)
            for name in UNITS}


def package_verdict(results, scenes):
    print("\npackage widths: " + ", ".join(
        f"{block} {integer_bits(sgr.SPEC, block)}.{fraction_bits(sgr.SPEC, block)}" for block in BLOCKS)
        + f", weight mantissa {sgr.SPEC.weight}")
    ok, failed = verdict(results)
    print(f"  {'every scene passes' if ok else 'FAIL ' + ', '.join(label(*scenes[index]) for index in failed)}")
    worst = {key: max(result.get(key, 0.0) for result, _ in results.values()) for key in ("loss", "gain", "error")}
    worst["residual"] = max(abs(result.get("residual", 0.0)) for result, _ in results.values())
    print("  worst: " + ", ".join(f"{key} {value:.3f}" for key, value in worst.items()), flush=True)
    return ok


# U UPDATE NEAR LAMBDA = 1
# The u update shrinks with 1 - LAMBDA and with the ratio of the residual to the pivot's sample,
# so at a high LAMBDA and a strong interferer it rounds to zero on most rows and u stops short.
STALL_LAMBDAS = (0xFF00, 0xFFE0, 0xFFF0, 0xFFF4, 0xFFF5, 0xFFF6, 0xFFF8, 0xFFFC, 0xFFFD, 0xFFFE, 0xFFFF)
STALL_CASES = ((2, 50.0), (4, 50.0), (8, 50.0), (4, 30.0))
STALL_ANGLES = (40.0, 20.0)  # the interferer moves from the first to the second
STALL_CONSTANTS = 5  # time constants 1 / (1 - lambda) of rows at each angle
STALL_ROWS = 2000  # last rows, over which the share of changing u entries is counted
STALL_CHUNK = 8192


def jammer_rows(rng, count, elements, inr_db, angle, rms=0.2):
    """Rows of one bin in LSBs of 2^-18: one interferer on a half-wavelength line and white noise,
    together rms in each part, and the interferer's steering vector."""
    noise = rms / np.sqrt(1 + 10 ** (inr_db / 10))
    line = np.exp(1j * np.pi * np.sin(np.radians(angle)) * np.arange(elements))
    source = noise * 10 ** (inr_db / 20) * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    rows = source[:, None] * line[None] + noise * (rng.standard_normal((count, elements))
                                                   + 1j * rng.standard_normal((count, elements)))
    return np.round(rows * 2.0 ** sgr.DP_FRAC), line


def residual_power(covariance, line, inr_db):
    """Interference plus noise at the output of the MVDR weights of a broadside look, relative to
    the noise of one element; covariance as sgr.TrainState.covariance gives it."""
    look = np.ones(len(line))
    solved = np.linalg.solve(np.conj(covariance), look)
    w = solved / np.vdot(look, solved).conjugate()
    return 10 ** (inr_db / 10) * abs(np.vdot(w, line)) ** 2 + float(np.vdot(w, w).real)


def stall_case(case):
    """Share of the u entries that change in a row at the end, and the residual at the output in
    dB over float64 of the same rows, after the interferer moved."""
    elements, inr_db, lam = case
    rng = np.random.default_rng(elements * 1000 + lam)
    state = sgr.TrainState(elements, 1)
    count = STALL_CONSTANTS * (1 << sgr.LAMBDA_W) // ((1 << sgr.LAMBDA_W) - lam)
    counted = min(count, STALL_ROWS)
    history = []
    moved = 0
    for angle in STALL_ANGLES:
        left = count
        while left > 0:
            rows, line = jammer_rows(rng, min(left, STALL_CHUNK), elements, inr_db, angle)
            history.append(rows)
            for index, row in enumerate(rows):
                last = angle == STALL_ANGLES[-1] and left - index <= counted
                before = [list(entries) for entries in state.u[0]] if last else None
                state.train_row(0, [(int(value.real), int(value.imag)) for value in row], lam)
                if last:
                    moved += sum(state.u[0][j][i] != before[j][i]
                                 for j in range(elements) for i in range(j + 1, elements))
            left -= STALL_CHUNK
    d, u = reference.weighted_factor(np.concatenate(history), lam / (1 << sgr.LAMBDA_W))
    want = residual_power((u.conj().T * d) @ u, line, inr_db)
    got = residual_power(state.covariance(0), line, inr_db)
    return moved / (counted * elements * (elements - 1) // 2), 10 * np.log10(got / want)


def stall(jobs):
    print(f"interferer at {STALL_ANGLES[0]:.0f} then {STALL_ANGLES[1]:.0f} degrees, {STALL_CONSTANTS} time "
          f"constants each, u LSB 2^-{sgr.SGR_U_FRAC}")
    print("share of u entries that change in a row at the end / residual over float64 (dB)")
    cases = [(elements, inr_db, lam) for elements, inr_db in STALL_CASES for lam in STALL_LAMBDAS]
    with multiprocessing.Pool(jobs) as pool:
        results = dict(zip(cases, pool.map(stall_case, cases)))
    print(f"{'N':>3s} {'INR':>5s}  " + " ".join(f"{lam:#13x}" for lam in STALL_LAMBDAS))
    for elements, inr_db in STALL_CASES:
        row = [results[elements, inr_db, lam] for lam in STALL_LAMBDAS]
        print(f"{elements:3d} {inr_db:5.0f}  " + " ".join(f"{share:5.2f} {excess:7.2f}" for share, excess in row))
        tracking = [lam for lam, (_, excess) in zip(STALL_LAMBDAS, row) if excess <= RESIDUAL_DB]
        first = next((lam for lam, (_, excess) in zip(STALL_LAMBDAS, row) if excess > RESIDUAL_DB), None)
        print(f"    residual within {RESIDUAL_DB} dB of float64 up to LAMBDA "
              + (f"{max(tracking):#06x}" if tracking else "none")
              + (f", first miss at {first:#06x}" if first else ""), flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--margin", type=int, default=1, help="bits added above the narrowest passing width")
    parser.add_argument("--stall", action="store_true",
                        help="only the u update at LAMBDA near 1, after an interferer moved")
    parser.add_argument("--check-only", action="store_true",
                        help="only the package widths and the largest values")
    args = parser.parse_args()
    started = time.time()
    if args.stall:
        stall(args.jobs)
        print(f"run time {time.time() - started:.0f} s")
        return 0
    scenes = scene_list()
    pool = Pool(args.jobs, len(scenes))
    print(f"EPS {EPS:#06x}, S_FLOOR {FLOOR:#06x}, {FRAMES} frames a bin, {len(scenes)} scenes")
    print(f"limits: SINR loss {SINR_LOSS_DB} dB, residual {RESIDUAL_DB} dB, |w^H a| {GAIN_DB} dB, "
          f"weights of the few-row bins within {ERROR_LSB} times their tolerance of float64")

    # package widths, and every range open
    spec = pool.run(sgr.SPEC)
    print(f"first pass {time.time() - started:.0f} s", flush=True)
    wide = pool.run(WIDE, record=True)
    print("\npackage widths (figures), every range open (largest values)")
    show_scenes(scenes, {index: (spec[index][0], wide[index][1]) for index in spec})
    print("\nevery range open")
    show_scenes(scenes, wide)
    if args.check_only:
        ok = package_verdict(spec, scenes)
        pool.close()
        print(f"run time {time.time() - started:.0f} s")
        return 0 if ok else 1

    # The stored u of a bin with fewer rows than N holds ratios of single samples and is
    # allowed to saturate, so only the full-rank scenes set its range.
    print("\nstored u integer bits, every other word open")
    peaks = largest(wide, scenes, skip=("few_rows",))
    stored = sweep_ranges(pool, WIDE, ["u"], peaks, scenes)["u"] + args.margin
    base = with_block(WIDE, "u", stored, sgr.SGR_U_FRAC)

    print(f"\nstored u at {stored} integer bits, largest values")
    settled = pool.run(base, record=True)
    show_scenes(scenes, settled)
    peaks = largest(settled, scenes)
    print("largest:", {name: round(value, 2) for name, value in peaks.items()})

    print("\ninteger bits, one word at a time")
    ranges = {"u": stored - args.margin}
    ranges.update(sweep_ranges(pool, base, ["copy_u", "solve", "v"], peaks, scenes))

    print("\nfraction bits at the narrowest range plus margin, one word at a time")
    fractions = {}
    for block in BLOCKS:
        integer = ranges[block] + args.margin
        fractions[block] = narrowest(pool, base, block, range(FINEST[block], 0, -1),
                                     lambda value: with_block(base, block, integer, value)) or FINEST[block]

    print("\ncombination")
    for extra in (0, 1, 2):
        chosen = sgr.SPEC
        for block in BLOCKS:
            chosen = with_block(chosen, block, ranges[block] + args.margin, min(fractions[block] + extra,
                                                                               FINEST[block]))
        ok, failed = verdict(pool.run(chosen))
        print(f"  fractions + {extra}: " + ", ".join(
            f"{block} {integer_bits(chosen, block)}.{fraction_bits(chosen, block)}" for block in BLOCKS)
            + f"  {'pass' if ok else 'FAIL ' + ', '.join(label(*scenes[index]) for index in failed)}", flush=True)

    print("\nweight mantissa width, every other word at the package width")
    narrowest(pool, sgr.SPEC, "mantissa", range(sgr.WGT_M_W + 2, 7, -1), lambda value: replace(sgr.SPEC, weight=value))
    ok = package_verdict(spec, scenes)
    pool.close()
    print(f"run time {time.time() - started:.0f} s")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import fixed  # noqa: E402
import mvdr  # noqa: E402
import proto  # noqa: E402
import sgr  # noqa: E402
import slv  # noqa: E402
import stg  # noqa: E402
from test_slv import GAIN_DB, RESIDUAL_DB, SINR_LOSS_DB, as_complex, float_weights, weight_errors  # noqa: E402

EPS = 0x0010
FLOOR = 0x0001


def calibrated(signal, frames, bins, cal=None):
    """X' (frames, N, K, 2) of a complex input (samples, N) in full-scale units."""
    elements = signal.shape[1]
    h, _ = proto.load(mvdr.CASES, bins)
    if cal is None:
        cal = np.zeros((elements, bins, 2), dtype=np.int64)
        cal[..., 0] = 1 << 14
    return fixed.front(fixed.from_complex(signal, 15, 16), frames, h, cal)


def train(ints, lam, widths=sgr.SPEC):
    frames, elements, bins, _ = ints.shape
    state = sgr.TrainState(elements, bins, widths)
    for frame in range(frames):
        for k in range(bins):
            state.train_row(k, [(int(ints[frame, n, k, 0]), int(ints[frame, n, k, 1])) for n in range(elements)],
                            lam)
    return state


def line_steering(elements, bins, spacing, angle):
    """Steering table of a line array with the given delay spacing in samples, FC_FS = 0."""
    delays = [int(round(tau * (1 << stg.DELAY_FRAC)))
              for tau in spacing * np.arange(elements) * np.sin(np.radians(angle))]
    return stg.steering_table(delays, 0, bins)


def solve_weights(state, steering, widths=sgr.SPEC):
    """(K, N, 3) of (re, im, EXP)."""
    return np.array(slv.solve_bins(state, steering, EPS, FLOOR, widths), dtype=np.int64)


def solved(state, steering, widths=sgr.SPEC):
    return fixed.weight_values(solve_weights(state, steering, widths))


def largest_u(state):
    return max(abs(part) for rows in state.u for row in rows for u in row for part in u) / (1 << state.widths.u_frac)


# INTERFERER NEAR THE LOOK DIRECTION
def near_look_state(seed, frames=60, widths=sgr.SPEC):
    """N = 2, K = 16: tones of 0.2 in bins 1, 2, 14 and 15, 0.15 samples apart, noise 56 dB down."""
    elements, bins = 2, 16
    rng = np.random.default_rng(seed)
    length = frames * bins // 2
    signal = mvdr.tone_signal(rng, length, [0.0, 0.15], 0.0, np.array([1, 2, -2, -1]) / bins, 0.2)
    signal += 0.0003 * (rng.standard_normal((length, elements)) + 1j * rng.standard_normal((length, elements)))
    return train(calibrated(signal, frames, bins), 0xF000, widths)


def test_interferer_near_the_look_direction():
    state = near_look_state(2)
    steering = line_steering(2, 16, 1.0, 0.0)
    want = float_weights(state, steering, EPS, FLOOR)
    gain = mvdr.gain_db(solved(state, steering), as_complex(steering, stg.STG_FRAC))
    worst = int(np.argmax(np.abs(gain)))
    assert abs(gain[worst]) <= GAIN_DB, (worst, gain[worst], np.max(np.abs(want[worst])))


# FEWER TRAINING ROWS THAN N
def few_rows_state(seed, elements, rows, bins=16, settle=8, widths=sgr.SPEC):
    """rows settled frames of noise rising from 0.05 to 0.6 rms across the elements, random calibration,
    and the angles of two beams."""
    rng = np.random.default_rng(seed)
    frames = settle + rows
    length = frames * bins // 2
    rms = np.linspace(0.05, 0.6, elements) / np.sqrt(2)
    signal = rms * (rng.standard_normal((length, elements)) + 1j * rng.standard_normal((length, elements)))
    value = (1 << 14) * (1 + 0.1 * rng.uniform(-1, 1, (elements, bins))) \
        * np.exp(1j * np.radians(30) * rng.uniform(-1, 1, (elements, bins)))
    cal = np.stack([np.round(value.real), np.round(value.imag)], axis=-1).astype(np.int64)
    return train(calibrated(signal, frames, bins, cal)[settle:], 0xFF00, widths), rng.uniform(-60, 60, 2)


def test_fewer_rows_than_elements_with_large_inverse():
    state, angles = few_rows_state(1, 16, 12)
    errors, gains = [], []
    for angle in angles:
        steering = line_steering(16, 16, 0.5, angle)
        want = float_weights(state, steering, EPS, FLOOR)
        weights = solve_weights(state, steering)
        got = fixed.weight_values(weights)
        errors.append(np.max(weight_errors(weights, want)))
        gains.append(np.max(np.abs(mvdr.gain_db(got, as_complex(steering, stg.STG_FRAC)))))
    assert max(errors) <= 1.0, errors
    assert max(gains) <= GAIN_DB, gains


# TWO INTERFERERS AT 50 DB, N = 16
def interferer_scene(seed, elements=16, bins=32, frames=96):
    """Line of one sample delay spacing, look within 30 degrees of broadside and the two
    interferers 35 to 60 degrees either side of it, as one tone per bin each."""
    rng = np.random.default_rng(seed)
    look = rng.uniform(-30, 30)
    sides = rng.uniform(35, 60, 2) * np.array([1, -1])
    line = np.arange(elements)
    return mvdr.Scene(elements, bins, frames=frames + 16, seed=seed, fc_fs=0.0,
                      look=line * np.sin(np.radians(look)),
                      interferers=[line * np.sin(np.radians(look + side)) for side in sides],
                      inr_db=49.8, tones=True)


def interferer_figures(scene, lam, widths=sgr.SPEC, states=None):
    """SINR loss and residual difference in dB against float64 of the same rows, and largest |w^H a|.
    states caches the trained state by training widths."""
    rows = [scene.bin_rows(k) for k in range(scene.bins)]
    reference = mvdr.weights(rows, lam / 65536, scene.steering, EPS, FLOOR)
    states = {} if states is None else states
    key = (widths.x, widths.u, widths.u_frac, widths.d, widths.head, widths.man, widths.rcp)
    if key not in states:
        states[key] = train(scene.ints, lam, widths)
    state = states[key]
    delays = [int(round(tau * (1 << stg.DELAY_FRAC))) for tau in scene.look]
    got = solved(state, stg.steering_table(delays, 0, scene.bins), widths)
    loss = mvdr.sinr_db(reference, scene) - mvdr.sinr_db(got, scene)
    residual = mvdr.residual_db(got, scene) - mvdr.residual_db(reference, scene)
    return loss, residual, float(np.max(np.abs(mvdr.gain_db(got, scene.steering)))), state


def test_two_interferers_at_sixteen_elements():
    loss, residual, gain, state = interferer_figures(interferer_scene(5), 0xFF00)
    assert loss <= SINR_LOSS_DB and abs(residual) <= RESIDUAL_DB, (loss, residual, largest_u(state))

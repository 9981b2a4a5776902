import os
import re
import sys
from fractions import Fraction

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import fixed  # noqa: E402
import ib_model as im  # noqa: E402
import mvdr  # noqa: E402
import sgr  # noqa: E402
import slv  # noqa: E402
import stg  # noqa: E402
import vectors  # noqa: E402
from test_sgr import gaussian_row, row_bound, warm_rows  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
GAIN_DB = 0.05
SINR_LOSS_DB = 0.5
RESIDUAL_DB = 1.0
TOP = 1 << (sgr.PF_M_W - 1)  # smallest normalized mantissa
LAMBDA = 0xFF00


def steering_ints(elements, bins, angle=10.0, fc_fs=4.0):
    delays = [int(round(tau * (1 << stg.DELAY_FRAC))) for tau in mvdr.line_delays(elements, angle, fc_fs=fc_fs)]
    return stg.steering_table(delays, int(fc_fs * (1 << stg.FCFS_FRAC)), bins)


def as_complex(values, frac):
    return np.array([[complex(re, im) for re, im in row] for row in values]) / float(1 << frac)


def weight_complex(weights):
    """Values of weights given as rows of (re, im, EXP)."""
    return fixed.weight_values(np.array(weights, dtype=np.int64))


def weight_errors(weights, want):
    """|w - want| of every weight over its tolerance."""
    weights = np.array(weights, dtype=np.int64)
    return np.abs(fixed.weight_values(weights) - want) / mvdr.weight_tolerance(weights)


def trained(elements, bins, rows, seed, rms=3000.0):
    rng = np.random.default_rng(seed)
    state = sgr.TrainState(elements, bins)
    for k in range(bins):
        for _ in range(rows):
            state.train_row(k, gaussian_row(rng, elements, rms), LAMBDA)
    return state


def float_weights(state, steering, eps, floor):
    """Float64 MVDR of the stored factor with the specified loading, for the same steering."""
    factors = [state.covariance(k) for k in range(state.k)]
    traces = [state.t[k] * 2.0 ** state.e[k] for k in range(state.k)]
    return mvdr.weights_from_factor(factors, traces, as_complex(steering, stg.STG_FRAC), eps, floor)


def copy_covariance(copy, exp):
    n = len(copy.d)
    unit = np.eye(n, dtype=complex)
    for j in range(n):
        for i in range(j + 1, n):
            unit[j, i] = complex(*copy.u[j][i]) / (1 << sgr.SGR_U_FRAC)
    return (unit.conj().T * np.array(copy.d, dtype=float)) @ unit * 2.0 ** exp


# SOLVER FORMATS
def test_constants_match_package():
    text = open(os.path.join(ROOT, "rtl", "ib_pkg.sv")).read()
    constants = {"WGT_M_W": sgr.WGT_M_W, "WGT_EXP_W": sgr.WGT_EXP_W, "WGT_BIAS": sgr.WGT_BIAS, "LAMBDA_W": 16}
    assert fixed.WGT_BIAS == sgr.WGT_BIAS
    assert "localparam int unsigned BWE_SHIFT = WGT_BIAS;" in text
    for name, value in constants.items():
        found = re.search(r"localparam int unsigned %s = (\d+);" % name, text)
        assert found, name
        assert int(found.group(1)) == value, name
    assert slv.LOAD_LAMBDA == 1 << 16
    assert slv.STEER_SCALE == 1 << (sgr.DP_FRAC - stg.STG_FRAC)


def test_constants_match_architecture():
    text = " ".join(open(os.path.join(ROOT, "doc", "architecture.rst")).read().split())
    section = text[text.index("Weight solver ~~~"):text.index("Steering generator ~~~")]
    assert "``SLV_V_W = 27`` and ``SLV_V_FRAC = 20``" in section
    assert (slv.SLV_V_W, slv.SLV_V_FRAC) == (27, 20)
    assert "``X_LOAD = 2^16``" in section and slv.X_LOAD == 1 << 16
    assert "``w0 = sh(rcp(s_k), 32)``" in section and slv.LOAD_WEIGHT_SHIFT == 32
    assert "``t = qr_j.x + 38``" in section and slv.Y_SHIFT == 38
    assert ("takes EXP as the smallest e from 0 to 11 for which both ``rnd(re(v_n), 3 + e)`` and "
            "``rnd(im(v_n), 3 + e)`` lie in [-8192, 8191]") in section
    assert slv.SLV_V_FRAC - sgr.WGT_BIAS == 3 and sgr.WGT_M_W == 14
    assert "n = N-1 down to 0 in that order" in section


def test_weight_exponent_is_the_smallest_that_holds_both_parts():
    top = 1 << (sgr.SLV_V_W - 1)
    rng = np.random.default_rng(3)
    values = [(0, 0), (65531, 0), (65532, 0), (-65540, 0), (-65541, 7), (top - 1, -top), (-top, -top)]
    values += [tuple(int(part) >> int(rng.integers(0, sgr.SLV_V_W)) for part in rng.integers(-top, top, 2))
               for _ in range(3000)]
    for v_re, v_im in values:
        re, im, exp = slv.weight_of(v_re, v_im)
        fits = [e for e in range(12) if all(-8192 <= sgr.rnd(part, 3 + e) <= 8191 for part in (v_re, v_im))]
        assert fits and exp == fits[0], (v_re, v_im)
        assert (re, im) == (sgr.rnd(v_re, 3 + exp), sgr.rnd(v_im, 3 + exp))
        assert sgr.weight_of_word(sgr.weight_word((re, im, exp))) == (re, im, exp)
    assert slv.weight_of(0, 0) == (0, 0, 0) and slv.weight_of(65531, 0) == (8191, 0, 0)
    assert slv.weight_of(65532, 0) == (4096, 0, 1) and slv.weight_of(-65540, 0) == (-8192, 0, 0)
    assert slv.weight_of(top - 1, -top)[2] == 11


# LOADING
def test_loading_against_rationals():
    rng = np.random.default_rng(1)
    for _ in range(3000):
        trace = int(rng.integers(0, 1 << 40)) >> int(rng.integers(0, 40))
        exp = int(rng.integers(sgr.EXP_MIN, sgr.EXP_MAX + 1))
        eps = int(rng.integers(0, 1 << 16))
        floor = int(rng.integers(0, 1 << 16))
        n = int(rng.integers(2, 17))
        got = slv.loading(trace, exp, eps, floor, n)
        want = max(Fraction(eps * trace, n << 16), Fraction(floor) * Fraction(2) ** -exp)
        if want == 0:
            assert got == sgr.ZERO
            continue
        assert TOP <= got[0] < 2 * TOP
        value = sgr.pf_value(got)
        assert value <= want and want - value <= want * Fraction(4, TOP)


def test_loading_zero_cases():
    assert slv.loading(0, 0, 0x10, 0, 4) == sgr.ZERO
    assert slv.loading(1 << 30, 0, 0, 0, 4) == sgr.ZERO
    assert slv.loading(0, -3, 0x10, 1, 4) == (TOP, 4 - sgr.PF_M_W)
    assert slv.loading(1 << 30, 5, 0, 1, 4) == (TOP, -4 - sgr.PF_M_W)


@pytest.mark.parametrize("elements,rows", [(8, 1), (8, 3), (8, 5), (8, 7), (16, 3), (16, 9), (16, 15)])
def test_loading_stream_stays_in_range(elements, rows):
    """The loading rows of a bin with fewer rows than N carry rows of U^-1, far above X_LOAD."""
    state = trained(elements, 16, rows, 100 * elements + rows)
    peak = 0
    for k in range(16):
        copy = slv.WorkingCopy(list(state.d[k]), list(state.q[k]), [list(r) for r in state.u[k]],
                               slv.loading(state.t[k], state.e[k], 0x10, 1, elements))
        weight = sgr.pf_sh(sgr.pf_rcp(copy.load), slv.LOAD_WEIGHT_SHIFT)
        for n in range(elements - 1, -1, -1):
            stream = [sgr.ZERO] * elements
            stream[n] = (slv.X_LOAD, 0)
            out = slv.sgr_row(copy, stream, weight)
            peak = max([peak] + [max(abs(re), abs(im)) for re, im in out])
    assert peak < (1 << (sgr.SGR_X_W - 1)) - 1


@pytest.mark.parametrize("elements", [2, 5, 11, 16])
def test_loaded_copy_within_row_bounds(elements):
    """The working copy moves from F by s_k I within the training bound of the N loading rows."""
    rng = np.random.default_rng(elements)
    state = sgr.TrainState(elements, 2)
    rows = warm_rows(elements) + [gaussian_row(rng, elements, 2.0 ** rng.uniform(6, 16))
                                  for _ in range(200)]
    for row in rows:
        state.train_row(1, row, LAMBDA)
    for eps in (0x0001, 0x0010, 0x1000):
        s_k = slv.loading(state.t[1], state.e[1], eps, 1, elements)
        copy = slv.WorkingCopy(list(state.d[1]), list(state.q[1]), [list(r) for r in state.u[1]], s_k)
        bound = 0.0
        for n in range(elements - 1, -1, -1):
            before = (list(copy.d), [list(r) for r in copy.u])
            stream = [sgr.ZERO] * elements
            stream[n] = (slv.X_LOAD, 0)
            slv.sgr_row(copy, stream, sgr.pf_sh(sgr.pf_rcp(s_k), slv.LOAD_WEIGHT_SHIFT))
            # a row of energy s_k in the bin's units stands in for the loading row
            energy = float(sgr.pf_value(s_k))
            row = [(0, 0)] * elements
            row[n] = (int(np.ceil(np.sqrt(energy))), 0)
            bound += row_bound(before, (copy.d, copy.u, 0, 0), 0, row, 1 << 16)
        got = copy_covariance(copy, 0)
        want = state.covariance(1) * 2.0 ** -state.e[1] + float(sgr.pf_value(s_k)) * np.eye(elements)
        assert np.linalg.norm(got - want) <= bound, (eps, np.linalg.norm(got - want), bound)


def test_entry_absorbed_copies_the_factor():
    state = trained(4, 2, 30, 3)
    copy = slv.load(state, 1, 0, 0)
    assert copy.load == sgr.ZERO
    assert copy.d == state.d[1] and copy.u == state.u[1]


# SPECIAL BINS
@pytest.mark.parametrize("elements", [2, 7, 16])
def test_swept_bin_gives_a_over_n(elements):
    state = sgr.TrainState(elements, 16)
    steering = steering_ints(elements, 16, 25.0)
    for floor in (1, 300):
        for k, w in enumerate(slv.solve_bins(state, steering, 0x10, floor)):
            want = as_complex([steering[k]], stg.STG_FRAC)[0] / elements
            assert np.max(weight_errors([w], want[None])) <= 1.0


def test_zero_loading_with_zero_pivots_gives_zero_weights():
    state = sgr.TrainState(4, 16)
    for w in slv.solve_bins(state, steering_ints(4, 16), 0x10, 0):
        assert w == [(0, 0, 0)] * 4


def check_in_range(state, steering, eps):
    """Weights against float64 of the loaded covariance, each within its own LSB."""
    want = float_weights(state, steering, eps, 1)
    weights = slv.solve_bins(state, steering, eps, 1)
    got = weight_complex(weights)
    assert np.all(np.isfinite(want))
    errors = np.max(weight_errors(weights, want), axis=1)
    worst = int(np.argmax(errors))
    assert errors[worst] <= 1.0, (worst, errors[worst])
    assert np.max(np.abs(mvdr.gain_db(got, as_complex(steering, stg.STG_FRAC)))) <= GAIN_DB


@pytest.mark.parametrize("rows", [1, 3, 5, 7])
@pytest.mark.parametrize("eps", [0x0010, 0x0400])
def test_fewer_scene_rows_than_elements(rows, eps):
    scene = mvdr.Scene(8, 16, frames=16 + rows)
    state = sgr.TrainState(8, 16)
    for frame in range(rows):
        for k in range(16):
            state.train_row(k, scene.bin_ints(k, frame), LAMBDA)
    check_in_range(state, steering_ints(8, 16), eps)


@pytest.mark.parametrize("rows", [1, 3, 5, 7])
def test_fewer_random_rows_than_elements(rows):
    check_in_range(trained(8, 16, rows, rows), steering_ints(8, 16), 0x10)


@pytest.mark.parametrize("rows", [3, 9, 15])
def test_fewer_random_rows_at_sixteen_elements(rows):
    check_in_range(trained(16, 16, rows, rows), steering_ints(16, 16), 0x10)


# ACCURACY AGAINST FLOAT64
@pytest.mark.parametrize("elements,bins", [(2, 16), (5, 32), (11, 16), (16, 16)])
@pytest.mark.parametrize("eps", [0x0001, 0x0010, 0x0400])
def test_random_factor_weights(elements, bins, eps):
    state = trained(elements, bins, 3 * elements, elements * 31 + eps)
    steering = steering_ints(elements, bins, -40.0)
    want = float_weights(state, steering, eps, 1)
    weights = slv.solve_bins(state, steering, eps, 1)
    got = weight_complex(weights)
    assert np.max(weight_errors(weights, want)) <= 1.0
    assert np.max(np.abs(mvdr.gain_db(got, as_complex(steering, stg.STG_FRAC)))) <= GAIN_DB


@pytest.mark.parametrize("elements,bins", [(4, 16), (8, 32)])
def test_interferers_at_50_db(elements, bins):
    """SINR, residual interference and w^H a against float64 MVDR of the same snapshots."""
    scene = mvdr.Scene(elements, bins, frames=120)
    state = sgr.TrainState(elements, bins)
    for frame in range(scene.ints.shape[0]):
        for k in range(bins):
            state.train_row(k, scene.bin_ints(k, frame), LAMBDA)
    rows = [scene.bin_rows(k) for k in range(bins)]
    reference = mvdr.weights(rows, LAMBDA / 65536, scene.steering, 0x10, 1)
    steering = steering_ints(elements, bins)
    got = weight_complex(slv.solve_bins(state, steering, 0x10, 1))
    assert mvdr.sinr_db(reference, scene) - mvdr.sinr_db(got, scene) <= SINR_LOSS_DB
    assert abs(mvdr.residual_db(got, scene) - mvdr.residual_db(reference, scene)) <= RESIDUAL_DB
    assert np.max(np.abs(mvdr.gain_db(got, scene.steering))) <= GAIN_DB


# SOLVES
def test_forward_and_backward_solve_the_copy():
    elements = 6
    state = trained(elements, 2, 40, 9)
    steering = steering_ints(elements, 2, 30.0)[1]
    copy = slv.load(state, 1, 0x10, 1)
    unit = np.eye(elements, dtype=complex)
    for j in range(elements):
        for i in range(j + 1, elements):
            unit[j, i] = complex(*copy.u[j][i]) / (1 << sgr.SGR_U_FRAC)

    # forward: U^T z = a in LSBs of 2^-18, s = sum |z_j|^2 / d_j
    z, s = slv.forward(copy, steering)
    zc = np.array([complex(*value) for value in z])
    a = np.array([complex(re, im) for re, im in steering]) * slv.STEER_SCALE
    assert np.max(np.abs(unit.T @ zc - a)) <= elements
    exact = sum(abs(value) ** 2 / d for value, d in zip(zc, copy.d))
    assert abs(float(sgr.pf_value(s)) - exact) <= exact * 2.0 ** (5 - sgr.PF_M_W)

    # backward: conj(U) v = y with y = z 2^38 / (d s), in LSBs of 2^-20
    v = slv.backward(copy, z, s)
    vc = np.array([complex(*value) for value in v])
    y = zc / np.array(copy.d, dtype=float) * 2.0 ** slv.Y_SHIFT / exact
    roundings = elements * np.sqrt(0.5)  # y_j and the N - 1 - j rounded products of row j
    assert np.max(np.abs(unit.conj() @ vc - y)) <= roundings + 2.0 ** -19 * np.max(np.abs(y))


def test_backward_rounds_each_product():
    """Two products of half an LSB each: rounded one by one they differ from one rounded sum."""
    d = 1 << 30
    q = sgr.pf_rcp(sgr.pf_of(d))
    half = 1 << (sgr.SGR_U_FRAC - 1)
    copy = slv.WorkingCopy([d] * 3, [q] * 3, [[sgr.ZERO] * 3 for _ in range(3)], sgr.ZERO)
    copy.u[0][1] = (half, 0)
    copy.u[0][2] = (half, 0)

    # tiny z saturates y_1 and y_2 at the odd top value
    z = [sgr.ZERO, (1, 0), (1, 0)]
    s = sgr.pf_add(sgr.pf_mul(sgr.pf_of(1), q), sgr.pf_mul(sgr.pf_of(1), q))
    v = slv.backward(copy, z, s)
    top = (1 << (slv.SLV_V_W - 1)) - 1
    assert v[1] == v[2] == (top, 0)
    assert v[0] == (-2 * sgr.rnd(half * top, sgr.SGR_U_FRAC), 0)
    assert v[0][0] == -sgr.rnd(2 * half * top, sgr.SGR_U_FRAC) - 1


def test_beams_share_the_loaded_copy():
    state = trained(5, 16, 12, 10)
    steering = {0: steering_ints(5, 16, 10.0), 3: steering_ints(5, 16, -35.0)}
    together = slv.refresh_weights(state, steering, 0x10, 1)
    for beam, values in steering.items():
        assert together[beam] == slv.solve_bins(state, values, 0x10, 1)


# REFRESH IN THE TOP MODEL
# Boundaries start at frame 24, once the first mode's change has surely ended at
# egress, because a boundary before that is ignored or cannot be timed.
def refresh_scenario(segments=None, top=None, **changes):
    spec = {
        "seed": 5,
        "segments": segments or [{"n": 4, "k": 16, "m": 2, "p": 4, "r": 4, "train": 1, "frames": 64,
                                  "signal": {"kind": "array", "peak_rms": 0.2, "noise": True,
                                             "sources": [{"angle": 35, "power_db": 50},
                                                         {"angle": -50, "power_db": 50}]}}],
        "refresh": {"update_period": 0, "fc_fs": 4.0, "beams": [{"angle": 10}, {"angle": -20}],
                    "override": 0, "wait": [25, 37, 49, 61], "settle_at": [24],
                    "period_at": [{"frame": 24, "value": 12}]},
    }
    spec["refresh"].update(changes)
    spec.update(top or {})
    scenario = vectors.Scenario(spec)
    scenario.run()
    return scenario


def test_refresh_solves_the_frames_before_its_boundary():
    scenario = refresh_scenario()
    model = scenario.model
    segment = model.segments[0]
    assert segment.boundaries == [(24, "refresh"), (36, "refresh"), (48, "refresh"), (60, "refresh")]
    assert model.refresh_cnt == 4

    # the state of frames 0 to 20, trained again from the front end
    spectrum = fixed.front(np.concatenate(segment.inputs), 24, segment.h, segment.cal)
    state = sgr.TrainState(4, 16)
    for frame in (0, 4, 8, 12, 16, 20):
        for k in range(16):
            state.train_row(k, [tuple(int(v) for v in spectrum[frame, n, k]) for n in range(4)], LAMBDA)
    refresh = segment.refreshes[0]
    assert refresh.state.d == state.d and refresh.state.u == state.u and refresh.state.t == state.t

    delays = scenario.delay_rows()
    steering = {beam: stg.steering_table(delays[beam][:4], 4 << stg.FCFS_FRAC, 16) for beam in (0, 1)}
    want = slv.refresh_weights(state, steering, im.EPS_RESET, im.S_FLOOR_RESET)
    for beam in (0, 1):
        assert refresh.weights[beam].tolist() == [[list(w) for w in row] for row in want[beam]]
        assert segment.weights[24][beam].tolist() != refresh.weights[beam].tolist()
        assert segment.weights[25][beam].tolist() == refresh.weights[beam].tolist()


def test_refresh_nulls_the_interferers():
    scenario = refresh_scenario(segments=[{"n": 4, "k": 16, "m": 1, "p": 4, "r": 4, "train": 1, "frames": 80,
                                           "signal": {"kind": "array", "peak_rms": 0.2, "noise": True,
                                                      "sources": [{"angle": 35, "power_db": 50}]}}],
                                period_at=[{"frame": 24, "value": 20}], wait=[25, 45])
    y = scenario.model.outputs()[0][1][:, 0]
    power = (y[..., 0].astype(float) ** 2 + y[..., 1].astype(float) ** 2)
    before, after = np.mean(power[:4 * 8]), np.mean(power[58 * 8:])
    assert 10 * np.log10(before / after) > 20


def test_boundary_outcomes():
    scenario = refresh_scenario(period_at=[{"frame": 24, "value": 3}], wait=[25, 28, 31, 34, 37, 40],
                                segments=[{"n": 4, "k": 16, "m": 2, "p": 4, "r": 4, "train": 1, "frames": 42}])
    assert [outcome for _, outcome in scenario.model.segments[0].boundaries] == ["refresh"] * 6
    scenario = refresh_scenario(override=0xFF, wait=[])
    assert [outcome for _, outcome in scenario.model.segments[0].boundaries] == ["empty"] * 4
    assert scenario.model.refresh_cnt == 0 and scenario.model.refresh_skip_cnt == 0
    with pytest.raises(im.TimingError):
        refresh_scenario(period_at=[{"frame": 24, "value": 1}], wait=[])
    with pytest.raises(im.TimingError):
        refresh_scenario(period_at=[{"frame": 24, "value": 4}], window=3, wait=[])
    scenario = refresh_scenario(period_at=[{"frame": 24, "value": 1}], wait=[], window=5,
                                counts={"min_refreshes": 1}, top={"train_en": 0},
                                segments=[{"n": 4, "k": 16, "m": 2, "p": 4, "r": 4, "train": 1, "frames": 38}])
    outcomes = [outcome for _, outcome in scenario.model.segments[0].boundaries]
    state, swept = scenario.model.train_state(), sgr.TrainState(4, 16)
    assert (state.d, state.u, state.e, state.t) == (swept.d, swept.u, swept.e, swept.t)
    assert outcomes[:2] == ["refresh", "skip"] and set(outcomes[2:]) == {"either"}
    assert not scenario.model.counts_known


def test_skipped_boundary_counts():
    model = im.IbModel()
    segment = im.Segment(im.Mode(n=4, klog=4, m=1, p=4, r=4, train=1), None, None, None)
    model.update_period = 1
    model.eff_override = 0
    model.last_refresh = 0
    model.frames_in = 1
    model.update_boundary(segment, 1, [None])
    assert segment.boundaries == [(1, "skip")]
    assert model.refresh_skip_cnt == 1 and model.irq_status & im.IRQ_REFRESH_SKIP


def test_boundary_when_count_reaches_at_least_the_period():
    model = im.IbModel()
    segment = im.Segment(im.Mode(n=4, klog=4, m=1, p=4, r=4, train=1), None, None, None)
    model.update_period = 10
    for frame in range(1, 7):
        model.update_boundary(segment, frame, [None])
    assert segment.boundaries == []

    # lowered below the count, it fires at the next frame and the count restarts
    model.update_period = 5
    for frame in range(7, 13):
        model.update_boundary(segment, frame, [None])
    assert segment.boundaries == [(7, "empty"), (12, "empty")]


def test_boundary_while_prepared_is_not_counted():
    model = im.IbModel()
    segment = im.Segment(im.Mode(n=4, klog=4, m=1, p=4, r=4, train=1), None, None, None)
    model.update_period = 1
    model.eff_override = 0
    model.last_refresh = 0
    model.frames_in = 1
    model.prepared = im.Mode(n=4, klog=5, m=1, p=4, r=4, train=1)
    model.update_boundary(segment, 1, [None])
    assert segment.boundaries == [(1, "prepared")]
    assert model.refresh_skip_cnt == 0 and not model.irq_status & im.IRQ_REFRESH_SKIP
    assert model.running is None and model.refresh_cnt == 0


def test_switch_window_variants():
    segments = [{"n": 4, "k": 16, "m": 2, "p": 4, "r": 4, "train": 1, "frames": 45,
                 "signal": {"kind": "array", "peak_rms": 0.2, "noise": True,
                            "sources": [{"angle": 35, "power_db": 50}, {"angle": -50, "power_db": 50}]}}]
    scenario = refresh_scenario(segments=segments, window=3, period_at=[{"frame": 24, "value": 19}], wait=[])
    model = scenario.model
    segment = model.segments[0]
    y = model.outputs()[0][1]
    hop = segment.mode.hop
    for refresh in segment.refreshes[:1]:
        variants = model.switch_outputs(segment, refresh, 3)
        assert np.array_equal(variants[0], y)
        for variant in variants[1:]:
            changed = np.flatnonzero(np.any(variant != y, axis=(1, 2)))
            assert len(changed)
            assert changed[0] // hop >= refresh.frame + 1 - (im.SYN_FRAMES - 1)
            assert changed[-1] // hop <= refresh.frame + 2
    assert [(number, first) for number, first, *_ in scenario.switched] == [(0, 25)]
    scenario = refresh_scenario(segments=segments, window=8, period_at=[{"frame": 24, "value": 19}], wait=[])
    assert [refresh.window for refresh in scenario.model.segments[0].refreshes] == [5, 0]
    scenario = refresh_scenario(segments=segments, window=8, period_at=[{"frame": 24, "value": 30}], wait=[])
    assert [refresh.window for refresh in scenario.model.segments[0].refreshes] == [0]


def test_delay_table_access():
    model = im.IbModel()
    model.write(im.TBL_SEL, im.TBL_DELAY)
    model.write(im.TBL_ADDR, im.delay_addr(7, 15))
    assert not model.write(im.TBL_DATA, 0xA5800001)
    assert model.tbl_addr == im.delay_addr(8, 0)
    assert not model.write(im.TBL_DATA, 0x007FFFFF)
    model.write(im.TBL_ADDR, im.delay_addr(7, 15))
    assert model.read(im.TBL_DATA) == (0xFF800001, False)
    assert model.read(im.TBL_DATA) == (0x007FFFFF, False)
    model.write(im.TBL_ADDR, im.delay_addr(im.DELAY_ROWS, 0))
    assert model.write(im.TBL_DATA, 1)
    model.write(im.TBL_ADDR, im.delay_addr(im.DELAY_ROWS, 0))
    assert model.read(im.TBL_DATA) == (0, True)
    model.running = (None, None)
    model.write(im.TBL_ADDR, im.delay_addr(8, 0))
    assert model.read(im.TBL_DATA) == (0, True)
    assert model.read(im.JOB_STATUS) == (1, False)


def test_delay_beam_rows_while_busy():
    model = im.IbModel()
    model.running = (None, None)
    model.write(im.TBL_SEL, im.TBL_DELAY)
    model.write(im.TBL_ADDR, im.delay_addr(0, 3))
    assert not model.write(im.TBL_DATA, 0x123)
    model.write(im.TBL_ADDR, im.delay_addr(0, 3))
    assert model.read(im.TBL_DATA) == (0x123, False)
    model.running = None
    model.scan = True
    model.write(im.TBL_ADDR, im.delay_addr(im.BEAM_MAX - 1, 0))
    assert not model.write(im.TBL_DATA, 0x456)
    model.write(im.TBL_ADDR, im.delay_addr(im.BEAM_MAX, 0))
    assert model.write(im.TBL_DATA, 0x789)


def test_adaptive_register_resets():
    model = im.IbModel()
    expected = {im.UPDATE_PERIOD: 0, im.EPS: 0x0010, im.S_FLOOR: 0x0001, im.FC_FS: 0, im.JOB_STATUS: 0,
                im.REFRESH_SKIP_CNT: 0, im.REFRESH_CNT: 0}
    for addr, value in expected.items():
        assert model.read(addr) == (value, False)
    model.write(im.FC_FS, 0xF1234567)
    model.write(im.EPS, 0x12345678)
    assert model.read(im.FC_FS) == (0xF1234567, False) and model.read(im.EPS) == (0x5678, False)

import math
import os
import re
import sys
from fractions import Fraction

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import reference  # noqa: E402
import sgr  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
FULL = (1 << 19) - 1
LAMBDAS = [0x8000, 0xFF00, 0xFFFF]
M = sgr.PF_M_W
TOP = 1 << (M - 1)  # smallest normalized mantissa


def pf_random(rng):
    return (int(rng.integers(TOP, 2 * TOP)), int(rng.integers(-60, 60)))


def gaussian_row(rng, n, rms):
    values = np.round(rms * rng.standard_normal((n, 2))).astype(np.int64)
    return [(int(re), int(im)) for re, im in np.clip(values, -FULL - 1, FULL)]


def to_complex(x):
    return np.array([complex(re, im) for re, im in x])


def swept_bin(state, k):
    return (all(d == 0 for d in state.d[k]) and state.e[k] == 0 and state.t[k] == 0
            and all(u == sgr.ZERO for row in state.u[k] for u in row))


# PACKAGE CONSTANTS
def test_constants_match_package():
    text = open(os.path.join(ROOT, "rtl", "ib_pkg.sv")).read()
    for name in ["SGR_X_W", "SGR_U_W", "SGR_U_FRAC", "SGR_D_W", "SGR_UP_GAP", "PF_M_W", "PF_E_W",
                 "PF_W_INF", "NRG_W", "EXP_W", "EXP_MIN", "EXP_MAX", "SHIFT_W", "LAMBDA_W"]:
        found = re.search(r"localparam int (?:unsigned|signed) %s = (-?\d+);" % name, text)
        assert found, name
        assert int(found.group(1)) == getattr(sgr, name), name
    assert "SGR_HEAD = SGR_D_W - 2;" in text
    assert sgr.SPEC.head == sgr.SGR_D_W - 2


# PE FLOAT
def test_pf_of_truncates():
    rng = np.random.default_rng(1)
    values = [1, 2, 3, TOP - 1, TOP, 2 * TOP - 1, 2 * TOP, (1 << 47) + 12345]
    values += [int(v) for v in rng.integers(1, 1 << 62, 300, dtype=np.int64)]
    assert sgr.pf_of(0) == (0, 0)
    for a in values:
        m, x = sgr.pf_of(a)
        assert TOP <= m < 2 * TOP
        value = sgr.pf_value((m, x))
        assert value <= a < value + Fraction(2) ** x


def test_pf_mul_add_against_rationals():
    rng = np.random.default_rng(2)
    for _ in range(2000):
        a, b = pf_random(rng), pf_random(rng)
        exact = sgr.pf_value(a) * sgr.pf_value(b)
        m, x = sgr.pf_mul(a, b)
        assert TOP <= m < 2 * TOP
        assert sgr.pf_value((m, x)) <= exact < sgr.pf_value((m, x)) + Fraction(2) ** x

        b = (b[0], a[1] - int(rng.integers(0, 30)))
        exact = sgr.pf_value(a) + sgr.pf_value(b)
        m, x = sgr.pf_add(a, b)
        assert TOP <= m < 2 * TOP
        assert sgr.pf_value((m, x)) <= exact < sgr.pf_value((m, x)) + 2 * Fraction(2) ** x
        assert sgr.pf_add(b, a) == (m, x)
    assert sgr.pf_mul((0, 0), (TOP, 5)) == (0, 0)
    assert sgr.pf_add((TOP, 30), (TOP, 30 - M)) == (TOP, 30)
    assert sgr.pf_add((TOP, 30), (2 * TOP - 1, 31 - M)) == (TOP + 1, 30)


def test_pf_rcp_is_floor_of_quotient():
    rng = np.random.default_rng(3)
    mantissas = [TOP, TOP + 1, TOP + 2, 3 << (M - 2), 2 * TOP - 2, 2 * TOP - 1]
    mantissas += [int(v) for v in rng.integers(TOP, 2 * TOP, 3000)]
    for m in mantissas:
        x = int(rng.integers(-40, 40))
        rm, rx = sgr.pf_rcp((m, x))
        assert TOP <= rm < 2 * TOP
        assert rm * Fraction(2) ** (rx + 2 * M - 1 + x) == (1 << (2 * M - 1)) // m
        exact = 1 / sgr.pf_value((m, x))
        assert sgr.pf_value((rm, rx)) <= exact < sgr.pf_value((rm, rx)) + Fraction(2) ** rx
    assert sgr.pf_rcp((TOP, 1 - M)) == (TOP, 1 - M)


def test_pf_sh_and_int():
    rng = np.random.default_rng(4)
    for _ in range(2000):
        a = pf_random(rng)
        a = (a[0], int(rng.integers(-40, 10)))
        assert sgr.pf_sh(a, 7) == (a[0], a[1] + 7)
        exact = sgr.pf_value(a)
        got = sgr.pf_int(a)
        assert exact - Fraction(1, 2) < got <= exact + Fraction(1, 2)
    assert sgr.pf_int((3 << 22, -23)) == 2
    assert sgr.pf_int((1 << 23, -24)) == 1
    assert sgr.pf_int(((1 << 23) - 1 + (1 << 23), -25)) == 0


# FRAME SELECTION AND WORDS
def test_select_frames():
    assert sgr.select_frames(10, 3, True) == [0, 3, 6, 9]
    assert sgr.select_frames(4, 1, True) == [0, 1, 2, 3]
    assert sgr.select_frames(10, 3, False) == []


def test_state_words():
    rng = np.random.default_rng(5)
    state = sgr.TrainState(4, 16)
    for _ in range(3):
        state.train_row(5, gaussian_row(rng, 4, 100.0), 0xFF00)
    d, u, e, t = state.factor(5)
    assert e < 0
    assert state.words(5, 1, 0) == [e & 0xFFFFFFFF, t & 0xFFFFFFFF, t >> 32, 0]
    assert state.words(5, 2, 2) == [d[2] & 0xFFFFFFFF, d[2] >> 32, state.q[5][2][0],
                                    state.q[5][2][1] & 0xFFFFFFFF]
    re, im = u[1][3]
    assert state.words(5, 1, 3) == [re & 0xFFFFFFFF, im & 0xFFFFFFFF, 0, 0]
    assert sgr.to_signed(state.words(5, 1, 3)[0], 32) == re
    for j, i in [(2, 0), (3, 1), (4, 0), (0, 4), (1, 1 + 4)]:
        assert state.words(5, j, i) == [0, 0, 0, 0]
    assert state.words(16, 0, 0) == [0, 0, 0, 0]
    assert state.words(4, 0, 0) == [0, 0, 0, 0]
    assert state.words(4, 1, 0) == [0, 0, 0, 0]


# ZERO DIAGONAL CASES
def u_bound(ratio):
    """One LSB of u, or the mantissa's truncation of kap when that is larger."""
    return max(2.0 ** -sgr.SGR_U_FRAC, abs(ratio) * 2.0 ** (1 - M))


def test_swept_row_is_absorbed_at_first_nonzero_element():
    state = sgr.TrainState(4, 2)
    x = [(3000, -1200), (-4500, 700), (100, 2500), (-2000, -2999)]
    shift, exp = state.train_row(0, x, 0xFF00)
    assert shift == exp and exp < 0
    d, u, _, _ = state.factor(0)
    assert d[0] > 0 and d[1:] == [0, 0, 0]
    assert d[0] == sgr.rnd(sgr.row_energy(x[:1]), exp)
    ratio = to_complex(x) / complex(*x[0])
    for i in range(1, 4):
        got = complex(*u[0][i]) / (1 << sgr.SGR_U_FRAC)
        assert abs(got - ratio[i]) <= u_bound(ratio[i])
    assert all(u[j][i] == sgr.ZERO for j in range(1, 4) for i in range(4))


def test_zero_diagonal_and_zero_head_passes_the_row():
    state = sgr.TrainState(4, 2)
    x = [(0, 0), (-4500, 700), (100, 2500), (-2000, -2999)]
    _, exp = state.train_row(0, x, 0xFF00)
    d, u, _, _ = state.factor(0)
    # The gain of the row's first visit is exactly 1, so d is pf(p) scaled.
    power = sgr.pf_sh(sgr.pf_of(sgr.row_energy(x[1:2])), -exp)
    assert d[0] == 0 and d[1] == sgr.pf_int(power) and d[2:] == [0, 0]
    assert all(u[0][i] == sgr.ZERO for i in range(4))
    ratio = to_complex(x) / complex(*x[1])
    for i in range(2, 4):
        assert abs(complex(*u[1][i]) / (1 << sgr.SGR_U_FRAC) - ratio[i]) <= u_bound(ratio[i])


def test_absorbed_row_changes_nothing_but_lambda():
    lam = 0x8000
    state = sgr.TrainState(4, 1)
    state.d[0] = [1, 1, 1 << 20, 1 << 21]
    state.q[0] = [sgr.pf_rcp(sgr.pf_of(d)) for d in state.d[0]]
    state.u[0][0][1] = ((1 << 23) - 1, 0)
    state.u[0][2][3] = (12345, -6789)
    state.t[0] = 1 << 30
    before = [list(row) for row in state.u[0]]
    x = [(1 << 17, 0), (0, 0), (500, 20), (-300, 70)]
    shift, exp = state.train_row(0, x, lam)
    assert (shift, exp) == (0, 0)
    assert state.d[0][2:] == [sgr.rnd(lam << 20, 16), sgr.rnd(lam << 21, 16)]
    assert state.u[0][2] == before[2]
    assert state.u[0][0][1] != before[0][1]


# EXPONENT
def test_all_zero_bin_never_shifts():
    state = sgr.TrainState(6, 4)
    zero = [(0, 0)] * 6
    for _ in range(3000):
        assert state.train_row(2, zero, 0x8000) == (0, 0)
    assert swept_bin(state, 2)


def test_full_scale_jammer_forces_down_shift():
    rng = np.random.default_rng(6)
    n = 8
    steering = np.exp(-1j * np.pi * np.sin(np.radians(35.0)) * np.arange(n))
    rows = warm_rows(n)
    for t in range(600):
        x = gaussian_row(rng, n, 200.0)
        if t >= 300:
            jam = 0.7 * FULL * np.exp(2j * np.pi * rng.random()) * steering
            x = [(max(-FULL - 1, min(FULL, re + int(round(v.real)))),
                  max(-FULL - 1, min(FULL, im + int(round(v.imag))))) for (re, im), v in zip(x, jam)]
        rows.append(x)
    result = check_rows(n, 0xFF00, rows)
    assert result["shifts"][n + 300] > 0
    assert result["state"].e[0] > 0
    assert_within_bounds(result)


def test_muted_element_does_not_stop_the_others():
    n, muted = 6, 2
    live = [j for j in range(n) if j != muted]
    result = check_rows(n, 0xFF00, random_rows(n, 600, 7, live))
    assert_within_bounds(result)
    d, u, _, _ = result["state"].factor(0)
    assert d[muted] == 0 and all(v == sgr.ZERO for v in u[muted])
    assert all(d[j] > 0 for j in live)
    got = result["state"].covariance(0)
    assert np.all(got[muted] == 0) and np.all(got[:, muted] == 0)


@pytest.mark.parametrize("lam", [0x8000, 0xFFFF])
def test_lambda_extremes(lam):
    n = 4 if lam == 0xFFFF else 2
    state = sgr.TrainState(n, 1)
    assert_within_bounds(check_rows(n, lam, random_rows(n, 400, lam), state))
    before = list(state.d[0])
    state.train_row(0, [(0, 0)] * n, lam)
    assert state.d[0] == [sgr.rnd(lam * d, 16) for d in before]


# ACCURACY
def row_bound(before, after, shift, x, lam, widths=sgr.SPEC):
    """Bound on ||F_new - lam F_old - conj(x x^H)||_F from the formats, in LSBs of 2^-36."""
    d_old, u_old = before
    d_new, u_new, exp, _ = after
    n = len(x)
    energy = sgr.row_energy(x)
    unit = 2.0 ** exp
    scale = 2.0 ** -widths.u_frac
    ulp = 2.0 ** (1 - widths.man)
    half_u = math.sqrt(2) * scale / 2

    # PE float truncations
    shifted = [sgr.rnd(d, shift) for d in d_old]
    eta = (8 * n + 8) * ulp
    if shift > 0:
        # q comes from the unshifted d, so it misses the rounding of ds
        eta += sum(0.5 / (ds - 0.5) for ds in shifted if ds > 0)
    total = eta * energy

    stream = math.sqrt(energy) + n * math.sqrt(n)
    for j in range(n):
        # d roundings
        norm2 = 1.0 + sum((u_new[j][i][0] ** 2 + u_new[j][i][1] ** 2) * scale * scale for i in range(j + 1, n))
        gain = abs(d_new[j] - lam / 65536 * shifted[j])
        rounding = (1.0 if shift <= 0 else 1.5)
        total += unit * (rounding + eta * gain) * norm2

        # u roundings
        moved = [math.hypot(u_new[j][i][0] - u_old[j][i][0], u_new[j][i][1] - u_old[j][i][1]) * scale
                 for i in range(j + 1, n)]
        rho = math.sqrt(sum((half_u + eta * step) ** 2 for step in moved))
        total += unit * d_new[j] * (2 * math.sqrt(norm2) * rho + rho * rho)

        # stream roundings
        lost = math.sqrt((n - 1 - j) / 2)
        total += 2 * stream * lost + lost * lost
    return total


def warm_rows(n, live=None):
    """Identity rows on the live elements, so no first-row ratio reaches the u range."""
    rows = []
    for j in live if live is not None else range(n):
        x = [(0, 0)] * n
        x[j] = (4096, 0)
        rows.append(x)
    return rows


def random_rows(n, count, seed, live=None):
    rng = np.random.default_rng(seed)
    rows = warm_rows(n, live)
    while len(rows) < count:
        x = gaussian_row(rng, n, 2.0 ** rng.uniform(6, 16.5))
        if live is not None:
            x = [v if j in live else (0, 0) for j, v in enumerate(x)]
        rows.append(x)
    return rows


def check_rows(n, lam, rows, state=None):
    """Defects over their bounds per row, and final errors against float64, for one trained bin."""
    state = state or sgr.TrainState(n, 1)
    lam_f = lam / 65536
    snapshots = []
    previous = np.zeros((n, n), dtype=complex)
    energy = accumulated = trace_slack = 0.0
    worst = worst_trace = worst_register = 0.0
    shifts = []
    limit = (1 << (sgr.SGR_U_W - 1)) - 1
    for x in rows:
        before = ([d for d in state.d[0]], [list(row) for row in state.u[0]])
        shift, exp = state.train_row(0, x, lam)
        shifts.append(shift)
        after = state.factor(0)
        assert all(abs(part) < limit for row in after[1] for v in row for part in v)
        assert max(after[0]) < 1 << (sgr.SGR_D_W - 1)
        assert after[3] < (1 << sgr.SGR_D_W) - 1

        v = to_complex(x)
        current = state.covariance(0)
        change = current - lam_f * previous - np.outer(v, v.conj()).conj()
        bound = row_bound(before, after, shift, x, lam) + 2.0 ** -40 * np.linalg.norm(current)
        worst = max(worst, np.linalg.norm(change) / bound)
        worst_trace = max(worst_trace, abs(np.trace(change)) / bound)
        accumulated = lam_f * accumulated + bound

        energy = lam_f * energy + sgr.row_energy(x)
        trace_slack = lam_f * trace_slack + 1.5 * 2.0 ** exp
        worst_register = max(worst_register, abs(after[3] * 2.0 ** exp - energy) / trace_slack)
        previous = current
        snapshots.append(v)

    d, u = reference.weighted_factor(snapshots, lam_f)
    want = (u.conj().T * d) @ u
    error = np.linalg.norm(previous - want)
    trace_error = abs(np.trace(previous).real - energy)
    return dict(row=worst, row_trace=worst_trace, register=worst_register,
                factor=error / accumulated, energy=trace_error / accumulated,
                relative=error / np.linalg.norm(want), energy_relative=trace_error / energy,
                shifts=shifts, state=state)


def assert_within_bounds(result):
    for key in ["row", "row_trace", "factor", "energy", "register"]:
        assert result[key] <= 1.0, (key, result[key])


@pytest.mark.parametrize("n", [2, 5, 11, 16])
@pytest.mark.parametrize("lam", [0xFF00, 0xFFFF])
def test_factor_and_energy_within_format_bound(n, lam):
    assert_within_bounds(check_rows(n, lam, random_rows(n, 1000 if n < 11 else 400, n * 7 + lam)))


def test_exponent_ceiling():
    """The most energetic legal row with the slowest forgetting settles the block exponent well
    below EXP_MAX, and no shift up leaves a saturated trace, so neither limit is reached from
    the ports."""
    full = 1 << (sgr.DP_FRAC + 1)  # -2 in both parts of a 20-bit X'
    energy = sgr.ELEM_MAX * 2 * full * full
    state = sgr.TrainState(2, 1)
    exponents = set()
    for _ in range(200000):
        _, exp = state.admit(0, energy, 0xFFFF)
        exponents.add(exp)
    assert max(exponents) == 23
    assert state.t[0] < 1 << sgr.SGR_HEAD

    rng = np.random.default_rng(5)
    ups = 0
    for _ in range(50000):
        row = 0 if rng.random() < 0.3 else int(rng.integers(1, 1 << int(rng.integers(1, 44))))
        lam = int(rng.choice([0, 1, 0x8000, 0xFF00, 0xFFFF]))
        shift, _ = state.admit(0, row, lam)
        if shift < 0:
            ups += 1
            assert state.t[0] < 1 << (sgr.SGR_HEAD + 1)
    assert ups > 1000

import math
import os
import re
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import stg  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
PHASE_BOUND = 1.27e-5  # rad
MAGNITUDE_BOUND = 1.39e-5
TIE_DISTANCE = 0.0009  # j = 91 comes nearest, 0.000999 from a tie
LSB = 2.0 ** -stg.STG_FRAC


def exact(fc, tau, k, k_log2):
    """exp(-j 2 pi (fc/Fs + k_s/K) tau) in float64, with the whole turns removed exactly."""
    freq = fc + (stg.signed_bin(k, k_log2) << (stg.FCFS_FRAC - k_log2))
    turns = (freq * tau) % (1 << 40)
    return np.exp(-2j * np.pi * turns / 2.0 ** 40)


def errors(got, want):
    got = complex(*got) * LSB
    return abs(np.angle(got * np.conj(want))), abs(abs(got) - 1)


# PACKAGE CONSTANTS
def test_constants_match_package():
    text = open(os.path.join(ROOT, "rtl", "ib_pkg.sv")).read()
    for name in ["DELAY_W", "DELAY_FRAC", "FCFS_W", "FCFS_FRAC", "STG_W", "STG_FRAC"]:
        found = re.search(r"localparam int unsigned %s = (\d+);" % name, text)
        assert found, name
        assert int(found.group(1)) == getattr(stg, name), name


# TABLE
def test_quarter_wave_table():
    assert len(stg.SINE) == 513 and len(stg.STEP) == 512
    assert stg.SINE[0] == 0 and stg.SINE[256] == round(2 ** 18 * math.sqrt(0.5))
    assert stg.SINE[512] == 1 << 18
    assert max(stg.SINE[:512]) < 1 << 18
    assert min(stg.STEP) >= 1 and max(stg.STEP) <= 805


def test_table_clear_of_rounding_ties():
    near = []
    for j in range(1, 513):
        scaled = 2 ** 18 * math.sin(math.pi * j / 1024)
        if abs(scaled - math.floor(scaled) - 0.5) <= TIE_DISTANCE:
            near.append(j)
    assert not near, near


def test_every_theta_within_bounds():
    """All 2^24 phases, plus half an LSB of the phase rounding."""
    worst_phase = worst_magnitude = 0.0
    chunk = 1 << 21
    for start in range(0, 1 << stg.THETA_W, chunk):
        theta = np.arange(start, start + chunk, dtype=np.int64)
        parts = stg.values_of_theta(theta)
        got = (parts[:, 0] + 1j * parts[:, 1]) * LSB
        want = np.exp(-2j * np.pi * theta / 2.0 ** stg.THETA_W)
        worst_phase = max(worst_phase, float(np.max(np.abs(np.angle(got * np.conj(want))))))
        worst_magnitude = max(worst_magnitude, float(np.max(np.abs(np.abs(got) - 1))))
    worst_phase += 2 * np.pi * 2.0 ** -25
    assert worst_phase <= PHASE_BOUND, worst_phase
    assert worst_magnitude <= MAGNITUDE_BOUND, worst_magnitude


def test_scalar_and_vector_forms_agree():
    rng = np.random.default_rng(1)
    theta = rng.integers(0, 1 << stg.THETA_W, 3000)
    theta = np.concatenate([theta, [0, 1, (1 << 22) - 1, 1 << 22, 1 << 23, 3 << 22, (1 << 24) - 1]])
    parts = stg.values_of_theta(theta.astype(np.int64))
    for index, value in enumerate(theta):
        assert stg.value_of_theta(int(value)) == tuple(int(part) for part in parts[index])


def test_cardinal_points():
    assert stg.value_of_theta(0) == (1 << 16, 0)
    assert stg.value_of_theta(1 << 22) == (0, -(1 << 16))
    assert stg.value_of_theta(1 << 23) == (-(1 << 16), 0)
    assert stg.value_of_theta(3 << 22) == (0, 1 << 16)
    assert all(abs(part) <= 1 << 16 for part in stg.value_of_theta(12345))


# REQUESTS
@pytest.mark.parametrize("k_log2", [4, 5, 6, 7])
def test_random_requests_against_float64(k_log2):
    rng = np.random.default_rng(k_log2)
    bins = 1 << k_log2
    limit = (1 << (stg.DELAY_W - 1))
    worst = [0.0, 0.0]
    for _ in range(1500):
        fc = int(rng.integers(-127 << stg.FCFS_FRAC, (127 << stg.FCFS_FRAC) + 1))
        tau = int(rng.integers(-limit, limit))
        k = int(rng.integers(0, bins))
        got = stg.value(fc, tau, k, k_log2)
        assert all(-(1 << (stg.STG_W - 1)) <= part < 1 << (stg.STG_W - 1) for part in got)
        phase_error, magnitude_error = errors(got, exact(fc, tau, k, k_log2))
        worst = [max(worst[0], phase_error), max(worst[1], magnitude_error)]
    assert worst[0] <= PHASE_BOUND and worst[1] <= MAGNITUDE_BOUND, worst


def test_bin_sign_and_float_frequency():
    """Bin k is centred at +k/K, so k >= K/2 steers a negative frequency."""
    fc = 3 << stg.FCFS_FRAC
    tau = int(0.37 * (1 << stg.DELAY_FRAC))
    for k_log2 in (4, 7):
        bins = 1 << k_log2
        for k in (1, bins // 2 - 1, bins // 2, bins - 1):
            freq = 3 + (k if k < bins // 2 else k - bins) / bins
            want = np.exp(-2j * np.pi * freq * tau / 2.0 ** stg.DELAY_FRAC)
            phase_error, _ = errors(stg.value(fc, tau, k, k_log2), want)
            assert phase_error < 2 * PHASE_BOUND


def test_request_serves_both_chains():
    rng = np.random.default_rng(2)
    delays = [int(v) for v in rng.integers(-(1 << 22), 1 << 22, 16)]
    fc = -(5 << 22)
    for k_log2 in (4, 5, 6, 7):
        bins = 1 << k_log2
        table = stg.steering_table(delays, fc, bins)
        for local in range(bins // 2):
            pair = stg.request(fc, delays, 7, local, k_log2)
            assert pair == [table[2 * local][7], table[2 * local + 1][7]]
            ks = [stg.signed_bin(2 * local + chain, k_log2) for chain in range(2)]
            assert ks[1] == ks[0] + 1


def test_zero_delay_is_one():
    for k_log2 in (4, 7):
        for k in range(1 << k_log2):
            assert stg.value(0x12345678, 0, k, k_log2) == (1 << 16, 0)

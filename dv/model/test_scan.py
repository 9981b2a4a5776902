import math
import os
import random
import re
import sys
from fractions import Fraction

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import fixed  # noqa: E402
import ib_model as im  # noqa: E402
import mvdr  # noqa: E402
import proto  # noqa: E402
import scan  # noqa: E402
import sgr  # noqa: E402
import slv  # noqa: E402
import stg  # noqa: E402
import vectors  # noqa: E402
from test_slv import copy_covariance, trained  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
F32_MAX = 0x7F7FFFFF
EPS = 0x0010
FLOOR = 1


def package(name):
    text = open(os.path.join(ROOT, "rtl", name)).read()
    return {key: int(value) for key, value in re.findall(r"localparam int unsigned (\w+) = (\d+);", text)}


def random_delays(rng, dirs, elements, span=1 << 20):
    return [[rng.randint(-span, span) for _ in range(elements)] for _ in range(dirs)]


def f32_round(value):
    """Fraction to the nearest binary32 word, ties to even; +Inf past the largest finite value."""
    if value == 0:
        return 0
    exponent = math.floor(math.log2(value))
    while Fraction(2) ** exponent > value:
        exponent -= 1
    while Fraction(2) ** (exponent + 1) <= value:
        exponent += 1
    exponent = max(exponent, -126)
    scaled = value / Fraction(2) ** (exponent - 23)
    whole = math.floor(scaled)
    rest = scaled - whole
    if rest > Fraction(1, 2) or rest == Fraction(1, 2) and whole % 2:
        whole += 1
    if whole == 1 << 24:
        whole, exponent = 1 << 23, exponent + 1
    if exponent > 127:
        return scan.F32_INF
    if whole < 1 << 23:
        return whole
    return (exponent + 127) << 23 | (whole - (1 << 23))


def f32_value(word):
    biased, man = word >> 23 & 0xFF, word & 0x7FFFFF
    if biased == 0:
        return Fraction(man) * Fraction(2) ** -149
    return Fraction(man | 1 << 23) * Fraction(2) ** (biased - 150)


# PACKAGE
def test_constants_match_package():
    top = package("ib_pkg.sv")
    assert top["SCN_GROUP_BINS"] == scan.SCN_GROUP_BINS
    assert top["SCAN_DIRS"] == scan.SCAN_DIRS
    assert top["F32_W"] == 32
    text = open(os.path.join(ROOT, "rtl", "ib_pkg.sv")).read()
    assert "DELAY_ROWS = BEAM_MAX + SCAN_DIRS" in text
    assert scan.SCAN_ROW0 == im.BEAM_MAX


# BINARY32
def test_binary32_edges():
    one = (1 << 23, -23)
    assert scan.binary32(one, 0) == 0x3F800000
    assert scan.binary32(one, 0, zero=True) == scan.F32_INF
    assert scan.binary32(((1 << 24) - 1, -23), 127) == F32_MAX  # just below 2^128
    assert scan.binary32(one, 128) == scan.F32_INF  # exactly 2^128
    assert scan.binary32(one, -126) == 0x00800000  # smallest normal
    assert scan.binary32(((1 << 24) - 1, -23), -127) == 0  # just below 2^-126
    assert scan.binary32((0xABCDEF, -23 - 40), 31) == (127 - 9) << 23 | 0x2BCDEF


def test_binary32_exact_and_clamped():
    rng = random.Random(5)
    for _ in range(20000):
        r = (rng.randrange(1 << 23, 1 << 24), rng.randint(-400, 300))
        exp = rng.randint(sgr.EXP_MIN, sgr.EXP_MAX)
        word = scan.binary32(r, exp)
        value = Fraction(r[0]) * Fraction(2) ** (r[1] + exp)
        if value >= Fraction(2) ** 128:
            assert word == scan.F32_INF
        elif value < Fraction(2) ** -126:
            assert word == 0
        else:
            assert f32_value(word) == value


def test_binary32_rejects_zero_mantissa():
    with pytest.raises(ValueError):
        scan.binary32((0, 0), 0)


# STEERING
def test_steering_rows_match_generator():
    rng = random.Random(7)
    for _ in range(40):
        bins = 1 << rng.randint(4, 7)
        fc = rng.randint(-(1 << 31), (1 << 31) - 1)
        delays = [[rng.randint(-(1 << 23), (1 << 23) - 1) for _ in range(3)] for _ in range(2)]
        rows = scan.steering_rows(delays, fc, bins)
        for direction, row in enumerate(delays):
            table = stg.steering_table(row, fc, bins)
            assert rows[direction].tolist() == [[list(value) for value in values] for values in table]


# FORWARD SOLVE
@pytest.mark.parametrize("elements,bins", [(5, 32), (16, 16)])
def test_results_are_the_solver_values(elements, bins):
    """r is rcp of the forward s that slv.backward normalizes with, for the loaded copy of a refresh."""
    state = trained(elements, bins, 3 * elements, seed=elements)
    rng = random.Random(elements)
    delays = random_delays(rng, 6, elements)
    steering = scan.steering_rows(delays, 4 << 24, bins)
    for k in range(bins):
        copy = slv.load(state, k, EPS, FLOOR)
        results = scan.bin_results(state, k, steering, EPS, FLOOR)
        for direction, (r, zero, exp) in enumerate(results):
            values = [tuple(int(part) for part in value) for value in steering[direction, k]]
            _, s = slv.forward(copy, values)
            assert not zero and exp == state.e[k]
            man, x = sgr.pf_rcp(s)
            pad = scan.F32_MAN_W + 1 - sgr.PF_M_W
            assert r == (man << pad, x - pad)


def test_spectrum_against_float64():
    """P within 1e-4 of 1 / (a^H R^-1 a) in float64 from the same loaded working copy."""
    elements, bins = 6, 16
    state = trained(elements, bins, 40, seed=11)
    rng = random.Random(11)
    delays = random_delays(rng, 12, elements)
    steering = scan.steering_rows(delays, 3 << 24, bins)
    words = scan.spectrum(state, delays, 3 << 24, EPS, FLOOR)
    values = scan.as_float(words).astype(float)
    for k in range(bins):
        copy = slv.load(state, k, EPS, FLOOR)
        loaded = copy_covariance(copy, state.e[k]) * 2.0 ** -36
        for direction in range(len(delays)):
            a = (steering[direction, k, :, 0] + 1j * steering[direction, k, :, 1]) / float(1 << stg.STG_FRAC)
            expected = 1.0 / np.real(np.vdot(a, np.linalg.solve(np.conj(loaded), a)))
            assert abs(values[direction, k] / expected - 1) < 1e-4


def test_swept_bin_gives_floor_over_n():
    """U = I and d near s_floor, so P = S_FLOOR 2^-36 / N."""
    elements, bins = 4, 16
    state = sgr.TrainState(elements, bins)
    delays = random_delays(random.Random(3), 3, elements)
    for floor in (1, 0x1234, 0xFFFF):
        values = scan.as_float(scan.spectrum(state, delays, 1 << 24, EPS, floor)).astype(float)
        assert np.allclose(values, floor * 2.0 ** -36 / elements, rtol=1e-5)


def test_zero_loading_gives_inf():
    """A swept bin with no loading keeps zero pivots, s = 0 and P = +Inf."""
    state = sgr.TrainState(3, 16)
    words = scan.spectrum(state, random_delays(random.Random(4), 2, 3), 0, 0, 0)
    assert np.all(words == scan.F32_INF)
    assert all(zero for _, zero, _ in scan.bin_results(state, 5, scan.steering_rows([[0, 0, 0]], 0, 16), 0, 0))


def test_states_per_group():
    elements, bins = 4, 32
    early = trained(elements, bins, 8, seed=1)
    late = trained(elements, bins, 12, seed=1)
    delays = random_delays(random.Random(2), 4, elements)
    mixed = scan.spectrum([early, late], delays, 1 << 24, EPS, FLOOR)
    assert np.array_equal(mixed[:, :16], scan.spectrum(early, delays, 1 << 24, EPS, FLOOR)[:, :16])
    assert np.array_equal(mixed[:, 16:], scan.spectrum(late, delays, 1 << 24, EPS, FLOOR)[:, 16:])


# BIN SUMS
def test_sums_in_bin_order():
    """1 + 2^-24 ties to 1 at every step, so the small terms vanish only in increasing k."""
    words = np.zeros((2, 17), dtype=np.uint32)
    words[0, 0] = 0x3F800000
    words[0, 1:] = 0x33800000  # 2^-24
    words[1] = words[0, ::-1]
    total = scan.sums(words)
    assert total[0] == 0x3F800000
    assert total[1] == 0x3F800008  # 16 x 2^-24 first, then 1 + 2^-20


def test_sums_overflow_and_inf():
    words = np.array([[F32_MAX, F32_MAX], [F32_MAX, 0x73000000], [F32_MAX, 0x72FFFFFF],
                      [0, scan.F32_INF], [scan.F32_INF, scan.F32_INF], [0, 0]], dtype=np.uint32)
    assert scan.sums(words).tolist() == [scan.F32_INF, scan.F32_INF, F32_MAX, scan.F32_INF, scan.F32_INF, 0]


def test_sums_round_to_nearest_even():
    """Each addition is the exact sum rounded to nearest even, checked with rationals."""
    rng = random.Random(9)
    words = np.zeros((300, 16), dtype=np.uint32)
    for direction in range(words.shape[0]):
        centre = rng.randint(60, 190)
        for k in range(16):
            words[direction, k] = rng.randint(max(1, centre - 30), min(254, centre + 30)) << 23 | rng.getrandbits(23)
    for direction, word in enumerate(scan.sums(words).tolist()):
        total = words[direction, 0]
        for k in range(1, 16):
            total = f32_round(f32_value(int(total)) + f32_value(int(words[direction, k])))
        assert word == total


# LAYOUT
def beat_of(image, byte_address):
    return image[byte_address // 16] >> (32 * (byte_address // 4 % 4)) & 0xFFFFFFFF


@pytest.mark.parametrize("bins,dirs,base", [(16, 256, 0), (64, 5, 0x1000_0040), (128, 3, 0xFFFF_0000)])
def test_layout_per_bin(bins, dirs, base):
    words = np.arange(dirs * bins, dtype=np.uint32).reshape(dirs, bins) + 1
    image = scan.image(words, base)
    assert len(image) == dirs * bins // 4
    for direction in range(dirs):
        for k in range(bins):
            address = base + 64 * (dirs * (k // 16) + direction) + 4 * (k % 16)
            assert beat_of(image, address) == words[direction, k]
    jobs = scan.jobs(base, bins, dirs, False)
    assert jobs[0][0] == base // 16 and all(beats == 4 * dirs for _, beats in jobs)
    covered = [address + beat for address, beats in jobs for beat in range(beats)]
    assert covered == sorted(image)


@pytest.mark.parametrize("dirs", [1, 4, 6, 181, 256])
def test_layout_summed(dirs):
    rng = np.random.default_rng(dirs)
    words = (rng.integers(100, 140, (dirs, 32)) << 23).astype(np.uint32)
    base = 0x2000_0010
    image = scan.image(words, base, summed=True)
    total = scan.sums(words)
    assert sorted(image) == list(range(base // 16, base // 16 + -(-dirs // 4)))
    assert scan.jobs(base, 32, dirs, True) == [(base // 16, len(image))]
    for direction in range(-(-dirs // 4) * 4):
        expected = total[direction] if direction < dirs else 0
        assert beat_of(image, base + 4 * direction) == expected


def test_layout_rejects_unaligned_base():
    with pytest.raises(ValueError):
        scan.jobs(0x104, 16, 1, False)


# TOP-LEVEL MODEL
def test_model_scan_reads_registers():
    model = im.IbModel()
    elements = model.active.n
    delays = random_delays(random.Random(6), 3, elements)
    for direction, row in enumerate(delays):
        for element, tau in enumerate(row):
            model.delay[scan.SCAN_ROW0 + direction][element] = tau
    model.fc_fs = 0xFF00_0000  # -1.0
    state = trained(elements, model.active.k, 10, seed=6)
    words, image = scan.model_scan(model, 2, 0x40, state=state)
    assert np.array_equal(words, scan.spectrum(state, delays, -(1 << 24), model.eps, model.s_floor))
    assert image == scan.image(words, 0x40)
    with pytest.raises(ValueError):
        scan.model_scan(model, 3, 0, state=state)


# CAPON SCENARIO
def test_capon_matches_qr_solve():
    rng = np.random.default_rng(12)
    rows = rng.standard_normal((50, 5)) + 1j * rng.standard_normal((50, 5))
    steer = np.exp(-2j * np.pi * np.outer(rng.uniform(0, 1, 7), np.arange(5)))
    values = mvdr.capon(rows, steer, 0.98, 3.0)
    factor = mvdr.loaded_factor(rows, 0.98, 3.0)
    for direction, a in enumerate(steer):
        _, s = mvdr.solve(factor, a)
        assert abs(values[direction] * s - 1) < 1e-12


def test_peaks():
    assert mvdr.peaks([3, 1, 2, 2, 0, 5]) == [5, 0, 2]
    assert mvdr.peaks([0, 1, 4, 1, 0, 2, 1], count=2) == [2, 5]


def trained_scenario(scenario):
    h, _ = proto.load(mvdr.CASES, scenario.k)
    cal = np.zeros((scenario.n, scenario.k, 2), dtype=np.int64)
    cal[..., 0] = 1 << 14
    ints = fixed.front(scenario.samples, scenario.frames, h, cal)
    state = sgr.TrainState(scenario.n, scenario.k)
    for frame in range(scenario.frames):
        block = ints[frame].tolist()
        for k in range(scenario.k):
            state.train_row(k, [tuple(block[element][k]) for element in range(scenario.n)], scenario.lam)
    return state, ints[:, :, scenario.bin, 0] + 1j * ints[:, :, scenario.bin, 1]


def test_thesis_scenario_is_legal():
    scenario = mvdr.thesis_scenario()
    mode = im.Mode(n=scenario.n, klog=scenario.k.bit_length() - 1, m=scenario.m, p=scenario.p,
                   r=scenario.r, train=1)
    assert im.legality(mode) == 0
    assert scenario.samples.shape == (scenario.frames * scenario.k // 2, scenario.n, 2)
    assert np.abs(scenario.samples).max() < 1 << 15
    assert len(scenario.delays) == 181 and scenario.frames == 120
    assert all(abs(tau) < 1 << 23 for row in scenario.delays for tau in row)


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_thesis_peaks(seed):
    """The binary32 spectrum of the source bin peaks within one degree of the float64 spectrum
    of the same snapshots, and both find the sources."""
    scenario = mvdr.thesis_scenario(seed)
    state, rows = trained_scenario(scenario)
    assert np.array_equal(rows, mvdr.thesis_rows(scenario))
    words = scan.spectrum(state, scenario.delays, scenario.fc_fs, EPS, FLOOR)
    block = scan.as_float(words[:, scenario.bin]).astype(float)
    exact = mvdr.thesis_reference(scenario, rows, EPS, FLOOR)
    found = mvdr.peak_angles(scenario, block)
    expected = mvdr.peak_angles(scenario, exact)
    level = np.max(np.abs(10 * np.log10(block / exact)))
    print(f"THESIS seed {seed}: peaks {found} against float64 {expected}, level within {level:.5f} dB")
    assert all(abs(one - other) <= 1.0 for one, other in zip(found, expected))
    assert all(abs(one - source) <= 3.0 for one, source in zip(expected, scenario.sources))


def test_thesis_through_the_top_level_model():
    """The registers and frames of the scenario through ib_model give the same rows, state and scan."""
    scenario = mvdr.thesis_scenario()
    model = im.IbModel()
    host = vectors.Host(model)
    mode = im.Mode(n=scenario.n, klog=scenario.k.bit_length() - 1, m=scenario.m, p=scenario.p,
                   r=scenario.r, train=1)
    h, g = proto.load(mvdr.CASES, mode.k)
    cal = np.zeros((mode.k, mode.n, 2), dtype=np.int64)
    cal[..., 0] = 1 << 14
    vectors.load_tables(host, mode, h, g, cal)
    host.w(im.TBL_SEL, im.TBL_DELAY)
    for direction, row in enumerate(scenario.delays):
        for element, tau in enumerate(row):
            host.w(im.TBL_ADDR, im.delay_addr(scan.SCAN_ROW0 + direction, element))
            host.w(im.TBL_DATA, tau & 0xFFFFFF)
    host.w(im.FC_FS, scenario.fc_fs)
    host.w(im.LAMBDA, scenario.lam)
    host.w(im.MODE0, mode.mode0())
    host.w(im.MODE1, mode.mode1())
    host.w(im.MODE_CMD, 6)
    host.w(im.CTRL, im.CTRL_ENABLE | im.CTRL_TRAIN_EN)
    for frame in range(scenario.frames):
        model.frame(scenario.samples[frame * mode.hop:(frame + 1) * mode.hop])

    spectrum = model.spectrum()[:, :, scenario.bin]
    assert np.array_equal(spectrum[..., 0] + 1j * spectrum[..., 1], mvdr.thesis_rows(scenario))
    state, _ = trained_scenario(scenario)
    words, image = scan.model_scan(model, len(scenario.delays) - 1, 0x100)
    assert np.array_equal(words, scan.spectrum(state, scenario.delays, scenario.fc_fs, EPS, FLOOR))
    assert len(image) == 181 * 16 // 4


# SCHEDULED SCANS
SCHEDULED = im.Mode(n=2, klog=4, m=1, p=16, r=1, train=1)


def enter_mode(host, mode):
    h, g = proto.load(vectors.CASES, mode.k)
    cal = np.zeros((mode.k, mode.n, 2), dtype=np.int64)
    cal[..., 0] = 1 << 14
    vectors.load_tables(host, mode, h, g, cal)
    host.w(im.MODE0, mode.mode0())
    host.w(im.MODE1, mode.mode1())
    host.w(im.MODE_CMD, 6)


def run_frames(model, rng, count):
    """Frames in the mode in use. Returns the frames at which a scan started, each finished at once."""
    started = []
    for frame in range(count):
        mode = model.change[0] if model.change is not None else model.active
        model.frame(rng.integers(-4000, 4000, (mode.hop, mode.n, 2)))
        if model.segments[-1].settled is not None:
            model.change_ended()
        if model.scan is not None:
            started.append(frame)
            model.finish_scan()
            model.expect.clear()
    return started


def scheduling_model(seed=4):
    """A training mode past its change with every beam overridden, so that every frame is an update
    boundary decided with an empty solve set."""
    model = im.IbModel()
    host = vectors.Host(model)
    host.w(im.TBL_SEL, im.TBL_DELAY)
    for direction, row in enumerate(random_delays(random.Random(seed), 2, im.ELEM_MAX)):
        for element, tau in enumerate(row):
            host.w(im.TBL_ADDR, im.delay_addr(scan.SCAN_ROW0 + direction, element))
            host.w(im.TBL_DATA, tau & 0xFFFFFF)
    enter_mode(host, SCHEDULED)
    host.w(im.CTRL, im.CTRL_ENABLE)
    rng = np.random.default_rng(seed)
    run_frames(model, rng, im.SYN_FRAMES)
    assert model.segments[-1].settled is None
    host.w(im.UPDATE_PERIOD, 1)
    return model, host, rng


def scan_ctrl(period, last_dir=1, start=0):
    return start | last_dir << 8 | period << 16


def test_period_counts_from_its_write():
    model, host, rng = scheduling_model()
    assert run_frames(model, rng, 5) == []
    host.w(im.SCAN_CTRL, scan_ctrl(3))
    assert run_frames(model, rng, 9) == [2, 5, 8]
    assert model.scan_cnt == 3


def test_period_write_clears_a_count_in_progress():
    model, host, rng = scheduling_model()
    host.w(im.SCAN_CTRL, scan_ctrl(3))
    assert run_frames(model, rng, 2) == []
    host.w(im.SCAN_CTRL, scan_ctrl(2))
    assert run_frames(model, rng, 1) == []
    host.w(im.SCAN_CTRL, scan_ctrl(2, last_dir=0))
    assert run_frames(model, rng, 3) == [0, 2]


def test_refused_start_with_a_new_period_clears_the_count():
    model, host, rng = scheduling_model()
    host.w(im.SCAN_CTRL, scan_ctrl(2))
    model.frame(rng.integers(-4000, 4000, (SCHEDULED.hop, SCHEDULED.n, 2)))
    model.frame(rng.integers(-4000, 4000, (SCHEDULED.hop, SCHEDULED.n, 2)))
    assert model.scan is not None
    model.frame(rng.integers(-4000, 4000, (SCHEDULED.hop, SCHEDULED.n, 2)))
    assert model.scan_count == 1
    assert model.write(im.SCAN_CTRL, scan_ctrl(3, start=im.SCAN_START))
    assert model.reason == im.REASON_JOB
    assert model.scan_count == 0
    model.finish_scan()
    model.expect.clear()
    assert run_frames(model, rng, 6) == [2, 5]


def test_boundary_at_period_with_a_scan_running_is_dropped():
    model, host, rng = scheduling_model()
    host.w(im.SCAN_CTRL, scan_ctrl(1))
    model.frame(rng.integers(-4000, 4000, (SCHEDULED.hop, SCHEDULED.n, 2)))
    job = model.scan
    assert job is not None
    model.frame(rng.integers(-4000, 4000, (SCHEDULED.hop, SCHEDULED.n, 2)))
    assert model.scan is job
    assert model.scan_count == 0
    assert model.reason == 0


def test_period_zero_keeps_the_count_at_zero():
    model, host, rng = scheduling_model()
    host.w(im.SCAN_CTRL, scan_ctrl(0))
    assert run_frames(model, rng, 4) == []
    assert model.scan_count == 0
    host.w(im.SCAN_CTRL, scan_ctrl(2))
    assert run_frames(model, rng, 2) == [1]


def test_soft_reset_clears_the_count():
    model, host, rng = scheduling_model()
    host.w(im.SCAN_CTRL, scan_ctrl(3))
    assert run_frames(model, rng, 2) == []
    model.restart_allowed = True
    host.w(im.CTRL, im.CTRL_ENABLE | im.CTRL_SOFT_RESET)
    assert model.scan_count == 0

    # The boundary count starts again too, so the first boundary is the second frame.
    assert run_frames(model, rng, 5) == [3]
    assert len(model.segments) == 2


def test_mode_change_neither_clears_nor_advances_the_count():
    model, host, rng = scheduling_model()
    host.w(im.SCAN_CTRL, scan_ctrl(3))
    assert run_frames(model, rng, 2) == []
    other = im.Mode(n=3, klog=5, m=1, p=16, r=1, train=1)
    enter_mode(host, other)
    assert run_frames(model, rng, im.SYN_FRAMES) == []
    segment = model.segments[-1]
    assert segment.mode == other
    assert all(outcome == "prepared" for _, outcome in segment.boundaries)
    assert model.scan_count == 2
    assert run_frames(model, rng, 1) == [0]

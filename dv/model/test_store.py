import os
import random
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import dump  # noqa: E402
import ib_model as im  # noqa: E402
import proto  # noqa: E402
import scan  # noqa: E402
import sgr  # noqa: E402
import vectors  # noqa: E402
from test_scan import random_delays  # noqa: E402

OLD = im.Mode(n=4, klog=4, m=1, p=4, r=3, train=1)
NEW = im.Mode(n=3, klog=5, m=1, p=4, r=3, train=1)
SAME = im.Mode(n=4, klog=4, m=2, p=4, r=3, train=1)  # the old layout
SCAN_BASE = 0x1000
SDUMP_BASE = 0x8000


def change_mode(host, mode):
    h, g = proto.load(vectors.CASES, mode.k)
    cal = np.zeros((mode.k, mode.n, 2), dtype=np.int64)
    cal[..., 0] = 1 << 14
    vectors.load_tables(host, mode, h, g, cal)
    host.w(im.MODE0, mode.mode0())
    host.w(im.MODE1, mode.mode1())
    host.w(im.MODE_CMD, 6)


def noise_frame(rng, mode):
    return rng.integers(-4000, 4000, (mode.hop, mode.n, 2))


def run_modes(first_frames, second, second_frames, train_en, seed=3):
    """A model that trains OLD for first_frames, then changes to second and takes second_frames
    frames with CTRL.TRAIN_EN as train_en. Returns the model and the state OLD had trained."""
    rng = np.random.default_rng(seed)
    model = im.IbModel()
    host = vectors.Host(model)
    host.w(im.TBL_SEL, im.TBL_DELAY)
    for direction, row in enumerate(random_delays(random.Random(seed), 2, im.ELEM_MAX)):
        for element, tau in enumerate(row):
            host.w(im.TBL_ADDR, im.delay_addr(scan.SCAN_ROW0 + direction, element))
            host.w(im.TBL_DATA, tau & 0xFFFFFF)
    change_mode(host, OLD)
    host.w(im.CTRL, im.CTRL_ENABLE | im.CTRL_TRAIN_EN)
    for _ in range(first_frames):
        model.frame(noise_frame(rng, OLD))
    trained = model.train_state()
    change_mode(host, second)
    host.w(im.CTRL, im.CTRL_ENABLE | (im.CTRL_TRAIN_EN if train_en else 0))
    for _ in range(second_frames):
        model.frame(noise_frame(rng, second))
    return model, host, trained


def state_table(host, mode):
    host.w(im.TBL_SEL, im.TBL_STATE)
    words = []
    for bin_index in range(mode.k):
        for row in range(mode.n):
            host.w(im.TBL_ADDR, im.state_addr(bin_index, row, 0))
            words += [host.r(im.TBL_DATA) for _ in range(4 * mode.n)]
    return words


def trained_words(state):
    return [word for bin_index in range(state.k) for row in range(state.n) for column in range(state.n)
            for word in state.words(bin_index, row, column)]


# SWEEP AFTER A MODE CHANGE
def test_old_state_stays_until_the_new_mode_arrives():
    model, host, trained = run_modes(im.SYN_FRAMES, NEW, 0, False)
    assert model.active.n == OLD.n
    assert np.any(trained.d != 0)
    assert state_table(host, OLD) == trained_words(trained)


@pytest.mark.parametrize("train_en", [False, True])
def test_new_mode_reads_its_own_layout(train_en):
    """The store takes the new N and K at the change, so every bin that no row of the new mode has
    reached reads as swept, and the rows of the old mode are gone."""
    model, host, _ = run_modes(im.SYN_FRAMES, NEW, im.SYN_FRAMES, train_en)
    state = model.train_state()
    assert (state.n, state.k) == (NEW.n, NEW.k)
    expected = sgr.TrainState(NEW.n, NEW.k)
    if train_en:
        assert model.store_segment().trained()
        for frame, lam in model.store_segment().trained():
            spectrum = model.spectrum()[frame]
            for bin_index in range(NEW.k):
                row = [tuple(int(part) for part in spectrum[element, bin_index]) for element in range(NEW.n)]
                expected.train_row(bin_index, row, lam)
    else:
        assert not model.store_segment().trained()
        assert not any(state_table(host, NEW))
    assert state_table(host, NEW) == trained_words(expected)


def test_change_to_a_mode_without_training_sweeps():
    plain = im.Mode(n=5, klog=4, m=1, p=2, train=0)
    model, host, _ = run_modes(im.SYN_FRAMES, plain, 2, True)
    state = model.train_state()
    assert (state.n, state.k) == (plain.n, plain.k)
    assert not any(state_table(host, plain))


@pytest.mark.parametrize("mode", [NEW, SAME], ids=["new_layout", "same_layout"])
def test_scan_after_change_without_rows_sees_swept_state(mode):
    model, host, trained = run_modes(im.SYN_FRAMES, mode, im.SYN_FRAMES, False)
    host.w(im.EPS, 0x100)
    host.w(im.S_FLOOR, 0x40)
    host.w(im.SCAN_BASE, SCAN_BASE)
    host.w(im.SCAN_CTRL, im.SCAN_START | 1 << 8)
    assert model.scan is not None
    delays = [row[:mode.n] for row in model.delay[scan.SCAN_ROW0:scan.SCAN_ROW0 + 2]]
    words = scan.spectrum(sgr.TrainState(mode.n, mode.k), delays, sgr.to_signed(model.fc_fs, 32),
                          model.eps, model.s_floor, mode.k)
    assert words.shape == (2, mode.k)
    if (mode.n, mode.k) == (OLD.n, OLD.k):
        old = scan.spectrum(trained, delays, sgr.to_signed(model.fc_fs, 32), model.eps, model.s_floor, mode.k)
        assert not np.array_equal(words, old)
    assert model.scan.image == scan.image(words, SCAN_BASE, False)
    assert model.scan.jobs == scan.jobs(SCAN_BASE, mode.k, 2, False)


@pytest.mark.parametrize("mode", [NEW, SAME], ids=["new_layout", "same_layout"])
def test_state_dump_after_change_without_rows_sees_swept_state(mode):
    model, host, _ = run_modes(im.SYN_FRAMES, mode, im.SYN_FRAMES, False)
    host.w(im.SDUMP_BASE, SDUMP_BASE)
    host.w(im.DUMP_CTRL, 2)
    job = model.sdump
    assert job is not None
    assert job.jobs == [dump.state_job(SDUMP_BASE, mode.n, mode.k)]
    assert job.image == dump.state_image(sgr.TrainState(mode.n, mode.k), SDUMP_BASE)
    assert not any(job.image.values())


def test_rows_of_the_old_mode_may_drop_without_new_rows():
    model, _, _ = run_modes(im.SYN_FRAMES, NEW, 2, False)
    trained = len(model.segments[0].trained())
    assert trained == 6
    assert model.rows_range() == ((trained - 2) * OLD.k, trained * OLD.k)


# MODES WITHOUT TRAINING
WIDE = im.Mode(n=16, klog=7, m=2, p=4, r=1, train=0)


def test_wide_mode_without_training_is_legal():
    assert WIDE.k * WIDE.n * (WIDE.n + 1) // 2 > im.STATE_ENTRIES_MAX
    assert im.legality(WIDE) == 0
    assert im.legality(im.Mode(n=16, klog=7, m=2, p=4, r=1, train=1)) == 9


def test_wide_mode_without_training_reads_zero():
    """The store takes N = 16 and K = 128 although they exceed its entries, and every entry of
    every bin reads 0, also above the bins a training mode can have."""
    model, host, trained = run_modes(im.SYN_FRAMES, WIDE, 2, True)
    assert np.any(trained.d != 0)
    assert model.store_segment().mode == WIDE
    state = model.train_state()
    assert (state.n, state.k) == (WIDE.n, WIDE.k)
    host.w(im.TBL_SEL, im.TBL_STATE)
    for bin_index in (0, 63, 64, 127):
        host.w(im.TBL_ADDR, im.state_addr(bin_index, 0, 0))
        assert not any(host.r(im.TBL_DATA) for _ in range(4 * im.ELEM_MAX * im.ELEM_MAX))
    assert host.model.write(im.TBL_DATA, 0)
    assert model.write(im.DUMP_CTRL, 2)
    assert model.reason == im.REASON_JOB


# SOFT RESET UNDER TRAFFIC
def test_soft_reset_restarts_the_mode():
    """A soft reset at a pause keeps the mode and its tables, sweeps the store and starts the frame
    count, the selection and the boundary count again. The output frames of the old run that were
    still waiting for later input are lost."""
    model = im.IbModel()
    host = vectors.Host(model)
    change_mode(host, OLD)
    host.w(im.CTRL, im.CTRL_ENABLE | im.CTRL_TRAIN_EN)
    rng = np.random.default_rng(8)
    for _ in range(im.SYN_FRAMES):
        model.frame(noise_frame(rng, OLD))
    model.change_ended()
    host.w(im.UPDATE_PERIOD, 4)
    for _ in range(7):
        model.frame(noise_frame(rng, OLD))
    before = model.segments[-1]
    boundaries = list(before.boundaries)
    with pytest.raises(NotImplementedError):
        host.w(im.CTRL, im.CTRL_ENABLE | im.CTRL_SOFT_RESET)
    model.restart_allowed = True
    host.w(im.CTRL, im.CTRL_ENABLE | im.CTRL_TRAIN_EN | im.CTRL_SOFT_RESET)
    assert model.train_state() is None
    for _ in range(5):
        model.frame(noise_frame(rng, OLD))
    after = model.segments[-1]
    assert after is not before and after.mode == before.mode and after.h is before.h
    assert not before.ended
    assert before.complete_samples() == (before.frames - im.SYN_FRAMES + 1) * OLD.hop
    assert before.boundaries == boundaries
    assert [frame for frame, _ in after.selected] == [0, 3]
    assert [frame for frame, _ in after.boundaries] == [4]
    assert state_table(host, OLD) == trained_words(model.train_state())
    fresh = sgr.TrainState(OLD.n, OLD.k)
    spectrum = model.spectrum()
    for frame, lam in after.trained():
        for bin_index in range(OLD.k):
            fresh.train_row(bin_index, [tuple(int(part) for part in spectrum[frame, element, bin_index])
                                        for element in range(OLD.n)], lam)
    assert trained_words(model.train_state()) == trained_words(fresh)

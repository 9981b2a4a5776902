import json
import os
import re
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import dump  # noqa: E402
import fixed  # noqa: E402
import ib_model as im  # noqa: E402
import sgr  # noqa: E402
import vectors  # noqa: E402
from test_slv import trained  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def word_at(image, byte_address):
    return image[byte_address // 16] >> (32 * (byte_address // 4 % 4)) & 0xFFFFFFFF


def random_weights(rng, n, k, m):
    return [np.concatenate([rng.integers(-(1 << 13), 1 << 13, (k, n, 2)), rng.integers(0, 16, (k, n, 1))], axis=-1)
            for _ in range(m)]


# WEIGHT DUMP
def test_walk_order_pairs_bins():
    assert dump.walk_order(16) == [0, 8, 1, 9, 2, 10, 3, 11, 4, 12, 5, 13, 6, 14, 7, 15]
    for bins in (32, 64, 128):
        order = dump.walk_order(bins)
        assert sorted(order) == list(range(bins))
        assert all(q == 2 * (k % (bins // 2)) + k // (bins // 2) for q, k in enumerate(order))


@pytest.mark.parametrize("n,k,m", [(4, 16, 1), (5, 32, 3), (16, 64, 4), (2, 128, 8)])
def test_weight_image_layout(n, k, m):
    rng = np.random.default_rng(n * k + m)
    weights = random_weights(rng, n, k, m)
    weights[m // 2] = None  # a beam that is not valid
    base = 0x3000_0100
    image = dump.weight_image(weights, n, k, m, base)
    assert dump.weight_job(base, n, k, m) == (base // 16, len(image))
    assert sorted(image) == list(range(base // 16, base // 16 + k * n * m // 4))
    half = k // 2
    for bin_index in range(k):
        q = 2 * (bin_index % half) + bin_index // half
        for beam in range(m):
            for element in range(n):
                word = word_at(image, base + 4 * ((q * m + beam) * n + element))
                if weights[beam] is None:
                    assert word == 0
                else:
                    re_part, im_part, exp = (int(part) for part in weights[beam][bin_index][element])
                    assert word == (re_part & 0x3FFF) | (im_part & 0x3FFF) << 14 | exp << 28
    words = [word for beats in dump.unpack(image, base // 16, len(image)) for word in beats]
    back = dump.weights_of_words(words, n, k, m)
    for beam in range(m):
        expected = np.zeros((k, n, 3)) if weights[beam] is None else weights[beam]
        assert np.array_equal(back[beam], expected)


def test_weight_image_extremes():
    weights = [np.array([[[-(1 << 13), (1 << 13) - 1, 15], [-1, 0, 0]]] * 16)]
    image = dump.weight_image(weights, 2, 16, 1, 0)
    assert image[0] & 0xFFFFFFFF == 0xF7FFE000
    assert image[0] >> 32 & 0xFFFFFFFF == 0x00003FFF
    assert dump.weights_of_words([0x5000_1000, 0], 1, 2, 1)[0, 0, 0].tolist() == [4096, 0, 5]


# STATE DUMP
def test_state_beats_fit_the_writer():
    text = open(os.path.join(ROOT, "rtl", "ib_pkg.sv")).read()
    assert "AXW_DUMP_BEATS = STATE_ENTRIES_MAX + K_MAX" in open(os.path.join(ROOT, "rtl", "ib_axw_pkg.sv")).read()
    entries = int(re.search(r"STATE_ENTRIES_MAX = (\d+);\n`endif", text).group(1))
    largest = max(k * (1 + n * (n + 1) // 2) for n in range(2, 17) for k in (16, 32, 64, 128)
                  if k * n * (n + 1) // 2 <= entries)
    assert largest <= entries + im.K_MAX


@pytest.mark.parametrize("n,k", [(2, 16), (5, 32), (16, 16)])
def test_state_order(n, k):
    entries = dump.state_entries(n, k)
    assert len(entries) == k * (1 + n * (n + 1) // 2)
    for beat, (bin_index, row, column) in enumerate(entries):
        if (row, column) == (1, 0):
            assert beat == bin_index * (1 + n * (n + 1) // 2)
        else:
            assert column >= row
            assert dump.state_beat_index(n, bin_index, row, column) == beat


@pytest.mark.parametrize("n,k", [(4, 16), (7, 32)])
def test_state_image_shows_the_table(n, k):
    state = trained(n, k, 2 * n, seed=n)
    state.e[3] = -5  # a negative exponent shows its sign extension
    base = 0x0800_0000
    image = dump.state_image(state, base)
    assert dump.state_job(base, n, k) == (base // 16, len(image))
    assert sorted(image) == list(range(base // 16, base // 16 + len(image)))
    for bin_index in range(k):
        first = image[base // 16 + bin_index * (1 + n * (n + 1) // 2)]
        trace = state.t[bin_index]
        assert first == ((state.e[bin_index] & 0xFFFFFFFF) | (trace & 0xFFFFFFFF) << 32 | (trace >> 32) << 64)
        for row in range(n):
            for column in range(row, n):
                beat = image[base // 16 + dump.state_beat_index(n, bin_index, row, column)]
                words = [beat >> (32 * index) & 0xFFFFFFFF for index in range(4)]
                assert words == state.words(bin_index, row, column)


def test_state_image_of_swept_store():
    state = sgr.TrainState(3, 16)
    image = dump.state_image(state, 0)
    for bin_index in range(16):
        assert image[bin_index * 7] == 0
        for row in range(3):
            assert image[dump.state_beat_index(3, bin_index, row, row)] == 0


# BOUNDARIES DURING A STATE DUMP
def scenario_run(name):
    with open(os.path.join(vectors.CASES, name)) as handle:
        scenario = vectors.Scenario(json.load(handle))
    scenario.run()
    return scenario.model.segments[0]


def state_of(segment, last):
    """The state trained from the frames of the segment selected before frame last, not skipped."""
    x = fixed.front(np.concatenate(segment.inputs, axis=0), last, segment.h, segment.cal, fixed.SPEC).tolist()
    state = sgr.TrainState(segment.mode.n, segment.mode.k)
    for frame, lam in segment.trained():
        if frame < last:
            for bin_index in range(segment.mode.k):
                state.train_row(bin_index, [tuple(x[frame][element][bin_index])
                                            for element in range(segment.mode.n)], lam)
    return state


def same_state(one, other):
    return all(one.words(k, j, i) == other.words(k, j, i)
               for k in range(one.k) for j in range(one.n) for i in range(one.n))


def test_refresh_boundary_keeps_the_dump_start_point():
    """The dump is requested ahead of selected frame 40 and the boundary of frame 41 latches a
    refresh while the dump has the array. Skips start at the third frame selected from the
    request, and the refresh solves on every frame up to 40."""
    segment = scenario_run("dump_ahead_skip_n2_k16.json")
    assert segment.selected[segment.skip_first][0] == 48
    assert [refresh.frame for refresh in segment.refreshes] == [41]
    assert same_state(segment.refreshes[0].state, state_of(segment, 41))
    assert not same_state(segment.refreshes[0].state, state_of(segment, 40))


def test_skipped_boundary_in_dump_hold_leaves_the_refresh_alone():
    """A boundary skipped while the dump has the array changes nothing, so the refresh latched by
    the later boundary of frame 28 solves on frame 26, which was selected after the skip."""
    segment = scenario_run("dump_skip_hold_n4_k32.json")
    assert segment.boundaries == [(24, "refresh"), (25, "skip"), (28, "refresh")]
    assert [frame for frame, _ in segment.selected if 24 < frame < 28] == [26]
    assert same_state(segment.refreshes[1].state, state_of(segment, 28))
    assert not same_state(segment.refreshes[1].state, state_of(segment, 26))


def test_boundary_frame_can_be_the_first_skip():
    """Requested ahead of frame 39, the dump's third selected frame is the boundary frame 48, which
    is skipped, while frames 40 and 44 train before the refresh."""
    segment = scenario_run("dump_ahead_boundary_n2_k16.json")
    assert segment.selected[segment.skip_first][0] == 48
    assert [refresh.frame for refresh in segment.refreshes] == [48]
    assert same_state(segment.refreshes[0].state, state_of(segment, 48))

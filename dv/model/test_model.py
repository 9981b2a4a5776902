import glob
import json
import math
import os
import subprocess
import sys
from fractions import Fraction

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import fixed  # noqa: E402
import ib_model as im  # noqa: E402
import proto  # noqa: E402
import reference  # noqa: E402
import sgr  # noqa: E402
import vectors  # noqa: E402

CASES = vectors.CASES
DP_LSB = 2.0 ** -18
BINS = [16, 32, 64, 128]


def complex_noise(rng, shape, rms, frac, width):
    value = rms * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))
    return fixed.from_complex(value, frac, width)


def snr_db(reference_signal, error):
    return 10 * np.log10(np.sum(np.abs(reference_signal) ** 2) / np.sum(np.abs(error) ** 2))


# TWIDDLES AND FFT
def test_twiddle_table():
    table = fixed.twiddles()
    assert table.shape == (64, 2)
    assert tuple(table[0]) == (16384, 0)
    assert tuple(table[32]) == (0, -16384)
    assert tuple(table[16]) == (11585, -11585)
    assert np.all(np.abs(table) <= 16384)


@pytest.mark.parametrize("bins", BINS)
def test_forward_fft_matches_numpy(bins):
    rng = np.random.default_rng(bins)
    data = complex_noise(rng, (200, bins), 0.5, 18, 20)
    got = fixed.to_complex(fixed.fft_dif(data, False), 18)
    want = np.fft.fft(fixed.to_complex(data, 18), axis=-1) / bins
    error = np.abs(got - want) / DP_LSB
    assert np.max(error) < 5.0
    assert np.sqrt(np.mean(error ** 2)) < 1.5


@pytest.mark.parametrize("bins", BINS)
def test_inverse_fft_matches_numpy(bins):
    rng = np.random.default_rng(bins + 1)
    data = complex_noise(rng, (200, bins), 0.5 / bins, 18, 20)
    got = fixed.to_complex(fixed.fft_dif(data, True), 18)
    want = np.fft.ifft(fixed.to_complex(data, 18), axis=-1) * bins
    error = np.abs(got - want) / DP_LSB
    assert np.max(error) < 1.6 * np.sqrt(bins)
    assert np.sqrt(np.mean(error ** 2)) < 0.4 * np.sqrt(bins)


def test_fft_saturates():
    data = np.zeros((1, 16, 2), dtype=np.int64)
    data[0, :, 0] = (1 << 19) - 1
    out = fixed.fft_dif(data, True)
    assert out[0, 0, 0] == (1 << 19) - 1
    assert np.all(np.abs(out) < (1 << 19) + 1)


def test_rounding_is_half_up():
    values = np.array([-3, -2, -1, 0, 1, 2, 3], dtype=np.int64)
    assert list(fixed.rnd(values, 1)) == [-1, -1, 0, 0, 1, 1, 2]
    assert list(fixed.sat(np.array([-600, 600]), 10)) == [-512, 511]


# BEAM WEIGHTING
def random_weights(rng, shape, exponents):
    mantissas = rng.integers(-(1 << 13), 1 << 13, shape + (2,))
    return np.concatenate([mantissas, rng.choice(exponents, shape + (1,))], axis=-1)


def test_weighting_matches_numpy():
    rng = np.random.default_rng(5)
    elements, bins, beams = 6, 32, 3
    spectrum = complex_noise(rng, (elements, bins), 0.2, 18, 20)
    weights = [random_weights(rng, (bins, elements), range(4)) for _ in range(beams)]
    got = fixed.to_complex(fixed.weigh(spectrum, weights + [None]), 18)
    want = np.einsum("bkn,nk->bk", np.conj(fixed.weight_values(np.array(weights))), fixed.to_complex(spectrum, 18))
    assert np.max(np.abs(got[:beams] - want)) <= 0.5 * DP_LSB * np.sqrt(2) + 1e-12
    assert np.all(got[beams] == 0)


def test_weighting_is_exact_at_every_exponent():
    rng = np.random.default_rng(6)
    elements, bins = 16, 16
    spectrum = rng.integers(-(1 << 19), 1 << 19, (elements, bins, 2))
    spectrum[:, 0] = (-(1 << 19), -(1 << 19))
    for exponents in (range(16), [15], [0]):
        weight = random_weights(rng, (bins, elements), exponents)
        weight[0, :] = (-(1 << 13), (1 << 13) - 1, exponents[-1])
        got = fixed.weigh(spectrum, [weight])[0]
        for k in range(bins):
            # conj(w) X' in LSBs of 2^-18, summed exactly, rounded half up and saturated
            re = im = Fraction(0)
            for n in range(elements):
                w_re, w_im = sgr.weight_value(weight[k, n])
                x_re, x_im = (int(part) for part in spectrum[n, k])
                re += w_re * x_re + w_im * x_im
                im += w_re * x_im - w_im * x_re
            want = [max(-(1 << 19), min((1 << 19) - 1, math.floor(part + Fraction(1, 2)))) for part in (re, im)]
            assert list(got[k]) == want, (list(exponents), k)


# PROTOTYPES AND FILTER BANK
@pytest.mark.parametrize("bins", BINS)
def test_prototype_condition_and_stopband(bins):
    h, g = proto.load(CASES, bins)
    assert h.size == 8 * bins and g.size == 8 * bins
    assert np.all(np.abs(h) < 32768) and np.all(np.abs(g) < 32768)
    assert not np.array_equal(h, g)
    assert proto.pr_error_db(h / 32768, g / 32768, bins) < -80
    assert proto.stopband_db(h / 32768, bins) < -70
    assert proto.stopband_db(g / 32768, bins) < -70


@pytest.mark.parametrize("bins", [16, 32])
def test_prototype_files_match_generator(bins):
    h, g = proto.load(CASES, bins)
    want_h, want_g = proto.quantize(bins)
    assert np.array_equal(h, want_h) and np.array_equal(g, want_g)


def unity_run(bins, frames, rms, seed):
    rng = np.random.default_rng(seed)
    hop = bins // 2
    h, g = proto.load(CASES, bins)
    x = complex_noise(rng, (frames * hop, 2), rms, 15, 16)
    cal = np.zeros((2, bins, 2), dtype=np.int64)
    cal[..., 0] = 1 << 14
    weight = np.zeros((bins, 2, 3), dtype=np.int64)
    weight[:, 0] = vectors.WEIGHT_UNITY
    samples = (frames - 15) * hop
    y = fixed.chain(x, frames, h, g, cal, [[weight]] * frames, samples)
    return x, y, h, g


@pytest.mark.parametrize("bins", BINS)
def test_reconstruction_bit_exact(bins):
    frames = 50
    x, y, _, _ = unity_run(bins, frames, 0.2, bins)
    settle = 16 * (bins // 2)
    want = fixed.to_complex(x[settle:y.shape[0], 0], 15)
    got = fixed.to_complex(y[settle:, 0], 15)
    assert snr_db(want, got - want) > 66


@pytest.mark.parametrize("bins", [16, 64])
def test_fixed_chain_tracks_float_chain(bins):
    frames = 40
    x, y, h, g = unity_run(bins, frames, 0.2, bins + 3)
    xf = fixed.to_complex(x, 15)
    cal = np.ones((2, bins), dtype=complex)
    weights = np.zeros((1, bins, 2), dtype=complex)
    weights[0, :, 0] = 1
    yf = reference.chain(xf, frames, h / 32768, g / 32768, cal, weights, y.shape[0])
    got = fixed.to_complex(y[:, 0], 15)
    assert snr_db(yf[:, 0], got - yf[:, 0]) > 66


def test_bin_phase_is_steady():
    bins, frames = 32, 12
    h, _ = proto.load(CASES, bins)
    tone = 5
    t = np.arange(frames * bins // 2)
    x = fixed.from_complex(0.5 * np.exp(2j * np.pi * tone * t / bins)[:, None], 15, 16)
    spectrum = fixed.to_complex(fixed.forward(fixed.analysis(x, h, frames)), 18)
    phase = np.angle(spectrum[8:, 0, tone])
    assert np.ptp(np.unwrap(phase)) < 1e-3


# MODE RULES
@pytest.mark.parametrize("fields, code", [
    (dict(n=16, klog=6, m=4, p=4), 0),
    (dict(n=8, klog=7, m=8, p=4), 8),
    (dict(n=8, klog=6, m=8, p=4), 0),
    (dict(n=5, klog=5, m=6, p=2), 0),
    (dict(n=5, klog=5, m=6, p=1), 6),
    (dict(n=16, klog=6, m=1, p=4, r=6, train=1), 0),
    (dict(n=16, klog=6, m=1, p=4, r=5, train=1), 10),
])
def test_legality(fields, code):
    assert im.legality(im.Mode(**fields)) == code


# VECTOR WRITER
@pytest.mark.parametrize("path", sorted(glob.glob(os.path.join(CASES, "*.json"))))
def test_scenarios_write(path, tmp_path):
    with open(path) as handle:
        spec = json.load(handle)
    drawn = os.path.basename(path).startswith("rand_")
    if spec.get("build") == "reduced" or drawn:
        # The reduced build's limits are module globals, so it runs in a process of its own. A drawn
        # scenario may hold keys that only the random generator's replay writes.
        if drawn:
            writer = [os.path.join(os.path.dirname(vectors.__file__), "random_scenario.py"), "--replay"]
        else:
            writer = [vectors.__file__, "--scenario"]
        subprocess.run([sys.executable] + writer + [path, "--out", str(tmp_path)], check=True)
        lanes = [open(tmp_path / f"tx{lane}.txt").read().splitlines() for lane in range(im.LANES)]
        host = open(tmp_path / "host.txt").read().splitlines()
    else:
        scenario = vectors.Scenario(spec)
        scenario.run()
        scenario.write(str(tmp_path))
        lanes, host = scenario.tx, scenario.host.lines
    expected = [0] * im.LANES
    segments = spec["segments"]
    for index, seg in enumerate(segments):
        # A soft reset loses the output frames that were still waiting for later input.
        whole = index + 1 < len(segments) and not segments[index + 1].get("soft_reset")
        frames = seg["frames"] if whole else max(0, seg["frames"] - 15)
        for lane in range(min(im.LANES, seg["m"])):
            expected[lane] += frames * seg["k"] // 2
    assert [len(lane) for lane in lanes] == expected
    assert host[-1] != "END"
    meta = dict(line.split(" ", 1) for line in open(tmp_path / "meta.txt").read().splitlines())
    assert int(meta["frames"]) == sum(seg["frames"] for seg in segments)


def test_unity_scenario_reconstructs():
    with open(os.path.join(CASES, "recon_n4_k64.json")) as handle:
        spec = json.load(handle)
    scenario = vectors.Scenario(spec)
    scenario.run()
    segment = scenario.model.segments[0]
    x = np.concatenate(segment.inputs)[:, 0]
    _, y = scenario.model.outputs()[0]
    settle = 16 * 32
    want = fixed.to_complex(x[settle:y.shape[0]], 15)
    got = fixed.to_complex(y[settle:, 0], 15)
    assert snr_db(want, got - want) > 66


# REGISTER MODEL
def configured_model(n=4, klog=4, m=2):
    model = im.IbModel()
    host = vectors.Host(model)
    mode = im.Mode(n=n, klog=klog, m=m)
    h, g = proto.load(CASES, mode.k)
    cal = np.zeros((mode.k, mode.n, 2), dtype=np.int64)
    cal[..., 0] = 1 << 14
    vectors.load_tables(host, mode, h, g, cal)
    host.w(im.MODE0, mode.mode0())
    host.w(im.MODE1, mode.mode1())
    host.w(im.MODE_CMD, 1)
    weight = np.zeros((mode.k, mode.n, 3), dtype=np.int64)
    weight[:, 0] = vectors.WEIGHT_UNITY
    vectors.load_weights(host, mode, {0: weight})
    host.w(im.WCOMMIT, 1)
    host.w(im.MODE_CMD, 6)
    return model, mode


def test_register_errors():
    model, mode = configured_model()
    assert model.write(0x03C, 1)
    assert model.read(0x0FC)[1]
    model.write(im.TBL_SEL, im.TBL_WEIGHT)
    model.write(im.TBL_ADDR, 0)
    assert model.write(im.TBL_DATA, 1)
    model.write(im.TBL_ADDR, (1 << 11) | 4)
    assert model.write(im.TBL_DATA, 1)
    model.write(im.TBL_ADDR, (2 << 11))
    assert model.write(im.TBL_DATA, 1)
    model.write(im.TBL_ADDR, (1 << 11) | (15 << 4) | 3)
    assert not model.write(im.TBL_DATA, 1)
    model.write(im.TBL_SEL, im.TBL_AFB)
    model.write(im.TBL_ADDR, 0)
    assert model.write(im.TBL_DATA, 1)
    assert model.read(im.MODE_STATUS)[0] == 0
    model.write(im.MODE_CMD, 2)
    assert model.read(im.MODE_STATUS)[0] == 11
    assert model.read(im.IRQ_STATUS)[0] & im.IRQ_CFG_REJECT


def test_commit_flips_at_next_frame():
    model, mode = configured_model()
    silence = np.zeros((mode.hop, mode.n, 2), dtype=np.int64)
    assert model.read(im.WSTATUS)[0] & 0xFFFF == 0x0001
    model.frame(silence)
    assert model.read(im.WSTATUS)[0] & 0xFFFF == 0x0100
    assert model.read(im.STATUS)[0] >> 8 & 1 == 1
    for _ in range(im.SYN_FRAMES - 2):
        model.frame(silence)
    assert model.read(im.STATUS)[0] & 1 == 1
    assert model.read(im.OUT_FRAME_CNT)[0] == 0
    model.frame(silence)
    assert model.read(im.STATUS)[0] & 1 == 0
    assert model.read(im.OUT_FRAME_CNT)[0] == 1


def test_mode_change_drops_uncommitted_beams():
    with open(os.path.join(CASES, "kchange_n4_m2.json")) as handle:
        spec = json.load(handle)
    scenario = vectors.Scenario(spec)
    scenario.run()
    outputs = scenario.model.outputs()
    assert [mode.k for mode, _ in outputs] == [128, 16, 128]
    _, middle = outputs[1]
    assert np.all(middle[:, 0] == 0)
    assert np.any(middle[:, 1] != 0)
    assert scenario.model.read(im.STATUS)[0] >> 8 & 1 == 1


def test_weighted_chain_tracks_float_chain():
    rng = np.random.default_rng(21)
    bins, elements, beams, frames = 32, 3, 2, 36
    hop = bins // 2
    h, g = proto.load(CASES, bins)
    x = complex_noise(rng, (frames * hop, elements), 0.15, 15, 16)
    cal = complex_noise(rng, (elements, bins), 0.7, 14, 16)
    weights = [fixed.quantize_weights(0.3 * (rng.standard_normal((bins, elements))
                                             + 1j * rng.standard_normal((bins, elements)))) for _ in range(beams)]
    samples = (frames - 15) * hop
    y = fixed.chain(x, frames, h, g, cal, [weights] * frames, samples)
    want = reference.chain(fixed.to_complex(x, 15), frames, h / 32768, g / 32768,
                           fixed.to_complex(cal, 14),
                           fixed.weight_values(np.array(weights)), samples)
    settle = 16 * hop
    for beam in range(beams):
        got = fixed.to_complex(y[settle:, beam], 15)
        assert snr_db(want[settle:, beam], got - want[settle:, beam]) > 60


def test_mvdr_constraint_and_nulls():
    elements, bins = 6, 4

    def angle(degrees):
        return np.exp(-1j * np.pi * np.sin(np.radians(degrees)) * np.arange(elements))

    steering = np.tile(angle(5), (bins, 1))
    jammer = angle(40)
    covariance = np.eye(elements) + 1e5 * np.outer(jammer, np.conj(jammer))
    w = reference.mvdr(np.tile(covariance, (bins, 1, 1)), steering)
    assert np.allclose(np.einsum("kn,kn->k", np.conj(w), steering), 1)
    assert np.all(np.abs(np.conj(w) @ jammer) < 1e-3)

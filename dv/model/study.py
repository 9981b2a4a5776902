#!/usr/bin/env python3
import argparse
import os
import sys
from dataclasses import replace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import fixed  # noqa: E402
import proto  # noqa: E402
import reference  # noqa: E402

RECON_TARGET_DB = 60.0
SINR_LOSS_DB = 0.5
SWEEPS = {
    "coef": range(16, 9, -1),
    "afb": range(20, 13, -1),
    "fft": range(20, 13, -1),
    "tw": range(16, 9, -1),
    "cal_coef": range(16, 9, -1),
    "cal": range(20, 13, -1),
    "wgt": range(14, 7, -1),
    "bwe": range(20, 13, -1),
    "ifft": range(20, 13, -1),
    "psum": range(19, 12, -1),
}


def float_prototype(bins, cache):
    path = os.path.join(cache, f"design_k{bins}.npy")
    if os.path.exists(path):
        return np.load(path)
    value = proto.design(bins)
    os.makedirs(cache, exist_ok=True)
    np.save(path, value)
    return value


def quantize_pair(prototype, width):
    scale = proto.PEAK_LIMIT / np.max(np.abs(prototype))
    top = (1 << (width - 1))
    h = np.clip(np.round(prototype / scale * top), -top, top - 1).astype(np.int64)
    g = np.clip(np.round(prototype * scale * top), -top, top - 1).astype(np.int64)
    return h, g


def power(signal):
    return np.mean(np.abs(signal) ** 2)


class Recon:
    """Unity weights on one element, complex white noise at rms 0.2 per part."""

    def __init__(self, bins, cache, frames=40, seed=1):
        self.bins = bins
        self.frames = frames
        self.prototype = float_prototype(bins, cache)
        rng = np.random.default_rng(seed)
        hop = bins // 2
        value = 0.2 * (rng.standard_normal((frames * hop, 1)) + 1j * rng.standard_normal((frames * hop, 1)))
        self.x = fixed.from_complex(value, 15, 16)
        self.samples = (frames - 15) * hop
        self.settle = 16 * hop

    def snr(self, fmt):
        bins = self.bins
        h, g = quantize_pair(self.prototype, fmt.coef)
        cal = fixed.from_complex(np.ones((1, bins)), fmt.cal_coef - 2, fmt.cal_coef)
        weight = fixed.quantize_weights(np.ones((bins, 1)), fmt.wgt)
        y = fixed.chain(self.x, self.frames, h, g, cal, [[weight]] * self.frames, self.samples, fmt)
        want = fixed.to_complex(self.x[self.settle:self.samples, 0], 15)
        got = fixed.to_complex(y[self.settle:, 0], 15)
        return 10 * np.log10(power(want) / power(got - want))


class Scene:
    """Eight-element array, desired at 10 deg and 0 dB SNR, interferers at 35 and -50 deg, 50 dB INR."""

    def __init__(self, cache, bins=64, elements=8, frames=100, seed=2):
        rng = np.random.default_rng(seed)
        self.bins, self.elements, self.frames = bins, elements, frames
        hop = bins // 2
        length = frames * hop
        self.prototype = float_prototype(bins, cache)
        freqs = np.fft.fftfreq(length)
        element = np.arange(elements)

        def source(angle, rms):
            spectrum = np.fft.fft(rms * (rng.standard_normal(length) + 1j * rng.standard_normal(length)))
            phase = np.pi * np.sin(np.radians(angle)) * np.outer(1 + 0.25 * freqs, element)
            return np.fft.ifft(spectrum[:, None] * np.exp(-1j * phase), axis=0)

        noise_rms = 0.2 / np.sqrt(2 + 2e5)
        desired = source(10.0, noise_rms)
        interference = source(35.0, noise_rms * 10 ** 2.5) + source(-50.0, noise_rms * 10 ** 2.5)
        noise = noise_rms * (rng.standard_normal((length, elements))
                             + 1j * rng.standard_normal((length, elements)))
        gain = (1 + 0.1 * rng.uniform(-1, 1, elements)) * np.exp(1j * np.radians(20) * rng.uniform(-1, 1, elements))
        self.x = fixed.from_complex((desired + interference + noise) * gain, 15, 16)
        self.cal = np.repeat((1 / gain)[:, None], bins, axis=1)

        # float64 weights from the interference-plus-noise covariance
        h = self.prototype
        xin = fixed.to_complex(fixed.from_complex((interference + noise) * gain, 15, 16), 15)
        spectrum = reference.forward(reference.analysis(xin, h, frames)) * self.cal[None]
        covariance = np.einsum("fnk,fmk->knm", spectrum, np.conj(spectrum)) / frames
        bin_freq = np.fft.fftfreq(bins)
        steering = np.exp(-1j * np.pi * np.sin(np.radians(10.0)) * np.outer(1 + 0.25 * bin_freq, element))
        self.weights = reference.mvdr(covariance, steering)[None]

        self.samples = (frames - 15) * hop
        self.settle = 16 * hop
        self.desired = reference.chain(desired * gain, frames, h, h, self.cal, self.weights, self.samples)[:, 0]
        floating = reference.chain(fixed.to_complex(self.x, 15), frames, h, h, self.cal, self.weights,
                                   self.samples)[:, 0]
        self.sinr_float = self.sinr(floating)

    def sinr(self, output):
        part = slice(self.settle, self.samples)
        return 10 * np.log10(power(self.desired[part]) / power(output[part] - self.desired[part]))

    def sinr_fixed(self, fmt):
        h, g = quantize_pair(self.prototype, fmt.coef)
        cal = fixed.from_complex(self.cal, fmt.cal_coef - 2, fmt.cal_coef)
        weight = fixed.quantize_weights(self.weights[0], fmt.wgt)
        y = fixed.chain(self.x, self.frames, h, g, cal, [[weight]] * self.frames, self.samples, fmt)
        return self.sinr(fixed.to_complex(y[:, 0], 15))


def sweep(recon, scene):
    rows = []
    for block, widths in SWEEPS.items():
        for width in widths:
            fmt = replace(fixed.SPEC, **{block: width})
            snr = recon.snr(fmt)
            loss = scene.sinr_float - scene.sinr_fixed(fmt)
            rows.append((block, width, snr, loss))
            print(f"{block:9s} {width:3d} recon {snr:6.1f} dB  SINR loss {loss:6.3f} dB", flush=True)
    return rows


def chosen(rows):
    """Narrowest width of each block at which every wider width also meets both targets."""
    result = {}
    for block in SWEEPS:
        best = None
        for _, width, snr, loss in sorted((r for r in rows if r[0] == block), key=lambda r: -r[1]):
            if snr >= RECON_TARGET_DB and loss <= SINR_LOSS_DB:
                best = width
            else:
                break
        result[block] = best
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cache", default=os.path.join("build", "study"))
    parser.add_argument("--recon-bins", type=int, default=128)
    args = parser.parse_args()
    for bins in (16, 32, 64, 128):
        print(f"K={bins:3d}: recon at spec widths {Recon(bins, args.cache).snr(fixed.SPEC):.1f} dB")
    recon = Recon(args.recon_bins, args.cache)
    scene = Scene(args.cache)
    print(f"float64: scene SINR {scene.sinr_float:.2f} dB")
    spec_snr, spec_sinr = recon.snr(fixed.SPEC), scene.sinr_fixed(fixed.SPEC)
    print(f"spec widths: recon {spec_snr:.1f} dB, SINR {spec_sinr:.2f} dB "
          f"(loss {scene.sinr_float - spec_sinr:.3f} dB)")
    rows = sweep(recon, scene)
    widths = chosen(rows)
    print("minimum widths:", widths)
    combined = replace(fixed.SPEC, **widths)
    loss = scene.sinr_float - scene.sinr_fixed(combined)
    print(f"all at minimum: recon {recon.snr(combined):.1f} dB, SINR loss {loss:.3f} dB")
    wide = {block: getattr(fixed.SPEC, block) + 4 for block in SWEEPS}
    for block in SWEEPS:
        alone = replace(fixed.SPEC, **{**wide, block: getattr(fixed.SPEC, block)})
        loss = scene.sinr_float - scene.sinr_fixed(alone)
        print(f"only {block} at spec, rest 4 bits wider: recon {recon.snr(alone):.1f} dB, "
              f"SINR loss {loss:.3f} dB")
    for step in range(1, 4):
        relaxed = replace(fixed.SPEC, **{block: width + step for block, width in widths.items()})
        loss = scene.sinr_float - scene.sinr_fixed(relaxed)
        print(f"all at minimum + {step}: recon {recon.snr(relaxed):.1f} dB, SINR loss {loss:.3f} dB")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
import os
import sys
from dataclasses import replace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import fixed  # noqa: E402
import proto  # noqa: E402
import reference  # noqa: E402
import sgr  # noqa: E402

SINR_LOSS_DB = 0.5
LAMBDA = 0xFF00
U_INT = sgr.SGR_U_W - sgr.SGR_U_FRAC  # integer bits of u kept when it is narrowed
SWEEPS = {
    "x": range(26, 17, -1),
    "u": range(26, 13, -1),
    "d": range(42, 21, -2),
    "man": range(26, 5, -2),
}


def widths_of(block, width, base=sgr.SPEC):
    if block == "u":
        return replace(base, u=width, u_frac=width - U_INT)
    if block == "d":
        return replace(base, d=width, head=width - 2)
    return replace(base, **{block: width})


def spec_width(block):
    return getattr(sgr.SPEC, block)


class Scene:
    """Eight elements, desired at 10 deg and 0 dB SNR, interferers at 35 and -50 deg with 50 dB INR."""

    def __init__(self, bins=64, elements=8, frames=216, settle=16, seed=2):
        rng = np.random.default_rng(seed)
        self.bins, self.elements = bins, elements
        hop = bins // 2
        length = frames * hop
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
        cal = np.repeat((1 / gain)[:, None], bins, axis=1)

        # calibrated snapshots of the bit-exact front end, and float64 parts for the SINR
        h, _ = proto.load(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases"), bins)
        x = fixed.from_complex((desired + interference + noise) * gain, 15, 16)
        snapshots = fixed.front(x, frames, h, fixed.from_complex(cal, 14, 16))[settle:]
        self.rows = snapshots[..., 0] + 1j * snapshots[..., 1]             # (F, N, K), LSB 2^-18
        self.ints = snapshots.astype(np.int64)
        scale = float(1 << 18)

        def subband(signal):
            spectrum = reference.forward(reference.analysis(signal * gain, h / 32768.0, frames)) * cal[None]
            return spectrum[settle:] * scale

        self.desired = subband(desired)
        self.unwanted = subband(interference + noise)
        bin_freq = np.fft.fftfreq(bins)
        self.steering = np.exp(-1j * np.pi * np.sin(np.radians(10.0)) * np.outer(1 + 0.25 * bin_freq, element))

        self.factors = []
        for k in range(bins):
            d, u = reference.weighted_factor(self.rows[:, :, k], LAMBDA / 65536)
            self.factors.append((u.conj().T * d) @ u)
        self.sinr_float = self.sinr(self.weights(self.factors))

    def weights(self, factors):
        """MVDR weights from U^H D U 2^e, the conjugate of Phi."""
        phi = np.conj(np.array(factors))
        return reference.mvdr(phi, self.steering)

    def sinr(self, weights):
        signal = np.einsum("kn,fnk->fk", np.conj(weights), self.desired)
        unwanted = np.einsum("kn,fnk->fk", np.conj(weights), self.unwanted)
        return 10 * np.log10(np.sum(np.abs(signal) ** 2) / np.sum(np.abs(unwanted) ** 2))

    def train(self, widths):
        state = sgr.TrainState(self.elements, self.bins, widths)
        frames = self.ints.shape[0]
        for f in range(frames):
            for k in range(self.bins):
                x = [(int(self.ints[f, n, k, 0]), int(self.ints[f, n, k, 1])) for n in range(self.elements)]
                state.train_row(k, x, LAMBDA)
        return [state.covariance(k) for k in range(self.bins)]

    def measure(self, widths):
        """SINR loss in dB, and the median and worst factor error over the bins relative to float64."""
        factors = self.train(widths)
        errors = [np.linalg.norm(got - want) / np.linalg.norm(want) for got, want in zip(factors, self.factors)]
        try:
            loss = self.sinr_float - self.sinr(self.weights(factors))
        except np.linalg.LinAlgError:
            loss = float("inf")
        return loss, (float(np.median(errors)), max(errors))


def chosen(rows):
    """Narrowest width of each block at which every wider width also passes."""
    result = {}
    for block in SWEEPS:
        best = None
        for _, width, loss, _ in sorted((r for r in rows if r[0] == block), key=lambda r: -r[1]):
            if loss <= SINR_LOSS_DB:
                best = width
            else:
                break
        result[block] = best
    return result


def combined(widths):
    result = sgr.SPEC
    for block, width in widths.items():
        result = widths_of(block, width, result)
    return result


def main():
    scene = Scene()
    print(f"float64: SINR {scene.sinr_float:.2f} dB over {scene.rows.shape[0]} frames, LAMBDA {LAMBDA:#x}")
    loss, error = scene.measure(sgr.SPEC)
    print(f"spec widths: SINR loss {loss:.3f} dB, factor error {error[0]:.1e} median, {error[1]:.1e} worst",
          flush=True)

    rows = []
    for block, widths in SWEEPS.items():
        for width in widths:
            loss, error = scene.measure(widths_of(block, width))
            rows.append((block, width, loss, error))
            print(f"{block:4s} {width:3d}  SINR loss {loss:7.3f} dB  factor error {error[0]:.1e} median, "
                  f"{error[1]:.1e} worst", flush=True)

    narrowest = chosen(rows)
    print("narrowest passing:", narrowest)
    for step in range(0, 3):
        relaxed = {block: width + step for block, width in narrowest.items() if width is not None}
        loss, error = scene.measure(combined(relaxed))
        print(f"all at narrowest + {step}: SINR loss {loss:.3f} dB, factor error {error[0]:.1e} median, "
              f"{error[1]:.1e} worst")
    failing = [block for block, width in narrowest.items() if width is None or width > spec_width(block)]
    if failing:
        print("specified width fails:", " ".join(failing))


if __name__ == "__main__":
    main()

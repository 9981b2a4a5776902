import argparse
import os

import numpy as np
from scipy.optimize import least_squares
from scipy.signal import firwin

TAPS = 8
COEF_SCALE = 1 << 15
PEAK_LIMIT = 0.97


def pr_matrix(h, hop):
    return h.reshape(2 * TAPS, hop)


def pr_residuals(h, hop):
    branches = pr_matrix(h, hop)
    rows = []
    for lag in range(TAPS):
        shift = 2 * lag
        value = np.sum(branches[:2 * TAPS - shift] * branches[shift:], axis=0)
        if lag == 0:
            value = value - 1.0
        rows.append(value)
    return np.concatenate(rows)


def pr_jacobian(h, hop):
    length = h.size
    branches = pr_matrix(h, hop)
    rows = []
    for lag in range(TAPS):
        shift = 2 * lag
        grad = np.zeros((2 * TAPS, hop))
        if lag == 0:
            grad = 2.0 * branches
            block = np.zeros((hop, length))
            for m in range(2 * TAPS):
                block[np.arange(hop), m * hop + np.arange(hop)] = grad[m]
        else:
            block = np.zeros((hop, length))
            for m in range(2 * TAPS):
                partner = np.zeros(hop)
                if m + shift < 2 * TAPS:
                    partner += branches[m + shift]
                if m - shift >= 0:
                    partner += branches[m - shift]
                block[np.arange(hop), m * hop + np.arange(hop)] = partner
        rows.append(block)
    return np.vstack(rows)


def fold(jacobian):
    half = jacobian.shape[1] // 2
    return jacobian[:, :half] + jacobian[:, ::-1][:, :half]


def unfold(params):
    return np.concatenate([params, params[::-1]])


def stop_matrix(bins, length, edge):
    freqs = np.linspace(edge / bins, 0.5, 8 * length)
    centre = (length - 1) / 2
    taps = np.arange(length // 2)
    return 2.0 * np.cos(2 * np.pi * np.outer(freqs, taps - centre))


def design(bins, edge=1.0, stop_weight=0.05):
    """Tight-frame prototype (analysis = synthesis up to scale) in float64."""
    hop = bins // 2
    length = TAPS * bins
    start = firwin(length, 0.75 / bins * 2, window=("kaiser", 7.0))
    start *= np.sqrt(hop / np.sum(start ** 2))
    stop = stop_matrix(bins, length, edge)
    gain = np.sum(start)
    weight = stop_weight / gain * np.sqrt(hop * TAPS / stop.shape[0])

    def residuals(params):
        h = unfold(params)
        return np.concatenate([pr_residuals(h, hop), weight * (stop @ params)])

    def jacobian(params):
        h = unfold(params)
        return np.vstack([fold(pr_jacobian(h, hop)), weight * stop])

    result = least_squares(residuals, start[:length // 2], jac=jacobian, method="lm",
                           xtol=1e-15, ftol=1e-15, max_nfev=400)
    return unfold(result.x)


def stopband_db(h, bins, edge=1.0):
    spectrum = np.abs(np.fft.rfft(h, 64 * h.size))
    freqs = np.arange(spectrum.size) / (64 * h.size)
    return 20 * np.log10(np.max(spectrum[freqs >= edge / bins]) / spectrum[0])


def pr_error_db(h, g, bins):
    hop = bins // 2
    hb = pr_matrix(h, hop)
    gb = pr_matrix(g, hop)
    worst = 0.0
    for lag in range(-TAPS + 1, TAPS):
        shift = 2 * lag
        total = np.zeros(hop)
        for m in range(2 * TAPS):
            if 0 <= m + shift < 2 * TAPS:
                total += gb[m] * hb[m + shift]
        if lag == 0:
            total -= 1.0
        worst = max(worst, np.max(np.abs(total)))
    return 20 * np.log10(worst)


def quantize(bins):
    """Q1.15 pair (h, g). g is scaled up and h down by the same factor so the two tables differ."""
    proto = design(bins)
    peak = np.max(np.abs(proto))
    scale = PEAK_LIMIT / peak
    h = np.round(proto / scale * COEF_SCALE).astype(np.int64)
    g = np.round(proto * scale * COEF_SCALE).astype(np.int64)
    return np.clip(h, -COEF_SCALE, COEF_SCALE - 1), np.clip(g, -COEF_SCALE, COEF_SCALE - 1)


def path(folder, bins):
    return os.path.join(folder, f"proto_k{bins}.txt")


def write(folder, bins, h, g):
    with open(path(folder, bins), "w") as handle:
        handle.write(f"# written by dv/model/proto.py, K={bins}, columns h g, Q1.15 decimal\n")
        for a, b in zip(h, g):
            handle.write(f"{a} {b}\n")


def load(folder, bins):
    data = np.loadtxt(path(folder, bins), dtype=np.int64, comments="#")
    return data[:, 0].copy(), data[:, 1].copy()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=os.path.join(os.path.dirname(__file__), "..", "tests", "cases"))
    parser.add_argument("--bins", type=int, nargs="*", default=[16, 32, 64, 128])
    args = parser.parse_args()
    for bins in args.bins:
        h, g = quantize(bins)
        write(args.out, bins, h, g)
        print(f"K={bins:4d} stopband h {stopband_db(h / COEF_SCALE, bins):7.1f} dB "
              f"g {stopband_db(g / COEF_SCALE, bins):7.1f} dB "
              f"condition error {pr_error_db(h / COEF_SCALE, g / COEF_SCALE, bins):7.1f} dB")


if __name__ == "__main__":
    main()

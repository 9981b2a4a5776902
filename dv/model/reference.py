import numpy as np
import scipy.linalg


def analysis(x, h, frames):
    """x (samples, N) complex from sample 0, h float. Returns v' (frames, N, K) with even frames swapped."""
    bins = h.size // 8
    hop = bins // 2
    history = 8 * bins - hop
    padded = np.zeros((history + frames * hop, x.shape[1]), dtype=complex)
    padded[history:history + min(x.shape[0], frames * hop)] = x[:frames * hop]
    v = np.zeros((frames, x.shape[1], bins), dtype=complex)
    for frame in range(frames):
        window = padded[frame * hop:frame * hop + 8 * bins] * h[:, None]
        block = window.reshape(8, bins, -1).sum(axis=0).T
        v[frame] = np.roll(block, -hop, axis=-1) if frame % 2 == 0 else block
    return v


def forward(v):
    return np.fft.fft(v, axis=-1) / v.shape[-1]


def inverse(spectrum):
    return np.fft.ifft(spectrum, axis=-1) * spectrum.shape[-1]


def weigh(spectrum, weights):
    """spectrum (F, N, K), weights (F, B, K, N) or (B, K, N). Returns (F, B, K)."""
    if weights.ndim == 3:
        return np.einsum("bkn,fnk->fbk", np.conj(weights), spectrum)
    return np.einsum("fbkn,fnk->fbk", np.conj(weights), spectrum)


def synthesis(z, g, samples):
    """z (F, B, K) before the half swap. Returns y (samples, B)."""
    frames, beams, bins = z.shape
    hop = bins // 2
    history = 8 * bins - hop
    acc = np.zeros((history + frames * hop + hop, beams), dtype=complex)
    index = np.arange(8 * bins)
    for frame in range(frames):
        block = np.roll(z[frame], -hop, axis=-1) if frame % 2 == 0 else z[frame]
        acc[frame * hop:frame * hop + 8 * bins] += g[:, None] * block[:, index % bins].T
    return acc[history:history + samples]


def chain(x, frames, h, g, cal, weights, samples):
    """cal (N, K) complex, weights (B, K, N) or per frame (F, B, K, N)."""
    spectrum = forward(analysis(x, h, frames)) * cal[None]
    return synthesis(inverse(weigh(spectrum, weights)), g, samples)


def mvdr(covariance, steering):
    """covariance (K, N, N), steering (K, N). Returns w (K, N) with w^H a = 1."""
    solved = np.linalg.solve(covariance, steering[..., None])[..., 0]
    gain = np.einsum("kn,kn->k", np.conj(steering), solved)
    return solved / np.conj(gain)[:, None]


def weighted_factor(rows, lam):
    """rows (T, N) complex, oldest first. Returns d (N,) and unit upper u (N, N) with U^H D U = conj(Phi)."""
    rows = np.asarray(rows, dtype=complex)
    count, elements = rows.shape
    weights = np.sqrt(float(lam) ** np.arange(count - 1, -1, -1))
    r = scipy.linalg.qr(weights[:, None] * rows, mode="r")[0]
    d = np.zeros(elements)
    u = np.eye(elements, dtype=complex)
    for j in range(min(count, elements)):
        pivot = r[j, j]
        if pivot != 0:
            d[j] = abs(pivot) ** 2
            u[j, j + 1:] = r[j, j + 1:] / pivot
    return d, u

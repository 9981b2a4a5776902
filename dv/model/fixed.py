from dataclasses import dataclass

import numpy as np

IN_FRAC = 15
OUT_W = 16
OUT_FRAC = 15
TW_POINTS = 128
WGT_BIAS = 17  # a weight is (re + j im) 2^(EXP - WGT_BIAS)
WGT_EXP_MAX = 15


@dataclass(frozen=True)
class Formats:
    """Block widths. Every datapath word keeps the range +-2, so its LSB is 2^-(width-2). The
    weights are the exception, with a mantissa of wgt bits and an exponent."""

    coef: int = 16   # prototypes h and g, Q1.15 at 16
    afb: int = 20    # polyphase output v
    fft: int = 20    # forward FFT stages and output X
    tw: int = 16     # twiddles, Q2.14 at 16
    cal_coef: int = 16
    cal: int = 20    # calibrated X'
    wgt: int = 14    # weight mantissa parts
    bwe: int = 20    # beam output Z
    ifft: int = 20   # inverse FFT stages and output z
    psum: int = 19   # synthesis partial sums, saturated after every frame

    @property
    def coef_frac(self):
        return self.coef - 1

    @staticmethod
    def frac(width):
        return width - 2


SPEC = Formats()


# INTEGER ARITHMETIC
def rnd(x, shift):
    if shift <= 0:
        return x << -shift
    return (x + (1 << (shift - 1))) >> shift


def sat(x, width):
    return np.clip(x, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def align(x, frac_from, frac_to, width):
    return sat(rnd(x, frac_from - frac_to), width)


def cmul(a, b):
    re = a[..., 0] * b[..., 0] - a[..., 1] * b[..., 1]
    im = a[..., 0] * b[..., 1] + a[..., 1] * b[..., 0]
    return np.stack([re, im], axis=-1)


def conj(a):
    return np.stack([a[..., 0], -a[..., 1]], axis=-1)


def round_away(value):
    return np.sign(value) * np.floor(np.abs(value) + 0.5)


def to_complex(a, frac):
    return (a[..., 0] + 1j * a[..., 1]) / float(1 << frac)


def from_complex(z, frac, width):
    scaled = np.asarray(z) * float(1 << frac)
    re = round_away(scaled.real).astype(np.int64)
    im = round_away(scaled.imag).astype(np.int64)
    return sat(np.stack([re, im], axis=-1), width)


# TWIDDLES AND INDEX ORDER
def twiddles(width=16):
    frac = width - 2
    angle = 2 * np.pi * np.arange(TW_POINTS // 2) / TW_POINTS
    re = round_away((1 << frac) * np.cos(angle))
    im = round_away(-(1 << frac) * np.sin(angle))
    return np.stack([re, im], axis=-1).astype(np.int64)


def bitrev(klog):
    index = np.arange(1 << klog)
    out = np.zeros_like(index)
    for bit in range(klog):
        out |= ((index >> bit) & 1) << (klog - 1 - bit)
    return out


# FFT
def fft_dif(block, is_inverse, width=20, tw_width=16):
    """Radix-2 DIF over the second-to-last axis; block holds integers at LSB 2^-(width-2)."""
    bins = block.shape[-2]
    klog = bins.bit_length() - 1
    table = twiddles(tw_width)
    tw_frac = tw_width - 2
    lead = block.shape[:-2]
    a = block.astype(np.int64)
    for stage in range(klog):
        span = bins >> (stage + 1)
        a = a.reshape(lead + (bins // (2 * span), 2, span, 2))
        x = a[..., 0, :, :]
        y = a[..., 1, :, :]
        w = table[(np.arange(span) << stage) * TW_POINTS // bins]
        if is_inverse:
            top = sat(x + y, width)
            bottom = sat(rnd(cmul(x - y, conj(w)), tw_frac), width)
        else:
            top = sat(rnd(x + y, 1), width)
            bottom = sat(rnd(cmul(x - y, w), tw_frac + 1), width)
        a = np.stack([top, bottom], axis=-3).reshape(lead + (bins, 2))
    return a[..., bitrev(klog), :]


def half_swap(block):
    """Swap the halves of even frames; the frame axis is axis 0."""
    out = block.copy()
    half = block.shape[-2] // 2
    even = (np.arange(block.shape[0]) % 2) == 0
    out[even] = np.roll(block[even], -half, axis=-2)
    return out


# ANALYSIS
def analysis(x, h, frames, fmt=SPEC):
    """x: (samples, elements, 2) Q1.15 of one mode from sample 0. Returns v' (frames, elements, K, 2)."""
    bins = h.size // 8
    hop = bins // 2
    elements = x.shape[1]
    history = 8 * bins - hop
    padded = np.zeros((history + frames * hop, elements, 2), dtype=np.int64)
    padded[history:history + min(x.shape[0], frames * hop)] = x[:frames * hop]
    starts = np.arange(frames) * hop
    windows = padded[starts[:, None] + np.arange(8 * bins)[None, :]]     # (F, 8K, N, 2)
    windows = windows.reshape(frames, 8, bins, elements, 2)
    taps = h.reshape(8, bins).astype(np.int64)
    acc = np.einsum("ftkne,tk->fkne", windows, taps)
    afb_frac = Formats.frac(fmt.afb)
    v = sat(rnd(acc, IN_FRAC + fmt.coef_frac - afb_frac), fmt.afb)
    v = np.transpose(v, (0, 2, 1, 3))                                       # (F, N, K, 2)
    return half_swap(v)


def forward(v, fmt=SPEC):
    data = align(v, Formats.frac(fmt.afb), Formats.frac(fmt.fft), fmt.fft)
    return fft_dif(data, False, fmt.fft, fmt.tw)


def calibrate(spectrum, cal, fmt=SPEC):
    """spectrum (F, N, K, 2), cal (N, K, 2) Q2.14."""
    product = cmul(spectrum, cal[None])
    shift = Formats.frac(fmt.cal_coef) + Formats.frac(fmt.fft) - Formats.frac(fmt.cal)
    return sat(rnd(product, shift), fmt.cal)


# WEIGHTS
def weight_values(weights):
    """Complex values of weights (..., 3) of (re, im, EXP)."""
    weights = np.asarray(weights)
    return (weights[..., 0] + 1j * weights[..., 1]) * np.exp2(weights[..., 2] - WGT_BIAS)


def quantize_weights(w, mantissa=14):
    """Complex weights as (re, im, EXP) with the smallest EXP that holds both parts, parts rounded
    half away from zero and saturated at EXP 15."""
    w = np.asarray(w, dtype=complex)
    top = 1 << (mantissa - 1)
    out = np.zeros(w.shape + (3,), dtype=np.int64)
    pending = np.ones(w.shape, dtype=bool)
    for exp in range(WGT_EXP_MAX + 1):
        scaled = w * 2.0 ** (WGT_BIAS - exp)
        re, im = round_away(scaled.real), round_away(scaled.imag)
        fits = pending & (re >= -top) & (re < top) & (im >= -top) & (im < top)
        if exp == WGT_EXP_MAX:
            fits = pending
            re, im = np.clip(re, -top, top - 1), np.clip(im, -top, top - 1)
        out[fits] = np.stack([re[fits], im[fits], np.full(re[fits].shape, exp)], axis=-1)
        pending &= ~fits
    return out


def weigh(spectrum, weights, fmt=SPEC):
    """spectrum (N, K, 2) of one frame, weights (B, K, N, 3) of (re, im, EXP) or None per beam.
    Returns (B, K, 2)."""
    beams = len(weights)
    bins = spectrum.shape[1]
    out = np.zeros((beams, bins, 2), dtype=np.int64)
    shift = WGT_BIAS + Formats.frac(fmt.cal) - Formats.frac(fmt.bwe)
    for beam, weight in enumerate(weights):
        if weight is None:
            continue
        weight = np.transpose(np.asarray(weight, dtype=np.int64), (1, 0, 2))    # (N, K, 3)
        product = cmul(conj(weight[..., :2]), spectrum) << weight[..., 2:3]
        out[beam] = sat(rnd(product.sum(axis=0), shift), fmt.bwe)
    return out


def inverse(spectrum, fmt=SPEC):
    data = align(spectrum, Formats.frac(fmt.bwe), Formats.frac(fmt.ifft), fmt.ifft)
    return fft_dif(data, True, fmt.ifft, fmt.tw)


def synthesis(z, g, samples, fmt=SPEC):
    """z' (F, B, K, 2) after the half swap. Returns y (samples, B, 2) for samples 0 .. samples-1."""
    frames, beams, bins, _ = z.shape
    hop = bins // 2
    history = 8 * bins - hop
    acc = np.zeros((history + frames * hop + hop, beams, 2), dtype=np.int64)
    taps = g.astype(np.int64)
    index = np.arange(8 * bins)
    psum_frac = Formats.frac(fmt.psum)
    shift = fmt.coef_frac + Formats.frac(fmt.ifft) - psum_frac
    for frame in range(frames):
        part = rnd(taps[:, None, None] * z[frame][:, index % bins, :].transpose(1, 0, 2), shift)
        window = slice(frame * hop, frame * hop + 8 * bins)
        acc[window] = sat(acc[window] + part, fmt.psum)
    y = sat(rnd(acc[history:history + samples], psum_frac - OUT_FRAC), OUT_W)
    return y


def front(x, frames, h, cal, fmt=SPEC):
    """Calibrated sub-band snapshots X' (frames, N, K, 2), the input of beam weighting and training."""
    return calibrate(forward(analysis(x, h, frames, fmt), fmt), cal, fmt)


def back(spectrum, frame_weights, g, samples, fmt=SPEC):
    frames, _, bins, _ = spectrum.shape
    beams = len(frame_weights[0]) if frames else 0
    z = np.zeros((frames, beams, bins, 2), dtype=np.int64)
    for frame in range(frames):
        z[frame] = weigh(spectrum[frame], frame_weights[frame], fmt)
    return synthesis(half_swap(inverse(z, fmt)), g, samples, fmt)


def chain(x, frames, h, g, cal, frame_weights, samples, fmt=SPEC):
    """One mode from its first sample: input x, per-frame beam weights. Returns y (samples, B, 2)."""
    return back(front(x, frames, h, cal, fmt), frame_weights, g, samples, fmt)

import os
from dataclasses import dataclass

import numpy as np
import scipy.linalg

import fixed
import proto
import reference

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
DP_FRAC = 18  # calibrated samples X'
LSB_POWER = 2.0 ** (-2 * DP_FRAC)  # d, T and the loading floor count in this unit at exponent 0
EPS_ONE = 1 << 16
FCFS_FRAC = 24
DELAY_FRAC = 16


# GEOMETRY AND STEERING
def line_delays(elements, angle, spacing=0.5, fc_fs=4.0):
    """Delays in input sample periods of a uniform line array, spacing in wavelengths at f_c."""
    return np.arange(elements) * spacing * np.sin(np.radians(angle)) / fc_fs


def signed_bins(bins):
    k = np.arange(bins)
    return np.where(k < bins // 2, k, k - bins)


def steering(delays, fc_fs, bins):
    """a_n(f_k) = exp(-j 2 pi (f_c/Fs + k_s/K) tau_n) for every natural bin k, shape (K, N)."""
    freq = fc_fs + signed_bins(bins) / bins
    return np.exp(-2j * np.pi * np.outer(freq, np.asarray(delays, dtype=float)))


def wideband(rng, length, delays, fc_fs, rms):
    """Complex white source of rms per part arriving with the given delays, shape (length, N).

    The delay is applied per FFT frequency of the record, so it is exact for a periodic record.
    """
    spectrum = np.fft.fft(rms * (rng.standard_normal(length) + 1j * rng.standard_normal(length)))
    freq = fc_fs + np.fft.fftfreq(length)
    phase = np.exp(-2j * np.pi * np.outer(freq, np.asarray(delays, dtype=float)))
    return np.fft.ifft(spectrum[:, None] * phase, axis=0)


def tone_signal(rng, length, delays, fc_fs, freqs, amplitude):
    """Sum of complex tones of the given amplitude and random phase at freqs (cycles per sample),
    arriving with the given delays, shape (length, N)."""
    t = np.arange(length)
    out = np.zeros((length, len(delays)), dtype=complex)
    for freq in np.atleast_1d(freqs):
        start = np.exp(2j * np.pi * rng.uniform())
        phase = np.exp(-2j * np.pi * (fc_fs + freq) * np.asarray(delays, dtype=float))
        out += amplitude * start * np.exp(2j * np.pi * freq * t)[:, None] * phase[None, :]
    return out


# SCENARIO
class Scene:
    """Look source, two interferers and element noise, through the bit-exact front end.

    Geometry is given by per-element delays in sample periods, so any array can be used.
    Powers are per element relative to the noise: snr_db for the look source and inr_db for
    each interferer. With tones set, the look source is one tone on every bin centre and each
    interferer one tone in every bin at a random offset within the bin. The interferers start at
    frame onset.
    """

    def __init__(self, elements=8, bins=64, frames=200, settle=16, seed=2, fc_fs=4.0,
                 look=None, interferers=None, snr_db=0.0, inr_db=50.0, peak_rms=0.2, tones=False,
                 onset=0):
        self.elements, self.bins, self.fc_fs = elements, bins, fc_fs
        self.look = line_delays(elements, 10.0, fc_fs=fc_fs) if look is None else np.asarray(look)
        if interferers is None:
            interferers = [line_delays(elements, 35.0, fc_fs=fc_fs), line_delays(elements, -50.0, fc_fs=fc_fs)]
        self.interferers = [np.asarray(value) for value in interferers]
        rng = np.random.default_rng(seed)
        length = frames * bins // 2

        # sources, scaled so the sum stays well inside the input range
        total = 1.0 + 10 ** (snr_db / 10) + len(self.interferers) * 10 ** (inr_db / 10)
        noise_rms = peak_rms / np.sqrt(total)
        if tones:
            centres = signed_bins(bins) / bins
            tone_rms = noise_rms * np.sqrt(2.0 / bins)
            desired = tone_signal(rng, length, self.look, fc_fs, centres, tone_rms * 10 ** (snr_db / 20))
            interference = np.zeros((length, elements), dtype=complex)
            for delays in self.interferers:
                offsets = centres + rng.uniform(-0.5, 0.5, bins) / bins
                interference += tone_signal(rng, length, delays, fc_fs, offsets, tone_rms * 10 ** (inr_db / 20))
        else:
            desired = wideband(rng, length, self.look, fc_fs, noise_rms * 10 ** (snr_db / 20))
            interference = np.zeros((length, elements), dtype=complex)
            for delays in self.interferers:
                interference += wideband(rng, length, delays, fc_fs, noise_rms * 10 ** (inr_db / 20))
        interference[:onset * bins // 2] = 0
        noise = noise_rms * (rng.standard_normal((length, elements))
                             + 1j * rng.standard_normal((length, elements)))

        # bit-exact snapshots and float64 parts, all in LSBs of X'
        h, _ = proto.load(CASES, bins)
        self.cal = np.zeros((elements, bins, 2), dtype=np.int64)
        self.cal[..., 0] = 1 << 14
        x = fixed.from_complex(desired + interference + noise, 15, 16)
        self.ints = fixed.front(x, frames, h, self.cal)[settle:]           # (F, N, K, 2)
        self.rows = self.ints[..., 0] + 1j * self.ints[..., 1]
        scale = float(1 << DP_FRAC)

        def subband(signal):
            return reference.forward(reference.analysis(signal, h / 32768.0, frames))[settle:] * scale

        self.desired = subband(desired)
        self.interference = subband(interference)
        self.noise = subband(noise)
        self.steering = steering(self.look, fc_fs, bins)

    def bin_rows(self, k):
        """Training rows of bin k, oldest first, shape (F, N)."""
        return self.rows[:, :, k]

    def bin_ints(self, k, frame):
        return [(int(self.ints[frame, n, k, 0]), int(self.ints[frame, n, k, 1])) for n in range(self.elements)]


# LOADING
def loading(trace, elements, eps, floor):
    """s = max(eps T / N, s_floor) in LSBs of X' power; eps and floor are the register values."""
    return max(eps / EPS_ONE * trace / elements, float(floor))


def weighted_trace(rows, lam):
    rows = np.asarray(rows)
    weights = float(lam) ** np.arange(rows.shape[0] - 1, -1, -1)
    return float(np.sum(weights[:, None] * np.abs(rows) ** 2))


# MVDR BY QR
def loaded_factor(rows, lam, load):
    """Upper R with R^H R = conj(Phi) + s I, Phi the lambda-weighted sum of x x^H."""
    rows = np.asarray(rows, dtype=complex)
    elements = rows.shape[1]
    weights = np.sqrt(float(lam) ** np.arange(rows.shape[0] - 1, -1, -1))
    stacked = np.vstack([weights[:, None] * rows, np.sqrt(load) * np.eye(elements)])
    return scipy.linalg.qr(stacked, mode="r")[0][:elements]


def solve(r, a):
    """w with w^H a = 1 and s = a^H Phi^-1 a, for Phi = R^T conj(R)."""
    z = scipy.linalg.solve_triangular(r, a, trans="T", lower=False)
    s = float(np.real(np.vdot(z, z)))
    v = scipy.linalg.solve_triangular(np.conj(r), z, lower=False)
    return v / s, s


def weights(rows_by_bin, lam, steer, eps, floor):
    """Float64 MVDR weights (K, N) from each bin's rows (F, N) and the specified loading."""
    out = np.zeros(steer.shape, dtype=complex)
    for k, rows in enumerate(rows_by_bin):
        load = loading(weighted_trace(rows, lam), steer.shape[1], eps, floor)
        out[k], _ = solve(loaded_factor(rows, lam, load), steer[k])
    return out


def weights_from_factor(factors, traces, steer, eps, floor):
    """Float64 MVDR weights from stored factors U^H D U 2^e (conj(Phi)) and their traces T 2^e."""
    out = np.zeros(steer.shape, dtype=complex)
    elements = steer.shape[1]
    for k, (factor, trace) in enumerate(zip(factors, traces)):
        loaded = np.conj(factor) + loading(trace, elements, eps, floor) * np.eye(elements)
        solved = np.linalg.solve(loaded, steer[k])
        out[k] = solved / np.conj(np.vdot(steer[k], solved))
    return out


# FIGURES OF MERIT
def output_power(w, part):
    """Power of w^H x summed over frames and bins; part (F, N, K)."""
    return float(np.sum(np.abs(np.einsum("kn,fnk->fk", np.conj(w), part)) ** 2))


def sinr_db(w, scene):
    unwanted = output_power(w, scene.interference + scene.noise)
    return 10 * np.log10(output_power(w, scene.desired) / unwanted)


def residual_db(w, scene):
    """Output interference power relative to the noise power of one element."""
    per_element = float(np.sum(np.abs(scene.noise) ** 2)) / scene.elements
    return 10 * np.log10(output_power(w, scene.interference) / per_element)


def gain_db(w, steer):
    """20 log10 |w^H a| per bin."""
    return 20 * np.log10(np.abs(np.einsum("kn,kn->k", np.conj(w), steer)))


def quantize_weights(w, mantissa=fixed.SPEC.wgt):
    """Weights in the weight format, round to nearest, as (re, im, EXP) of the smallest exponent (K, N, 3)."""
    return fixed.quantize_weights(w, mantissa)


def weights_of_ints(w):
    return fixed.weight_values(w)


def weight_tolerance(w):
    """Error allowed to each weight (..., 3) against float64: half its own LSB for the rounding
    and half an LSB of 2^-14 for the solves."""
    return np.exp2(np.asarray(w)[..., 2] - float(fixed.WGT_BIAS + 1)) + 2.0 ** -15


# CAPON SPECTRUM
def capon(rows, steer, lam=1.0, load=0.0):
    """P = 1 / (a^H R^-1 a) for each steering vector of steer (D, N).

    R = sum_t lam^(F-1-t) x_t x_t^H + load I over the snapshots rows (F, N), with no 1/F, as the
    array accumulates it. P is in the squared unit of the rows.
    """
    rows = np.asarray(rows, dtype=complex)
    steer = np.asarray(steer, dtype=complex)
    weights = float(lam) ** np.arange(rows.shape[0] - 1, -1, -1)
    covariance = (rows.T * weights) @ rows.conj() + load * np.eye(rows.shape[1])
    solved = scipy.linalg.solve(covariance, steer.T, assume_a="her")
    return 1.0 / np.real(np.einsum("nd,nd->d", steer.T.conj(), solved))


def peaks(values, count=None):
    """Indices of the local maxima of a spectrum, largest first. An end point counts when it is
    above its one neighbour, and a flat top counts once, at its first index."""
    values = np.asarray(values, dtype=float)
    found = []
    for index in range(len(values)):
        left = values[index - 1] if index > 0 else -np.inf
        right = values[index + 1] if index + 1 < len(values) else -np.inf
        if values[index] > left and values[index] >= right:
            found.append(index)
    found.sort(key=lambda index: -values[index])
    return found if count is None else found[:count]


# THESIS SCENARIO
@dataclass
class Thesis:
    """Capon scenario of "Digital Hardware Aspects of Multiantenna Algorithms" (Capon beamformer)
    as block stimulus: a four-element line array at half a wavelength, two uncorrelated narrowband
    sources in one bin, and a scan of 0 to 180 degrees from the array axis.

    The sources fill the band of bin `bin` (width Fs/K around its centre) and the array spacing
    is half a wavelength at that bin's frequency. SNR is each source against the noise in the
    same band. One frame in R = 1 trains with LAMBDA = 0xFFFF, so every analysis frame is a
    snapshot, and delay row 8 + d holds direction `angles[d]`.
    """

    n: int
    k: int
    m: int
    p: int
    r: int
    lam: int  # LAMBDA register
    bin: int
    fc_fs: int  # FC_FS register, signed, LSB 2^-24
    frames: int  # analysis frames, all trained
    samples: np.ndarray  # input (frames K/2, N, 2), Q1.15 (re, im)
    delays: list  # delay rows 8 to 8 + D - 1, taus with LSB 2^-16
    angles: np.ndarray  # degrees from the array axis
    sources: tuple  # source angles in degrees
    snr_db: float

    @property
    def freq(self):
        """Frequency of the source bin in cycles per input sample."""
        return self.fc_fs / float(1 << FCFS_FRAC) + (self.bin if self.bin < self.k // 2 else self.bin - self.k) / self.k

    def steering(self):
        """float64 a_n(f) of every direction (D, N) from the delay table as the block holds it."""
        tau = np.asarray(self.delays, dtype=float) / float(1 << DELAY_FRAC)
        return np.exp(-2j * np.pi * self.freq * tau)


def axis_delays(elements, angle, freq, spacing=0.5):
    """Delays in input sample periods of a line array for an angle from its axis."""
    return np.arange(elements) * spacing * np.cos(np.radians(angle)) / freq


def thesis_scenario(seed=1, snapshots=120, snr_db=10.0, sources=(60.0, 120.0), bins=16, source_bin=2,
                    fc_fs=4.0, noise_rms=0.08):
    elements, hop = 4, bins // 2
    length = snapshots * hop
    fc_reg = int(round(fc_fs * (1 << FCFS_FRAC)))
    freq = fc_reg / float(1 << FCFS_FRAC) + (source_bin if source_bin < bins // 2 else source_bin - bins) / bins
    angles = np.arange(181.0)
    delays = [[int(round(tau * (1 << DELAY_FRAC))) for tau in axis_delays(elements, angle, freq)]
              for angle in angles]
    rng = np.random.default_rng(seed)

    # band-limited sources, delayed per frequency of the periodic record
    offset = np.fft.fftfreq(length)
    band = np.abs(offset - (freq - fc_reg / float(1 << FCFS_FRAC))) <= 0.5 / bins
    rms = noise_rms * np.sqrt(10 ** (snr_db / 10) / bins)
    x = noise_rms * (rng.standard_normal((length, elements)) + 1j * rng.standard_normal((length, elements)))
    for angle in sources:
        spectrum = np.fft.fft(rng.standard_normal(length) + 1j * rng.standard_normal(length)) * band
        spectrum *= rms * np.sqrt(length / np.sum(band))
        phase = np.exp(-2j * np.pi * np.outer(fc_reg / float(1 << FCFS_FRAC) + offset,
                                              axis_delays(elements, angle, freq)))
        x += np.fft.ifft(spectrum[:, None] * phase, axis=0)

    samples = fixed.from_complex(x, 15, 16)
    return Thesis(n=elements, k=bins, m=1, p=12, r=1, lam=0xFFFF, bin=source_bin, fc_fs=fc_reg,
                  frames=snapshots, samples=samples, delays=delays, angles=angles, sources=tuple(sources),
                  snr_db=snr_db)


def thesis_rows(scenario, cal=None):
    """Calibrated samples X' (F, N) of the source bin as complex LSBs, with the project's
    prototype and unity calibration unless cal (N, K, 2) is given."""
    h, _ = proto.load(CASES, scenario.k)
    if cal is None:
        cal = np.zeros((scenario.n, scenario.k, 2), dtype=np.int64)
        cal[..., 0] = 1 << 14
    ints = fixed.front(scenario.samples, scenario.frames, h, cal)[:, :, scenario.bin]
    return ints[..., 0] + 1j * ints[..., 1]


def peak_angles(scenario, values, count=2):
    """Angles of the count largest peaks of a spectrum over the scenario's angles, in increasing order."""
    return sorted(float(scenario.angles[index]) for index in peaks(values, count))


def thesis_reference(scenario, rows, eps=0x0010, floor=1):
    """float64 Capon spectrum over the scenario's angles from the rows the block trains on, with
    the block's forgetting and loading, in the units of the scan results (LSB^2 of X' is 2^-36)."""
    lam = scenario.lam / float(EPS_ONE)
    load = loading(weighted_trace(rows, lam), scenario.n, eps, floor)
    return capon(rows, scenario.steering(), lam, load) * LSB_POWER

import numpy as np

import sgr
import slv
import stg

# PACKAGE CONSTANTS
SCAN_DIRS = 256
SCAN_ROW0 = 8  # delay row of direction 0, after the BEAM_MAX beam sets
SCN_GROUP_BINS = 16
BEAT_BYTES = 16
WORDS_PER_BEAT = 4

# BINARY32
F32_BIAS = 127
F32_EXP_MAX = 255
F32_MAN_W = 23
F32_INF = 0x7F800000


def binary32(r, exp, zero=False):
    """Word of P = r 2^exp, r a PE float (man, x) from the reciprocal unit and exp the bin's e_k."""
    if zero:
        return F32_INF
    man, x = r
    if not (1 << F32_MAN_W) <= man < (1 << (F32_MAN_W + 1)):
        raise ValueError(f"reciprocal mantissa {man:#x} is not normalized")
    biased = x + F32_MAN_W + exp + F32_BIAS
    if biased >= F32_EXP_MAX:
        return F32_INF
    if biased <= 0:
        return 0
    return (biased << F32_MAN_W) | (man & ((1 << F32_MAN_W) - 1))


def as_float(words):
    return np.asarray(words, dtype=np.uint32).view(np.float32)


# STEERING
def steering_rows(delays, fc_fs, bins):
    """Steering values of every direction, bin and element as an int64 array (D, K, N, 2).

    delays is a list of D rows of N signed taus (LSB 2^-16), fc_fs the signed FC_FS value.
    Same arithmetic as stg.value, over arrays.
    """
    k_log2 = bins.bit_length() - 1
    tau = np.asarray(delays, dtype=np.int64)
    k = np.arange(bins, dtype=np.int64)
    freq = fc_fs + np.where(k < bins // 2, k, k - bins) * (1 << (stg.FCFS_FRAC - k_log2))
    turns = (freq[None, :, None] * tau[:, None, :]) & ((1 << stg.PHASE_W) - 1)
    theta = ((turns + (1 << 15)) >> 16) & ((1 << stg.THETA_W) - 1)
    return stg.values_of_theta(theta)


# ONE BIN
def forward_result(copy, steering):
    """(r, zero) of one forward solve: r = rcp(s) as a PE float, zero when s is zero.

    A mantissa narrower than binary32 is widened with zeros.
    """
    wd = copy.widths
    _, s = slv.forward(copy, steering)
    if s[0] == 0:
        return sgr.ZERO, True
    man, exp = sgr.pf_narrow(sgr.rcp(s, wd), wd.man, wd.p)
    pad = F32_MAN_W + 1 - wd.man
    return (man << pad if pad >= 0 else man >> -pad, exp - pad), False


def bin_results(state, k, steering, eps, floor, widths=None):
    """Results (r, zero, e_k) of bin k for every direction; steering (D, K, N, 2) from steering_rows."""
    copy = slv.load(state, k, eps, floor, widths)
    exp = state.e[k]
    out = []
    for direction in range(steering.shape[0]):
        values = [(int(re), int(im)) for re, im in steering[direction, k]]
        r, zero = forward_result(copy, values)
        out.append((r, zero, exp))
    return out


def bin_words(state, k, steering, eps, floor):
    return [binary32(r, exp, zero) for r, zero, exp in bin_results(state, k, steering, eps, floor)]


# WHOLE SCAN
def spectrum(state, delays, fc_fs, eps, floor, bins=None):
    """binary32 words P(d, k) as uint32 (D, K).

    state is one TrainState, or a list with the state each group of 16 bins loaded from.
    """
    states = state if isinstance(state, (list, tuple)) else None
    bins = (states[0] if states else state).k if bins is None else bins
    steering = steering_rows(delays, fc_fs, bins)
    words = np.zeros((len(delays), bins), dtype=np.uint32)
    for k in range(bins):
        source = states[k // SCN_GROUP_BINS] if states else state
        words[:, k] = bin_words(source, k, steering, eps, floor)
    return words


def sums(words):
    """S(d) as uint32 (D): binary32 additions in increasing k, starting with P(d, 0)."""
    values = as_float(words)
    total = values[:, 0].copy()
    with np.errstate(over="ignore"):
        for k in range(1, values.shape[1]):
            total = total + values[:, k]
    return total.astype(np.float32).view(np.uint32)


# MEMORY
def jobs(base, bins, dirs, summed):
    """Writer jobs of a scan in order: (beat address, beats); base is the SCAN_BASE byte address."""
    if base % BEAT_BYTES:
        raise ValueError(f"scan base {base:#x} is not 16-byte aligned")
    start = base // BEAT_BYTES
    if summed:
        out = [(start, -(-dirs // WORDS_PER_BEAT))]
    else:
        beats = dirs * SCN_GROUP_BINS // WORDS_PER_BEAT
        out = [(start + group * beats, beats) for group in range(bins // SCN_GROUP_BINS)]
    if sum(beats for _, beats in out) + start > 1 << (32 - 4):
        raise ValueError(f"scan at {base:#x} runs past the top of the address space")
    return out


def pack(words):
    beat = 0
    for index, word in enumerate(words):
        beat |= int(word) << (32 * index)
    return beat


def image(words, base, summed=False):
    """{beat address: 128-bit beat} of a scan's writes. words is (D, K) from spectrum();
    with summed set the beats hold sums(words)."""
    words = np.asarray(words, dtype=np.uint32)
    dirs, bins = words.shape
    layout = jobs(base, bins, dirs, summed)
    start = layout[0][0]
    out = {}
    if summed:
        total = [int(value) for value in sums(words)]
        total += [0] * (-len(total) % WORDS_PER_BEAT)
        for beat in range(len(total) // WORDS_PER_BEAT):
            out[start + beat] = pack(total[WORDS_PER_BEAT * beat:WORDS_PER_BEAT * (beat + 1)])
        return out
    for group, (address, _) in enumerate(layout):
        for direction in range(dirs):
            for part in range(SCN_GROUP_BINS // WORDS_PER_BEAT):
                first = group * SCN_GROUP_BINS + part * WORDS_PER_BEAT
                beat = address + direction * (SCN_GROUP_BINS // WORDS_PER_BEAT) + part
                out[beat] = pack(words[direction, first:first + WORDS_PER_BEAT])
    return out


# FROM THE TOP-LEVEL MODEL
def model_inputs(model, last_dir):
    """Delay rows 8 to 8 + last_dir, FC_FS, EPS and S_FLOOR of an ib_model.IbModel, for the mode in use."""
    n = model.active.n
    delays = []
    for direction in range(last_dir + 1):
        row = model.delay[SCAN_ROW0 + direction][:n]
        if any(value is None for value in row):
            raise ValueError(f"delay row {SCAN_ROW0 + direction} not loaded for N = {n}")
        delays.append(list(row))
    return delays, sgr.to_signed(model.fc_fs, 32), model.eps, model.s_floor


def model_scan(model, last_dir, base, summed=False, state=None):
    """(words (D, K), image) of a scan of the model's stored state, or of the given state(s)."""
    delays, fc_fs, eps, floor = model_inputs(model, last_dir)
    mode = model.active
    state = model.train_state() if state is None else state
    if state is None:
        state = sgr.TrainState(mode.n, mode.k)
    if isinstance(state, sgr.TrainState) and (state.n, state.k) != (mode.n, mode.k):
        raise ValueError(f"state of N = {state.n}, K = {state.k} scanned in N = {mode.n}, K = {mode.k}")
    words = spectrum(state, delays, fc_fs, eps, floor, model.active.k)
    return words, image(words, base, summed)

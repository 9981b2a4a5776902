import numpy as np

from sgr import weight_of_word, weight_word

BEAT_BYTES = 16
WORD_MASK = 0xFFFFFFFF


def pack(words):
    beat = 0
    for index, word in enumerate(words):
        beat |= (int(word) & WORD_MASK) << (32 * index)
    return beat


def start_beat(base):
    if base % BEAT_BYTES:
        raise ValueError(f"dump base {base:#x} is not 16-byte aligned")
    return base // BEAT_BYTES


# WEIGHT DUMP
def walk_order(bins):
    """Bins in the engine's order: position q holds bin k with q = 2 (k mod K/2) + k div (K/2)."""
    half = bins // 2
    return [q // 2 + (q % 2) * half for q in range(bins)]


def weight_words(weights, n, k, m):
    """Words of a weight dump in address order; weights[b] is (K, N, 3) of (re, im, EXP) or None."""
    words = []
    for bin_index in walk_order(k):
        for beam in range(m):
            table = weights[beam] if beam < len(weights) else None
            for element in range(n):
                words.append(0 if table is None else weight_word(table[bin_index][element]))
    return words


def weight_image(weights, n, k, m, base):
    """{beat address: beat} of a weight dump at the WDUMP_BASE byte address, K N M / 4 beats."""
    words = weight_words(weights, n, k, m)
    start = start_beat(base)
    return {start + beat: pack(words[4 * beat:4 * beat + 4]) for beat in range(len(words) // 4)}


def weight_job(base, n, k, m):
    return start_beat(base), k * n * m // 4


# STATE DUMP
def state_entries(n, k):
    """(bin, row j, column i) of every beat in dump order: (k, 1, 0) first, then i >= j row by row."""
    entries = []
    for bin_index in range(k):
        entries.append((bin_index, 1, 0))
        for row in range(n):
            entries.extend((bin_index, row, column) for column in range(row, n))
    return entries


def state_beat_index(n, bin_index, row, column):
    """Beat of entry (k, j, i), i >= j, within the dump."""
    return bin_index * (1 + n * (n + 1) // 2) + 1 + row * n - row * (row - 1) // 2 + (column - row)


def state_image(state, base, n=None, k=None):
    """{beat address: beat} of a state dump of a sgr.TrainState at the SDUMP_BASE byte address.

    n and k default to the state's own mode. The words are those of the state table.
    """
    n = state.n if n is None else n
    k = state.k if k is None else k
    start = start_beat(base)
    return {start + beat: pack(state.words(*entry)) for beat, entry in enumerate(state_entries(n, k))}


def state_job(base, n, k):
    return start_beat(base), k * (1 + n * (n + 1) // 2)


# READBACK
def unpack(beats, start, count):
    """Words (count x 4) of beats start .. start + count - 1 from a {beat: value} memory, missing as None."""
    out = []
    for beat in range(start, start + count):
        value = beats.get(beat)
        out.append(None if value is None else [(value >> (32 * index)) & WORD_MASK for index in range(4)])
    return out


def weights_of_words(words, n, k, m):
    """Inverse of weight_words: int64 (M, K, N, 3)."""
    out = np.zeros((m, k, n, 3), dtype=np.int64)
    position = 0
    for bin_index in walk_order(k):
        for beam in range(m):
            for element in range(n):
                out[beam, bin_index, element] = weight_of_word(words[position])
                position += 1
    return out

#!/usr/bin/env python3
import argparse
import os

import numpy as np

TAPS = 8
BEAMS = 8
DP_W = 20
OUT_W = 16
PSUM_W = 19  # partial sums, range +-2
PROD_SHIFT = 15 + (DP_W - 2) - (PSUM_W - 2)
OUT_SHIFT = (PSUM_W - 2) - 15


def rnd(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    return np.clip(value, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def round_away(value):
    return np.where(value >= 0, np.floor(value + 0.5), -np.floor(-value + 0.5)).astype(np.int64)


ANGLE = 2 * np.pi * np.arange(64) / 128
TW_RE = round_away(16384 * np.cos(ANGLE))
TW_IM = round_away(-16384 * np.sin(ANGLE))


def bit_reverse(k_log2):
    index = np.arange(1 << k_log2)
    out = np.zeros_like(index)
    for bit in range(k_log2):
        out |= ((index >> bit) & 1) << (k_log2 - 1 - bit)
    return out


def fft(re, im, inverse):
    """Radix-2 DIF transform of every row, spec arithmetic, natural-order result."""
    re = re.astype(np.int64).copy()
    im = im.astype(np.int64).copy()
    rows, size = re.shape
    k_log2 = size.bit_length() - 1
    for stage in range(k_log2):
        span = size >> (stage + 1)
        e = np.arange(span) * (1 << stage) * 128 // size
        wr = TW_RE[e]
        wi = TW_IM[e]
        re3 = re.reshape(rows, -1, 2, span)
        im3 = im.reshape(rows, -1, 2, span)
        xr, xi = re3[:, :, 0, :].copy(), im3[:, :, 0, :].copy()
        yr, yi = re3[:, :, 1, :].copy(), im3[:, :, 1, :].copy()
        dr, di = xr - yr, xi - yi
        if inverse:
            re3[:, :, 0, :] = sat(xr + yr, DP_W)
            im3[:, :, 0, :] = sat(xi + yi, DP_W)
            re3[:, :, 1, :] = sat(rnd(dr * wr + di * wi, 14), DP_W)
            im3[:, :, 1, :] = sat(rnd(di * wr - dr * wi, 14), DP_W)
        else:
            re3[:, :, 0, :] = sat(rnd(xr + yr, 1), DP_W)
            im3[:, :, 0, :] = sat(rnd(xi + yi, 1), DP_W)
            re3[:, :, 1, :] = sat(rnd(dr * wr - di * wi, 15), DP_W)
            im3[:, :, 1, :] = sat(rnd(dr * wi + di * wr, 15), DP_W)
        re = re3.reshape(rows, size)
        im = im3.reshape(rows, size)
    order = bit_reverse(k_log2)
    return re[:, order], im[:, order]


def design_prototypes(size):
    """Kaiser-windowed sinc h and a least-squares g meeting the reconstruction rule."""
    length = TAPS * size
    hop = size // 2
    n = np.arange(length) - (length - 1) / 2
    h = np.sinc(n / size) * np.kaiser(length, 8.0)
    h = 0.9 * h / np.max(np.abs(h))
    g = np.zeros(length)
    for i in range(hop):
        branch = h[i + np.arange(2 * TAPS) * hop]
        rows = np.zeros((2 * TAPS - 1, 2 * TAPS))
        for row, lag in enumerate(range(-(TAPS - 1), TAPS)):
            for k in range(2 * TAPS):
                if 0 <= k + 2 * lag < 2 * TAPS:
                    rows[row, k] = branch[k + 2 * lag]
        target = np.zeros(2 * TAPS - 1)
        target[TAPS - 1] = 1.0
        start = branch / np.dot(branch, branch)
        gram = rows @ rows.T + 1e-6 * np.eye(2 * TAPS - 1)
        g[i + np.arange(2 * TAPS) * hop] = start + rows.T @ np.linalg.solve(gram, target - rows @ start)
    return round_away(h * 32768), round_away(g * 32768)


def analysis(x, h, size, frames):
    """Bins of every frame of a run; x is complex with integer parts."""
    hop = size // 2
    length = TAPS * size
    pad = np.concatenate([np.zeros(length, dtype=np.complex128), x,
                          np.zeros(length, dtype=np.complex128)])
    vr = np.zeros((frames, size), dtype=np.int64)
    vi = np.zeros((frames, size), dtype=np.int64)
    for m in range(frames):
        n0 = m * hop + hop - length
        seg = pad[n0 + length:n0 + 2 * length]
        sr = np.real(seg).astype(np.int64)
        si = np.imag(seg).astype(np.int64)
        vr[m] = sat(rnd((h * sr).reshape(TAPS, size).sum(axis=0), 12), DP_W)
        vi[m] = sat(rnd((h * si).reshape(TAPS, size).sum(axis=0), 12), DP_W)
        if m % 2 == 0:
            vr[m] = np.roll(vr[m], -hop)
            vi[m] = np.roll(vi[m], -hop)
    return fft(vr, vi, inverse=False)


def synthesis(zr_in, zi_in, g, size, frames):
    """All frames*D output samples of a run whose later frames never arrive."""
    hop = size // 2
    zr, zi = fft(zr_in, zi_in, inverse=True)
    zr[0::2] = np.roll(zr[0::2], -hop, axis=1)
    zi[0::2] = np.roll(zi[0::2], -hop, axis=1)
    yr = np.zeros(frames * hop, dtype=np.int64)
    yi = np.zeros(frames * hop, dtype=np.int64)
    i = np.arange(hop)
    for j in range(frames):
        acc_r = np.zeros(hop, dtype=np.int64)
        acc_i = np.zeros(hop, dtype=np.int64)
        for t in range(2 * TAPS):
            m = j + t
            if m >= frames:
                break
            u = (2 * TAPS - 1 - t) * hop + i
            acc_r = sat(acc_r + rnd(g[u] * zr[m, u % size], PROD_SHIFT), PSUM_W)
            acc_i = sat(acc_i + rnd(g[u] * zi[m, u % size], PROD_SHIFT), PSUM_W)
        yr[j * hop:(j + 1) * hop] = sat(rnd(acc_r, OUT_SHIFT), OUT_W)
        yi[j * hop:(j + 1) * hop] = sat(rnd(acc_i, OUT_SHIFT), OUT_W)
    return yr, yi


def test_signal(rng, count, beam):
    n = np.arange(count)
    x = np.zeros(count, dtype=np.complex128)
    for _ in range(3):
        freq = rng.uniform(-0.5, 0.5)
        x += rng.uniform(0.05, 0.18) * np.exp(2j * np.pi * (freq * n + rng.uniform()))
    x += (rng.normal(0, 0.04, count) + 1j * rng.normal(0, 0.04, count))
    x *= 1.0 - 0.05 * beam
    x = np.clip(np.real(x), -0.6, 0.6) + 1j * np.clip(np.imag(x), -0.6, 0.6)
    return np.round(x.real * 32768) + 1j * np.round(x.imag * 32768)


class Writer:
    def __init__(self, out, rng):
        self.rng = rng
        self.stim = open(os.path.join(out, "stim.txt"), "w")
        self.expect = open(os.path.join(out, "expect.txt"), "w")
        self.expected = 0
        self.tables = {}
        self.out = out
        self.recon = []

    def table(self, k_log2, g):
        path = os.path.join(self.out, f"g_{k_log2}.txt")
        with open(path, "w") as handle:
            handle.write("\n".join(str(int(v) & 0xFFFF) for v in g) + "\n")

    def event(self, text):
        self.stim.write(text + "\n")

    def gap(self, mode):
        if mode == "full":
            return 0
        draw = self.rng.uniform()
        if draw < 0.7:
            return 0
        if draw < 0.95:
            return int(self.rng.integers(1, 4))
        return int(self.rng.integers(10, 40))

    def run(self, gen, k_log2, beams, frames, flushed, gap_mode, protos):
        size = 1 << k_log2
        hop = size // 2
        h, g = protos[k_log2]
        count = frames * hop
        zr = np.zeros((BEAMS, frames, size), dtype=np.int64)
        zi = np.zeros((BEAMS, frames, size), dtype=np.int64)
        xs = np.zeros((BEAMS, count), dtype=np.complex128)
        for beam in range(beams):
            xs[beam] = test_signal(self.rng, count, beam)
            zr[beam], zi[beam] = analysis(xs[beam], h, size, frames)
        # Beams at or past M carry noise on the input and must still put out zero.
        unused = (BEAMS - beams, frames, size)
        zr_in, zi_in = zr.copy(), zi.copy()
        zr_in[beams:] = self.rng.integers(-(1 << 19), 1 << 19, unused)
        zi_in[beams:] = self.rng.integers(-(1 << 19), 1 << 19, unused)
        for m in range(frames):
            for p in range(hop):
                values = []
                for beam in range(BEAMS):
                    values += [zr_in[beam, m, p], zi_in[beam, m, p],
                               zr_in[beam, m, p + hop], zi_in[beam, m, p + hop]]
                self.event(f"B {self.gap(gap_mode)} {gen} {int(m % 2 == 0)} {int(p == hop - 1)} "
                           + " ".join(str(int(v)) for v in values))
        ys = np.zeros((BEAMS, 2, count), dtype=np.int64)
        for beam in range(beams):
            ys[beam, 0], ys[beam, 1] = synthesis(zr[beam], zi[beam], g, size, frames)
        emitted = count if flushed else max(0, frames - 2 * TAPS + 1) * hop
        good = max(0, frames - 2 * TAPS + 1) * hop
        for n in range(emitted):
            fields = [int(n % hop == 0), gen, int(n < good)]
            for beam in range(BEAMS):
                fields += [ys[beam, 0, n], ys[beam, 1, n]]
            for beam in range(BEAMS):
                fields += [int(xs[beam, n].real), int(xs[beam, n].imag)]
            self.expect.write(" ".join(str(int(v)) for v in fields) + "\n")
        self.expected += emitted
        error = 0
        if good and beams:
            diff = np.abs(ys[:beams, 0, :good] - xs[:beams, :good].real)
            diff = np.maximum(diff, np.abs(ys[:beams, 1, :good] - xs[:beams, :good].imag))
            error = int(diff.max())
        self.recon.append((size, beams, frames, error))

    def close(self):
        self.event("E")
        self.stim.close()
        self.expect.close()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--test", choices=["modes", "full_rate"], required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    protos = {k: design_prototypes(1 << k) for k in range(4, 8)}
    writer = Writer(args.out, rng)
    for k_log2, (_, g) in protos.items():
        writer.table(k_log2, g)

    if args.test == "modes":
        # None marks a clear, which ends the run before it without a flush.
        runs = [(0, 4, 8, 40), (1, 5, 3, 36), (0, 6, 5, 32), (1, 7, 8, 30), (0, 4, 1, 40),
                (1, 7, 6, 24), (0, 5, 8, 34), None, (0, 5, 8, 30), None, (0, 6, 4, 26),
                (1, 4, 8, 40), None, (1, 7, 8, 22), (0, 4, 2, 36)]
        gap_mode = "random"
    else:
        # Both banks are loaded once, so each run names its bank.
        runs = [(0, 7, 8, 40, 0), (1, 4, 8, 160, 1), (0, 4, 5, 200, 1), (1, 7, 8, 40, 0),
                (0, 4, 8, 160, 1), (1, 7, 8, 30, 0)]
        gap_mode = "full"

    def load(bank, k_log2):
        writer.event(f"T {bank} {k_log2}")
        writer.event("L")
        for _ in range(4):
            writer.event(f"V {bank} {int(rng.integers(0, 8 << k_log2))}")

    load(0, runs[0][1])
    if args.test == "full_rate":
        load(1, runs[1][1])
    bank = 0
    for index, entry in enumerate(runs):
        if entry is None:
            continue
        gen, k_log2, beams, frames = entry[:4]
        if len(entry) > 4:
            bank = entry[4]
        nxt = runs[index + 1] if index + 1 < len(runs) else None
        writer.event(f"M {gen} {k_log2} {beams} {bank}")
        writer.run(gen, k_log2, beams, frames, nxt is not None, gap_mode, protos)
        if nxt is None:
            # A clear ends the run and its tail is never flushed.
            writer.event(f"W {writer.expected}")
            writer.event("C")
            if index + 2 < len(runs):
                bank ^= 1
                load(bank, runs[index + 2][1])
            continue
        writer.event("R")
        bank ^= 1
        if args.test != "full_rate":
            load(bank, nxt[1])
    writer.close()
    with open(os.path.join(args.out, "recon.txt"), "w") as handle:
        for size, beams, frames, error in writer.recon:
            handle.write(f"K={size} M={beams} frames={frames} max_error_lsb={error}\n")


if __name__ == "__main__":
    main()

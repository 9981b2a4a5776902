#!/usr/bin/env python3
"""Stimulus, expected admissions and expected state-table words for the training array testbench."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import sgr  # noqa: E402

DP_W = 20
FULL = (1 << (DP_W - 1)) - 1
STATE_ENTRIES = 8704
CLEAR_WAIT = 600  # clocks after a clear or reset before new rows, longer than any retire latency


def legal_klogs(n):
    return [klog for klog in range(4, 8) if (1 << klog) * n * (n + 1) // 2 <= STATE_ENTRIES]


class Script:
    def __init__(self, out, seed):
        self.rng = np.random.default_rng(seed)
        self.stim = open(os.path.join(out, "stim.txt"), "w")
        self.exp = open(os.path.join(out, "exp.txt"), "w")
        self.adm = open(os.path.join(out, "adm.txt"), "w")
        self.gen = 0
        self.state = None
        self.lam = 0xFF00
        self.stim.write(f"L {self.lam:x}\n")

    def close(self):
        self.stim.close()
        self.exp.close()
        self.adm.close()

    # COMMANDS
    def mode(self, n, klog):
        self.gen ^= 1
        self.n, self.k = n, 1 << klog
        self.state = sgr.TrainState(n, self.k)
        self.stim.write(f"M {self.gen} {n} {klog}\n")

    def set_lambda(self, value):
        self.drain()
        self.lam = value
        self.stim.write(f"L {value:x}\n")

    def frame(self, rows):
        """rows: bin -> list of N (re, im)."""
        self.stim.write(f"F {self.gen} {len(rows)}\n")
        for k in sorted(rows):
            x = rows[k]
            shift, exp = self.state.train_row(k, x, self.lam)
            self.adm.write(f"A {k} {shift} {exp} {sgr.row_energy(x):x}\n")
            parts = " ".join(f"{re & 0xFFFFF:x} {im & 0xFFFFF:x}" for re, im in x)
            self.stim.write(f"B {k} {parts}\n")

    def drain(self):
        self.stim.write("I\n")

    def frame_without_rows(self):
        """A frame of the mode reaches the decimator and none of it is selected."""
        self.stim.write(f"G {self.gen}\n")

    def wait(self, clocks):
        self.stim.write(f"W {clocks}\n")

    def rate(self, start, check=True):
        self.stim.write("T 1\n" if start else f"T 0 {self.n} {int(check)}\n")

    def busy_probe(self):
        self.stim.write("P\n")

    def write_probe(self):
        self.stim.write("V\n")

    def clear(self, wait=CLEAR_WAIT):
        self.stim.write(f"C\nW {wait}\n")
        self.adm.write("Z\n")
        self.state.sweep()

    def clear_at_take(self, wait=CLEAR_WAIT):
        """A soft reset in the clock the array takes a training row."""
        self.stim.write(f"K\nW {wait}\n")
        self.adm.write("Z\n")
        self.state.sweep()

    def reset(self):
        self.stim.write(f"X\nW {CLEAR_WAIT}\n")
        self.adm.write("Z\n")
        self.state.sweep()

    def check(self):
        """Every word of the state, then entries outside the mode, which read as zero."""
        self.drain()
        entries = []
        n, k = self.n, self.k
        for b in range(k):
            for j in range(n):
                for i in range(n):
                    if i >= j or (j, i) == (1, 0):
                        entries.append((b, j, i, self.state.words(b, j, i)))
        for b in sorted({0, k - 1, int(self.rng.integers(0, k))}):
            entries.append((b, 2, 0, [0] * 4))
            if n < sgr.ELEM_MAX:
                entries.append((b, n, n, [0] * 4))
                entries.append((b, 0, n, [0] * 4))
        if k < sgr.K_MAX:
            entries.append((k, 0, 0, [0] * 4))
            entries.append((sgr.K_MAX - 1, 1, 0, [0] * 4))
        self.stim.write(f"S {4 * len(entries)}\n")
        for b, j, i, words in entries:
            for word, value in enumerate(words):
                addr = (b << 10) | (j << 6) | (i << 2) | word
                self.exp.write(f"{addr:x} {value:x}\n")

    # ROWS
    def row(self, rms, zero_share=0.0):
        values = np.round(rms * self.rng.standard_normal((self.n, 2))).astype(np.int64)
        values = np.clip(values, -FULL - 1, FULL)
        if zero_share:
            values[self.rng.random(self.n) < zero_share] = 0
        return [(int(re), int(im)) for re, im in values]

    def noise_frames(self, count, bins=None, zero_share=0.0, silent=(), low=6, high=17):
        for _ in range(count):
            rms = 2.0 ** self.rng.uniform(low, high)
            chosen = range(self.k) if bins is None else bins
            rows = {}
            for k in chosen:
                rows[k] = [(0, 0)] * self.n if k in silent else self.row(rms, zero_share)
            self.frame(rows)

    def random_bins(self):
        count = int(self.rng.integers(1, self.k + 1))
        return sorted(int(b) for b in self.rng.choice(self.k, count, replace=False))


# CASES
def case_sweep(script, sizes):
    """Each mode trains, is checked, and the next mode follows with a sweep."""
    for n in sizes:
        klog = int(script.rng.choice(legal_klogs(n)))
        script.mode(n, klog)
        script.noise_frames(2)
        script.drain()
        script.rate(True)
        script.noise_frames(2)
        script.drain()
        script.rate(False, check=False)
        script.noise_frames(3, bins=script.random_bins(), zero_share=0.2)
        script.noise_frames(2, low=14, high=18.5)
        script.check()


def case_rate(script):
    for klog in (4, 6):
        script.mode(16, klog)
        script.noise_frames(1)
        script.drain()
        script.rate(True)
        script.noise_frames(8 if klog == 4 else 4)
        script.busy_probe()
        script.drain()
        script.rate(False)
        script.check()
    script.write_probe()


def case_corner(script):
    rng = script.rng

    # lambda extremes with zero elements and silent bins
    script.mode(6, 5)
    silent = [3, 17, 30]
    for value in (0x8000, 0xFFFF):
        script.set_lambda(value)
        script.noise_frames(4, zero_share=0.3, silent=silent)
        script.check()
    script.set_lambda(0xFF00)

    # full-scale jammer switched on mid-run
    script.mode(8, 4)
    script.noise_frames(6, low=7, high=9)
    steering = np.exp(-1j * np.pi * np.sin(np.radians(35.0)) * np.arange(8))
    for _ in range(6):
        rows = {}
        for k in range(script.k):
            jam = 0.7 * FULL * np.exp(2j * np.pi * rng.random()) * steering
            rows[k] = [(int(np.clip(re + round(v.real), -FULL - 1, FULL)),
                        int(np.clip(im + round(v.imag), -FULL - 1, FULL)))
                       for (re, im), v in zip(script.row(200.0), jam)]
        script.frame(rows)
    script.check()

    # soft reset with rows in flight, then training again, at once the second time
    script.noise_frames(3)
    script.clear()
    script.noise_frames(3, bins=script.random_bins())
    script.check()
    script.noise_frames(3)
    script.clear(wait=2)
    script.noise_frames(3)
    script.check()

    # generation change while rows are in flight
    script.noise_frames(2)
    script.mode(11, 7)
    script.noise_frames(3)
    script.check()

    # the same bins back to back, so every row follows its previous retire at once
    script.mode(16, 4)
    script.noise_frames(24, bins=[5])
    script.noise_frames(12, bins=[2, 3])
    script.check()

    # reset in mid-training
    script.mode(3, 7)
    script.noise_frames(3)
    script.reset()
    script.noise_frames(2)
    script.check()


def stream_heads(state, k, x):
    """Head of each visit of a row, from the u words the row meets."""
    stream = list(x)
    heads = []
    for j in range(state.n):
        heads.append(stream[j])
        for i in range(j + 1, state.n):
            product = sgr.cmul(stream[j], state.u[k][j][i])
            stream[i] = (sgr.sat(stream[i][0] - sgr.rnd(product[0], sgr.SGR_U_FRAC), sgr.SGR_X_W),
                         sgr.sat(stream[i][1] - sgr.rnd(product[1], sgr.SGR_U_FRAC), sgr.SGR_X_W))
    return heads


def case_bottom(script):
    """A row far off the trained covariance drives a stream part to the negative limit."""
    rng = script.rng
    script.mode(4, 4)

    # x1 follows 12.5 x0 and x2 follows 12.5 of the x1 innovation, so u01 and u12 near 12.5
    def chained():
        parts = [(2.0 ** level) * complex(*rng.standard_normal(2)) for level in (14, 14, 12, 12)]
        values = [parts[0], 12.5 * parts[0] + parts[1], 12.5 * parts[1] + parts[2], parts[3]]
        return [(int(np.clip(round(v.real), -FULL - 1, FULL)),
                 int(np.clip(round(v.imag), -FULL - 1, FULL))) for v in values]

    for _ in range(12):
        script.frame({k: chained() for k in range(script.k)})

    # The visit 2 head saturates at -2^26 in its real part only, which is the
    # one value whose magnitude needs the full part width.
    bottom = -(1 << (sgr.SGR_X_W - 1))
    rows = {}
    for k in range(0, script.k, 3):
        rows[k] = [(-FULL - 1, 0), (FULL, 0), (0, 0), (FULL, FULL)]
        head = stream_heads(script.state, k, rows[k])[2]
        if head[0] != bottom or head[1] == bottom:
            raise RuntimeError(f"bin {k}: visit 2 head {head} is not at the real limit")
    script.frame(rows)
    script.noise_frames(2, low=10, high=14)
    script.check()


def case_clamp(script):
    """Rows that meet a zero pivot with a small head, so the u step lies far outside +-2^SGR_U_W."""
    rng = script.rng
    u_limits = {-(1 << (sgr.SGR_U_W - 1)), (1 << (sgr.SGR_U_W - 1)) - 1}

    def large():
        return tuple(int(rng.choice([-1, 1]) * (FULL - rng.integers(0, 1 << 12))) for _ in range(2))

    # |re| of 6 or more keeps the new pivot nonzero at the exponent of a full-scale row
    def small():
        return (int(rng.choice([-1, 1]) * rng.integers(6, 11)), int(rng.integers(-10, 11)))

    # fresh bins, pivot at element 0, 1 or 2 behind zero heads
    script.mode(5, 4)
    rows = {}
    for k in range(script.k):
        pivot = k % 3
        rows[k] = [(0, 0)] * pivot + [small()] + [large() for _ in range(4 - pivot)]
    script.frame(rows)
    for part in range(2):
        seen = {script.state.u[k][k % 3][i][part] for k in rows for i in range(k % 3 + 1, 5)}
        if not u_limits <= seen:
            raise RuntimeError(f"part {part} of u reaches {sorted(seen & u_limits)} of the limits only")
    script.noise_frames(2)
    script.check()

    # trained bins with element 4 muted, then a row that wakes it with a small head
    script.mode(6, 4)
    for _ in range(4):
        rows = {}
        for k in range(script.k):
            rows[k] = script.row(2.0 ** rng.uniform(8, 14))
            rows[k][4] = (0, 0)
        script.frame(rows)
    rows = {}
    for k in range(script.k):
        rows[k] = script.row(2.0 ** 10)
        rows[k][4] = small()
        rows[k][5] = large()
    script.frame(rows)
    script.noise_frames(3)
    script.check()


def case_idle(script):
    """Mode changes in which the new mode offers no row still sweep and flip."""
    script.mode(4, 4)
    script.noise_frames(3)
    script.check()

    script.mode(2, 5)
    script.frame_without_rows()
    script.check()
    script.noise_frames(2)
    script.check()

    # seen while rows of the old mode still wait in both buffers
    script.mode(9, 4)
    script.noise_frames(3)
    script.mode(6, 6)
    script.frame_without_rows()
    script.check()

    # back to a mode that trains, after one more change without rows
    script.mode(3, 7)
    script.frame_without_rows()
    script.mode(5, 4)
    script.noise_frames(2)
    script.check()


def case_clear_take(script):
    """Soft resets that meet a take, then training from a swept state."""
    for n in (2, 3, 4):
        script.mode(n, 4)
        script.noise_frames(3)
        script.clear_at_take()
        script.noise_frames(2)
        script.check()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", required=True,
                        choices=["low", "mid", "high", "rate", "corner", "idle", "bottom", "clear_take",
                                 "clamp"])
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    script = Script(args.out, args.seed)
    if args.case == "low":
        case_sweep(script, [2, 3, 4, 5, 6])
    elif args.case == "mid":
        case_sweep(script, [7, 8, 9, 10, 11])
    elif args.case == "high":
        case_sweep(script, [12, 13, 14, 15, 16])
    elif args.case == "rate":
        case_rate(script)
    elif args.case == "idle":
        case_idle(script)
    elif args.case == "bottom":
        case_bottom(script)
    elif args.case == "clear_take":
        case_clear_take(script)
    elif args.case == "clamp":
        case_clamp(script)
    else:
        case_corner(script)
    script.close()


if __name__ == "__main__":
    main()

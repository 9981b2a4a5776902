#!/usr/bin/env python3
import argparse
import os

import numpy as np

LANES = 4
TAPS = 8
SHIFT = 12
DP_W = 20
PROTO_MAX = 1024


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    return np.clip(value, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def slots_of(n_elem):
    return (n_elem + 3) // 4


def analysis(x, h, k_bins, frames):
    """Blocks v'_m of one element, frames 0 .. frames-1, as int64 (frames, K)."""
    half = k_bins // 2
    span = TAPS * k_bins
    padded = np.concatenate([np.zeros(span, dtype=np.int64), x.astype(np.int64)])
    out = np.zeros((frames, k_bins), dtype=np.int64)
    coef = h[:span].astype(np.int64)
    for m in range(frames):
        window = padded[m * half + half: m * half + half + span]
        acc = (coef * window).reshape(TAPS, k_bins).sum(axis=0)
        v = sat(rnd(acc, SHIFT), DP_W)
        if m % 2 == 0:
            v = np.roll(v, -half)
        out[m] = v
    return out


def pack_mode(mode):
    n_elem, k_log2, period, tbl = mode
    return (period << 13) | (1 << 9) | (k_log2 << 6) | (n_elem << 1) | tbl


def pack_col(sof, gen, commit, rot, slot, last, lane_en):
    return (sof << 10) | (gen << 9) | (commit << 8) | (rot << 7) | (slot << 5) | (last << 4) | lane_en


def pack_blk(sof, gen, commit, rot, slot, lane_en):
    return (sof << 9) | (gen << 8) | (commit << 7) | (rot << 6) | (slot << 4) | lane_en


def lanes_of(n_elem, slot):
    return sum(1 << lane for lane in range(LANES) if 4 * slot + lane < n_elem)


def dp_bits(value):
    return int(value) & ((1 << DP_W) - 1)


def prototypes(rng):
    """Bank 0 smooth, bank 1 random over the full 16-bit range."""
    taps = np.arange(PROTO_MAX)
    window = 0.5 - 0.5 * np.cos(2 * np.pi * (taps + 0.5) / PROTO_MAX)
    smooth = np.round(window * np.sinc((taps - PROTO_MAX / 2 + 0.5) / 64) * 32767 * 0.9)
    wild = rng.integers(-32768, 32768, PROTO_MAX)
    return [smooth.astype(np.int64), wild.astype(np.int64)]


class Writer:
    def __init__(self, rng, tables):
        self.rng = rng
        self.tables = tables
        self.clock = []      # per clock: [valid, col, data, clear, mode_we, mode_gen, mode]
        self.expect = []     # per beat: (seg, ready, first, blk, data)
        self.seg = 0
        self.last_col0 = -(1 << 20)
        self.last_period = 1
        self.modes = [None, None]
        self.pending_mode = []

    def idle(self, count):
        for _ in range(count):
            self.clock.append([0, 0, 0, 0, 0, 0, 0])

    def at(self, cycle):
        while len(self.clock) <= cycle:
            self.clock.append([0, 0, 0, 0, 0, 0, 0])
        return self.clock[cycle]

    def set_mode(self, gen, mode):
        line = self.at(len(self.clock))
        line[4:7] = [1, gen, pack_mode(mode)]
        self.modes[gen] = mode

    def clear(self, reset=False):
        line = self.at(len(self.clock))
        line[3] = 2 if reset else 1
        self.seg += 1
        self.idle(2)

    def segment(self, gen, frames, gaps=0.0, big=0.0, cut=None, scale=32767):
        """Drive `frames` frames of the mode in ctrl_mode[gen]; cut stops after that many clocks."""
        n_elem, k_log2, period, tbl = self.modes[gen]
        k_bins = 1 << k_log2
        half = k_bins // 2
        slots = slots_of(n_elem)
        samples = frames * half
        x_re = self.rng.integers(-scale - 1, scale + 1, (n_elem, samples))
        x_im = self.rng.integers(-scale - 1, scale + 1, (n_elem, samples))
        commits = self.rng.integers(0, 2, frames)
        start = len(self.clock)
        time = max(start, self.last_col0 + self.last_period)
        if self.clock and self.clock[-1][0]:
            time = max(time, len(self.clock))
        ready = {}
        stop = None
        for snap in range(samples):
            frame, index = divmod(snap, half)
            for slot in range(slots):
                if slot > 0:
                    time += 1
                    if gaps and self.rng.random() < gaps:
                        time += int(self.rng.integers(1, 4))
                if cut is not None and time >= start + cut:
                    stop = time
                    break
                if slot == 0:
                    self.last_col0 = time
                lane_en = lanes_of(n_elem, slot)
                data = 0
                for lane in range(LANES):
                    element = 4 * slot + lane
                    if element < n_elem:
                        word = ((int(x_im[element, snap]) & 0xFFFF) << 16) | (int(x_re[element, snap]) & 0xFFFF)
                        data |= word << (32 * lane)
                sof = int(index == 0 and slot == 0)
                col = pack_col(sof, gen, int(commits[frame]), int(frame % 2 == 0), slot,
                               int(slot == slots - 1), lane_en)
                line = self.at(time)
                assert not line[0], "two columns on one clock"
                line[0:3] = [1, col, data]
                if index == half - 1:
                    ready[(frame, slot)] = time
            if stop is not None:
                break
            time = max(self.last_col0 + period, time + 1)
            if gaps and self.rng.random() < gaps:
                time += int(self.rng.integers(1, 6))
            if big and self.rng.random() < big:
                time += int(self.rng.integers(50, 400))
        self.last_period = period
        if stop is not None:
            while len(self.clock) < stop:
                self.clock.append([0, 0, 0, 0, 0, 0, 0])
        h = self.tables[tbl]
        done = 1 + max((m for m, _ in ready), default=-1)
        blocks = {}
        for element in range(n_elem):
            re = analysis(x_re[element], h, k_bins, done)
            im = analysis(x_im[element], h, k_bins, done)
            blocks[element] = (re, im)
        for m in range(done):
            for slot in range(slots):
                if (m, slot) not in ready:
                    continue
                lane_en = lanes_of(n_elem, slot)
                blk = pack_blk(int(slot == 0), gen, int(commits[m]), int(m % 2 == 0), slot, lane_en)
                for p in range(half):
                    data = 0
                    for lane in range(LANES):
                        element = 4 * slot + lane
                        if element >= n_elem:
                            continue
                        re, im = blocks[element]
                        low = (dp_bits(im[m, p]) << DP_W) | dp_bits(re[m, p])
                        high = (dp_bits(im[m, p + half]) << DP_W) | dp_bits(re[m, p + half])
                        data |= ((high << (2 * DP_W)) | low) << (4 * DP_W * lane)
                    self.expect.append((self.seg, ready[(m, slot)], int(p == 0), blk, data))

    def write(self, out):
        with open(os.path.join(out, "stim.txt"), "w") as handle:
            for line in self.clock:
                handle.write("%x %x %x %x %x %x %x\n" % tuple(line))
        with open(os.path.join(out, "expect.txt"), "w") as handle:
            for seg, ready, first, blk, data in self.expect:
                handle.write("%x %x %x %x %x\n" % (seg, ready, first, blk, data))
        with open(os.path.join(out, "table.txt"), "w") as handle:
            for bank in range(2):
                for value in self.tables[bank]:
                    handle.write("%04x\n" % (int(value) & 0xFFFF))


def full_rate(n_elem, k_log2, tbl):
    return (n_elem, k_log2, slots_of(n_elem), tbl)


def case_sizes(w):
    gen = 0
    for k_log2 in range(4, 8):
        for n_elem in (2, 5, 16):
            gen ^= 1
            w.set_mode(gen, full_rate(n_elem, k_log2, (k_log2 + n_elem) % 2))
            w.segment(gen, 20)
    w.idle(600)


def case_change(w):
    plan = [(16, 7), (4, 7), (16, 7), (4, 4), (16, 7), (4, 5), (16, 7), (8, 7), (4, 7),
            (16, 7), (16, 4), (2, 4), (16, 6), (5, 7), (4, 7)]
    gen = 0
    for index, (n_elem, k_log2) in enumerate(plan):
        gen ^= 1
        w.set_mode(gen, full_rate(n_elem, k_log2, index % 2))
        frames = 17 if k_log2 == 7 else 36
        w.segment(gen, frames)
    w.idle(600)


def case_clear(w):
    rng = w.rng
    gen = 0
    w.set_mode(gen, full_rate(16, 7, 1))
    w.segment(gen, 20, cut=int(rng.integers(2000, 4000)))
    w.clear()
    w.segment(gen, 18, cut=int(rng.integers(500, 1500)))
    w.clear()
    gen ^= 1
    w.set_mode(gen, full_rate(4, 4, 1))
    w.segment(gen, 40, cut=int(rng.integers(100, 300)))
    w.clear()
    w.set_mode(gen, full_rate(5, 5, 0))
    w.segment(gen, 20)
    gen ^= 1
    w.set_mode(gen, full_rate(16, 7, 1))
    w.segment(gen, 17)
    gen ^= 1
    w.set_mode(gen, full_rate(4, 4, 0))
    w.segment(gen, 40, cut=int(rng.integers(50, 250)))
    w.clear()
    gen ^= 1
    w.set_mode(gen, full_rate(16, 7, 1))
    w.segment(gen, 18)
    w.idle(600)


def case_reset(w):
    # Each reset or clear follows the first column of a frame, so a stale
    # column that survived it would start a frame of its own.
    gen = 0
    w.set_mode(gen, full_rate(4, 4, 0))
    w.segment(gen, 12, cut=8 * 5 + 1)
    w.clear(reset=True)
    w.segment(gen, 24)
    gen ^= 1
    w.set_mode(gen, full_rate(16, 7, 1))
    w.segment(gen, 6, cut=256 * 3 + 1)
    w.clear(reset=True)
    w.segment(gen, 18, cut=256 * 17 + 1)
    w.clear()
    gen ^= 1
    w.set_mode(gen, full_rate(4, 4, 0))
    w.segment(gen, 12, cut=8 * 7 + 1)
    w.clear()
    w.segment(gen, 24)
    w.idle(600)


def case_gaps(w):
    rng = w.rng
    gen = 0
    for _ in range(10):
        gen ^= 1
        n_elem = int(rng.integers(2, 17))
        k_log2 = int(rng.integers(4, 8))
        period = slots_of(n_elem) + int(rng.integers(0, 3))
        w.set_mode(gen, (n_elem, k_log2, period, 0))
        frames = 18 if k_log2 >= 6 else 30
        w.segment(gen, frames, gaps=0.2, big=0.01)
    w.idle(600)


def case_rates(w):
    rng = w.rng
    gen = 0
    for n_elem in (3, 4, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15):
        gen ^= 1
        k_log2 = int(rng.integers(4, 8))
        w.set_mode(gen, full_rate(n_elem, k_log2, int(rng.integers(0, 2))))
        w.segment(gen, 18 if k_log2 >= 6 else 24)
    w.idle(600)


CASES = {"sizes": case_sizes, "change": case_change, "clear": case_clear, "reset": case_reset,
         "gaps": case_gaps,
         "rates": case_rates}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", choices=sorted(CASES), required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    writer = Writer(rng, prototypes(rng))
    CASES[args.case](writer)
    os.makedirs(args.out, exist_ok=True)
    writer.write(args.out)
    print("%s: %d clocks, %d beats" % (args.case, len(writer.clock), len(writer.expect)))


if __name__ == "__main__":
    main()

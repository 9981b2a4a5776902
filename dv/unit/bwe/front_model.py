"""Cycle model of the beam-weighting engine's input queue, sample ring and issue."""

import argparse
import sys
from functools import lru_cache
from multiprocessing import Pool

MACS = 32
RING = 64
PACE_AHEAD = 1
LATE = 192  # corner-turn delay of a new mode's first frame


def legal_modes():
    """Every legal (N, K_LOG2, M) at its smallest P."""
    modes = []
    for n in range(2, 17):
        for k_log2 in range(4, 8):
            for m in range(1, 9):
                if (n * m) << k_log2 <= 4096:
                    slots = (n + 3) // 4
                    modes.append((n, k_log2, m, max(slots, -(-2 * n * m // 32))))
    return modes


@lru_cache(maxsize=None)
def words(mode):
    """Lowest sample, end of the last pair, last flag and pairs finished, per word."""
    n, k_log2, m, _ = mode
    total = (n * m) << k_log2
    out = []
    for first in range(0, total, MACS):
        bin_first, rest = divmod(first, m * n)
        beam_first, elem_first = divmod(rest, n)
        low = bin_first * n + (elem_first if beam_first == m - 1 else 0)
        bin_last = (first + MACS - 1) // (m * n)
        pair_end = bin_last * n + (n if bin_last & 1 else 2 * n)
        pairs = 0
        for product in range(first, min(first + MACS, total)):
            q, rest = divmod(product, m * n)
            beam, elem = divmod(rest, n)
            pairs += q & 1 and elem == n - 1 and beam == m - 1
        out.append((low, pair_end, total - first <= MACS, pairs))
    return tuple(out)


@lru_cache(maxsize=None)
def frame_beats(mode):
    n, k_log2, _, _ = mode
    slots = (n + 3) // 4
    return tuple((mode, column, column == slots - 1, pair == 0 and column == 0)
                 for pair in range(1 << (k_log2 - 1)) for column in range(slots))


class Engine:
    def __init__(self, early):
        self.early = early  # room counted from the word after this clock's issue
        self.queue = []
        self.taken = 0
        self.head = None
        self.ring_wr = 0
        self.frames = []
        self.active = False
        self.words = ()
        self.base = 0
        self.index = 0
        self.end = 0
        self.pace = 0
        self.peak = 0

    def step(self, beat):
        # ISSUE
        go = last = False
        pairs = 0
        ring_rd = self.end
        if self.active:
            low, pair_end, last, pairs = self.words[self.index]
            ring_rd = self.base + low
            need = self.end - ring_rd if last else pair_end - low
            go = self.ring_wr - ring_rd >= need and self.pace <= PACE_AHEAD
        start = bool(self.frames) and (not self.active or (go and last))
        ring_rd_next = ring_rd
        if self.early and start:
            ring_rd_next = self.frames[0][1]
        elif self.early and go:
            ring_rd_next = self.end if last else self.base + self.words[self.index + 1][0]

        # RING ROOM
        pop = False
        if self.head is not None:
            mode, column, _, _ = self.head
            n = mode[0]
            pop = self.ring_wr - ring_rd_next + n + min(4 * column + 4, n) <= RING

        # STATE
        self.pace = self.pace - (self.pace != 0) + (pairs if go else 0)
        if start:
            mode, base = self.frames.pop(0)
            self.words, self.base, self.index = words(mode), base, 0
            self.end = base + (mode[0] << mode[1])
            self.active = True
        elif go and last:
            self.active = False
        elif go:
            self.index += 1
        if pop:
            mode, _, pair_last, sof = self.head
            if sof:
                self.frames.append((mode, self.ring_wr))
            if pair_last:
                self.ring_wr += 2 * mode[0]
            self.head = None
        if self.head is None and self.taken < len(self.queue):
            self.head = self.queue[self.taken]
            self.taken += 1
        if beat is not None:
            self.queue.append(beat)
        self.peak = max(self.peak, len(self.queue) - self.taken + (self.head is not None))


def burst_starts(mode, frames, late, after):
    """Frame j is ready at after - late + j T and leaves once the one before has gone."""
    n, k_log2, _, period = mode
    length = len(frame_beats(mode))
    starts = []
    free = after
    for frame in range(frames):
        starts.append(max(after - late + (frame * period << (k_log2 - 1)), free))
        free = starts[-1] + length
    return starts


def run(early, schedule):
    engine = Engine(early)
    stream = []
    for start, mode in schedule:
        stream += [None] * (start - len(stream))
        stream += frame_beats(mode)
    # The queue only shrinks once the last beat is in.
    for beat in stream:
        engine.step(beat)
    return engine.peak


def steady(mode, early, frames=6):
    return run(early, [(s, mode) for s in burst_starts(mode, frames, 0, 0)])


def chain(modes, early, old_frames=3):
    schedule = [(s, modes[0]) for s in burst_starts(modes[0], old_frames, 0, 0)]
    for new in modes[1:]:
        after = schedule[-1][0] + len(frame_beats(schedule[-1][1]))
        period = new[3] << (new[1] - 1)

        # Back-to-back frames win back period - length clocks each, so run
        # until the new mode is on time again and then three frames more.
        gain = period - len(frame_beats(new))
        new_frames = 3 + -(-LATE // (gain if gain else period))
        schedule += [(s, new) for s in burst_starts(new, new_frames, LATE, after)]
    return run(early, schedule)


def change(old, new, early):
    return chain((old, new), early)


def change_row(args):
    old, new, early = args
    return change(old, new, early), old, new


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--old-rule", action="store_true",
                        help="count ring room from the word that waits")
    parser.add_argument("--changes", action="store_true", help="every pair of legal modes")
    parser.add_argument("--chain", nargs="+", type=int, metavar="NKMP",
                        help="modes in turn, each as N K_LOG2 M P")
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()
    if args.chain:
        if len(args.chain) % 4:
            parser.error("--chain takes four numbers per mode")
        modes = [tuple(args.chain[i:i + 4]) for i in range(0, len(args.chain), 4)]
        print(f"modes {modes}: fill {chain(modes, not args.old_rule)} beats")
        return 0
    modes = legal_modes()
    early = not args.old_rule
    worst = max((steady(mode, early), mode) for mode in modes)
    print(f"steady state: {len(modes)} modes, worst fill {worst[0]} beats at {worst[1]}")
    if args.changes:
        pairs = [(old, new, early) for old in modes for new in modes]
        with Pool(args.jobs) as pool:
            worst = max(pool.imap_unordered(change_row, pairs, chunksize=256))
        print(f"mode changes: worst fill {worst[0]} beats from {worst[1]} to {worst[2]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

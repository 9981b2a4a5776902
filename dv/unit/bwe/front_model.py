"""Cycle model of the beam-weighting engine's input queue, sample ring and issue."""

import argparse
import random
import sys
from functools import lru_cache
from multiprocessing import Pool

MACS = 32
RING = 64
PACE_AHEAD = 1

# Front-end latencies of the unit notes, in clocks
AFB_START = 13  # last column of a frame to its analysis block
FFT_FIRST = 103  # plus K/2, first FFT input beat to first output beat
CTN_FIRST = 5  # plus (S - 1) K/2, first corner-turn write to first read
SCALE = 32  # engine work K N M / 32 is kept in 1/32 clocks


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


# FRAME TIMES
def sizes(mode):
    """K, S, corner-turn beats, input clocks and engine work of one frame, in 1/SCALE clocks."""
    n, k_log2, m, p = mode
    k = 1 << k_log2
    slots = (n + 3) // 4
    beats = slots * k // 2
    return k, slots, beats * SCALE, p * k // 2 * SCALE, max(beats * SCALE, k * n * m)


def nominal(mode):
    """Last corner-turn read of a frame that waited nowhere, after its last input column."""
    k, slots, beats, _, _ = sizes(mode)
    return (AFB_START + FFT_FIRST + k // 2 + CTN_FIRST + (slots - 1) * k // 2) * SCALE + beats


FLOORS = tuple(SCALE * value for value in (AFB_START + 8, AFB_START + FFT_FIRST + 16, AFB_START + FFT_FIRST + 21,
                                           AFB_START + FFT_FIRST + 21))


def frame_step(free, mode):
    """Free times of the analysis bank, FFT, corner-turn read and engine after one frame at full
    rate, relative to its last input column. Each unit serves frames in order and takes S K/2
    clocks a frame; the engine takes max(S K/2, K N M / 32). A free time below its floor can never
    delay a later frame, so it is raised to the floor and equal states compare equal."""
    k, slots, beats, period, work = sizes(mode)
    afb_free, fft_free, ctn_free, eng_free = (value - period for value in free)
    afb = max(AFB_START * SCALE, afb_free)
    fft = max(afb + (FFT_FIRST + k // 2) * SCALE, fft_free)
    ctn = max(fft + (CTN_FIRST + (slots - 1) * k // 2) * SCALE, ctn_free)
    eng = max(ctn, eng_free)
    times = (afb + beats, fft + beats, ctn + beats, eng + work)
    return tuple(max(value, floor) for value, floor in zip(times, FLOORS)), ctn


def schedule_of(segments):
    """Corner-turn read start and mode of every frame, in clocks, for (mode, frames) segments."""
    free = FLOORS
    clock = 0
    schedule = []
    for mode, count in segments:
        for _ in range(count):
            clock += sizes(mode)[3] // SCALE
            free, ctn = frame_step(free, mode)
            schedule.append((clock + ctn // SCALE, mode))
    first = schedule[0][0]
    return [(start - first, mode) for start, mode in schedule]


def fluid_peak(segments):
    """Most beats waiting when the engine takes each frame's beats at an even rate."""
    backlog = []
    peak = 0.0
    engine_free = 0
    for start, mode in schedule_of(segments):
        _, _, beats, _, work = sizes(mode)
        beats //= SCALE
        work /= SCALE
        begin = max(start, engine_free)
        engine_free = begin + work
        backlog.append((begin, beats, work))
        end = start + beats
        backlog = [item for item in backlog if item[0] + item[2] > end]
        waiting = sum(beats_of - min(beats_of, max(0.0, (end - begin_of) * beats_of / work_of))
                      for begin_of, beats_of, work_of in backlog)
        peak = max(peak, waiting)
    return peak


def lateness_bound():
    """Largest engine lateness over every sequence of legal modes, any mode after any frame.

    The beats waiting at the end of a frame's read are at most the clocks of engine work left,
    because the engine takes at most one beat a clock, and those clocks are at most the engine's
    lateness behind the frame's nominal read end. Lateness only grows with the free times, so a
    state that another state of the same mode matches or exceeds everywhere is dropped."""
    modes = legal_modes()
    fronts = {}
    work = []
    worst = (0, None)

    def add(mode, state):
        kept = fronts.setdefault(mode, [])
        if any(all(a >= b for a, b in zip(other, state)) for other in kept):
            return
        kept[:] = [other for other in kept if not all(a >= b for a, b in zip(state, other))]
        kept.append(state)
        work.append((mode, state))

    for mode in modes:
        state = FLOORS
        for _ in range(4):
            state, _ = frame_step(state, mode)
        add(mode, state)
    while work:
        mode, state = work.pop()
        if state not in fronts[mode]:
            continue
        for new in modes:
            following, _ = frame_step(state, new)
            late = following[3] - nominal(new)
            if late > worst[0]:
                worst = (late, (mode, new))
            add(new, following)
    return worst[0] / SCALE, worst[1], sum(len(kept) for kept in fronts.values())


def chain_of(seed):
    """Random chain of 2 to 8 modes, 16 to 60 frames each, drawn from every mode, the modes
    with K >= 64 and the modes whose words fill every clock."""
    rng = random.Random(seed)
    modes = legal_modes()
    large = [mode for mode in modes if mode[1] >= 6]
    full = [mode for mode in modes if 2 * mode[0] * mode[2] == 32 * mode[3]]
    return [(rng.choice(rng.choice((modes, large, full))), rng.randint(16, 60))
            for _ in range(rng.randint(2, 8))]


def random_chain(seed):
    return fluid_peak(chain_of(seed)), seed


def steady(mode, early, frames=6):
    return run(early, schedule_of([(mode, frames)]))


def change_row(args):
    old, new, early = args
    return run(early, schedule_of([(old, 4), (new, 60)])), old, new


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--old-rule", action="store_true",
                        help="count ring room from the word that waits")
    parser.add_argument("--changes", action="store_true", help="every pair of legal modes")
    parser.add_argument("--chain", nargs="+", type=int, metavar="NKMPF",
                        help="modes in turn, each as N K_LOG2 M P FRAMES")
    parser.add_argument("--bound", action="store_true", help="lateness bound over every mode sequence")
    parser.add_argument("--search", type=int, default=0, metavar="COUNT",
                        help="fill of COUNT random chains, the worst five also in the cycle model")
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()
    early = not args.old_rule
    if args.chain:
        if len(args.chain) % 5:
            parser.error("--chain takes five numbers per mode")
        segments = [(tuple(args.chain[i:i + 4]), args.chain[i + 4]) for i in range(0, len(args.chain), 5)]
        print(f"chain {segments}: fill {run(early, schedule_of(segments))} beats, "
              f"even-rate fill {fluid_peak(segments):.1f}")
        return 0
    if args.bound:
        late, pair, states = lateness_bound()
        print(f"lateness bound {late:.1f} clocks, reached changing from {pair[0]} to {pair[1]} "
              f"({states} states)")
        return 0
    if args.search:
        with Pool(args.jobs) as pool:
            found = sorted(pool.imap_unordered(random_chain, range(args.search), chunksize=64), reverse=True)
        for fluid, seed in found[:5]:
            segments = chain_of(seed)
            print(f"even-rate fill {fluid:.1f}, fill {run(early, schedule_of(segments))} beats: {segments}")
        return 0
    modes = legal_modes()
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

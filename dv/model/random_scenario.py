#!/usr/bin/env python3
import argparse
import copy
import json
import os
import random
import sys
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import dump  # noqa: E402
import ib_model as im  # noqa: E402
import scan  # noqa: E402
import vectors  # noqa: E402
from ib_model import Mode  # noqa: E402

TRIES = 60
VERSION = 3  # newest generator version, which make regress draws
CLOCK_BUDGET = 120000  # estimated clocks of one drawn run
SCAN_BASE_MIN = 0x10000
MEMORY_TOP = 0x800000
WEIGHT_KINDS = ["unity", "random", "steer", "loud"]
ELEMENTS = [2, 2, 3, 4, 4, 4, 5, 6, 7, 8, 8, 9, 11, 12, 13, 16]
KLOGS = [4, 4, 5, 5, 6, 7]
SINK_STALL_LONGEST = 20  # clocks of one stall between frames of a P >= 2 run
SINK_STALL_SPACE = 900  # fewest clocks between stalls, so a mode change flush sees at most 60
SINK_ONCE_LONGEST = 50  # the one stall of a run that has a P = 1 mode
RESET_ROOM = 20  # first paused frame of a run with a reset ahead of its pauses


def t_row(n):
    return (n + 9) // 2


# MODES
def lead_within_window(lead, mode):
    """Cuts the junk beats ahead of the first sync so that the snapshots they begin differ by at
    most W on the mode's lanes, the skew the search absorbs."""
    window = 3 if mode.columns <= 2 else 1
    slots = [(mode.n - lane + 3) // 4 for lane in range(min(im.LANES, mode.n))]
    begun = [-(-lead[lane] // slots[lane]) for lane in range(len(slots))]
    least = min(begun)
    return [min(beats, (least + window) * slots[lane]) if lane < len(slots) else beats
            for lane, beats in enumerate(lead)]


def draw_mode(rng, train, avoid=None):
    """A legal mode, small enough to simulate. Training modes keep R x P at three times the
    array's row interval or more, so no frame is skipped in steady state."""
    while True:
        # The lists shrink only in the reduced build, so full-build draws keep their sequence.
        n = rng.choice([n for n in ELEMENTS if n <= im.ELEM_MAX])
        klog = rng.choice([klog for klog in KLOGS if klog <= im.KLOG_MAX])
        m = rng.randint(1, im.BEAM_MAX)
        columns = (n + 3) // 4
        p = rng.choice([columns, columns, columns + 1, 2 * columns, 4, 8])
        p = max(p, columns)
        r = 1
        if train:
            r = max(1, -(-3 * 2 * t_row(n) // p))
            r += rng.choice([0, 0, 1, 3, 8])
        mode = Mode(n=n, klog=klog, m=m, p=p, r=r, train=int(train))
        if im.legality(mode) or mode == avoid:
            continue
        if (1 << klog) * n > 1024 or (train and n > 12 and klog > 5):
            continue
        return mode


def frame_clocks(mode):
    return mode.hop * max(mode.p, mode.columns)


def refresh_clocks(mode):
    """Rough array time of one refresh: loading rows and the solves of every beam."""
    cells = mode.n * (mode.n + 1) * (mode.n + 2) // 6 + mode.m * mode.n * (mode.n + 1)
    return mode.k * cells // 6 + 1000


def dump_frames(mode):
    """Frames a weight dump may take, one for every 32 weights."""
    return -(-mode.k * mode.n * mode.m // 32) + 2


def scan_clocks(mode, dirs):
    return dirs * mode.k * (mode.n + 6) // 2 + 2000


# DRAW
class Draw:
    def __init__(self, rng, version=1):
        self.rng = rng
        self.version = version
        self.spec = {}
        self.bench = {}
        self.notes = []
        self.clocks = 0
        self.reset_run = rng.random() < 0.2  # no pause, so a reset can come in mid-traffic
        # From version 3 a reset may also come ahead of the first pause of any run.
        self.paused_reset = None
        if version >= 3 and not self.reset_run and rng.random() < 0.25:
            self.paused_reset = rng.choice(["reset", "soft_reset", "disable"])

    def soft_reset(self):
        """A soft reset keeps the frame and row counters, so nothing may depend on their values."""
        return self.paused_reset in ("soft_reset", "disable")

    def segments(self):
        rng = self.rng
        train = rng.random() < 0.65
        count = 1 if self.reset_run else rng.choice([1, 1, 2, 2, 3])
        segments = []
        previous = None
        for index in range(count):
            mode = draw_mode(rng, train, previous)
            if train and self.reset_run:
                # Training at the legal maximum keeps the array busy when the reset comes. The
                # skip count after the restart is read from the block.
                mode = replace(mode, r=max(1, -(-2 * t_row(mode.n) // mode.p)))
            last = index == count - 1
            frames = rng.randint(20 if last else 16, 44)
            seg = {"n": mode.n, "k": mode.k, "m": mode.m, "p": mode.p, "frames": frames,
                   "weights": self.weight_kind(mode), "cal": rng.choice(["unity", "random"]),
                   "signal": self.signal()}
            if train:
                seg["r"] = mode.r
                seg["train"] = 1
            if rng.random() < 0.3:
                seg["commit"] = sorted(rng.sample(range(mode.m), rng.randint(1, mode.m)))
            if rng.random() < 0.15:
                seg["cal_set"] = [self.cal_set(mode)]
            if index and segments[-1][2]["frames"] > im.SYN_FRAMES + 1 and rng.random() < 0.25:
                # The previous change must have ended at egress first.
                seg["prepare_at"] = segments[-1][0] + rng.randint(im.SYN_FRAMES, segments[-1][2]["frames"] - 1)
            first = segments[-1][0] + segments[-1][2]["frames"] if segments else 0
            segments.append((first, mode, seg))
            previous = mode
            self.clocks += frames * frame_clocks(mode)
        self.spec["segments"] = [seg for _, _, seg in segments]
        self.layout = segments
        self.train = train
        self.frames = sum(seg["frames"] for _, _, seg in segments)
        self.notes.append("modes " + ", ".join(
            f"N{mode.n} K{mode.k} M{mode.m} P{mode.p}" + (f" R{mode.r}" if train else "") + f" x{seg['frames']}"
            for _, mode, seg in segments))

    def weight_kind(self, mode):
        rng = self.rng
        if rng.random() < 0.3:
            return [rng.choice(WEIGHT_KINDS) for _ in range(mode.m)]
        return rng.choice(WEIGHT_KINDS)

    def signal(self):
        rng = self.rng
        kind = rng.choice(["noise", "noise", "mix", "ramp"])
        signal = {"kind": kind, "rms": round(rng.uniform(0.02, 0.3), 3)}
        if kind == "mix" or rng.random() < 0.3:
            signal["tones"] = [{"freq": round(rng.uniform(-0.5, 0.5), 4), "amp": round(rng.uniform(0.05, 0.4), 3),
                                "angle": rng.randint(-80, 80)} for _ in range(rng.randint(1, 2))]
        if rng.random() < 0.2:
            signal["common"] = round(rng.uniform(0.05, 0.3), 3)
        return signal

    def cal_set(self, mode):
        rng = self.rng
        if rng.random() < 0.5:
            return {"value": [0, 0], "elements": [rng.randrange(mode.n)]}
        return {"value": [0, 0], "bins": sorted(rng.sample(range(mode.k), rng.randint(1, 3)))}

    def paused_frames(self):
        """Frames whose pause the draw may add host steps to: not a mode start."""
        starts = {first for first, _, _ in self.layout}
        lowest = RESET_ROOM if self.paused_reset else 1
        return [frame for frame in range(lowest, self.frames) if frame not in starts]

    def prepared_frames(self):
        """Frames from a PREPARE ahead of a mode to its start, which hold commits, jobs and boundaries."""
        prepared = set()
        for first, _, seg in self.layout:
            if "prepare_at" in seg:
                prepared |= set(range(seg["prepare_at"], first + 1))
        return prepared

    def segment_of(self, frame):
        for first, mode, seg in reversed(self.layout):
            if frame >= first:
                return first, mode, seg
        raise ValueError(frame)

    def commits(self):
        rng = self.rng
        commits = []
        # A prepared change holds every commit until the mode starts.
        prepared = set()
        for first, _, seg in self.layout:
            if "prepare_at" in seg:
                prepared |= set(range(seg["prepare_at"], first + 1))
        frames = [frame for frame in self.paused_frames() if frame not in prepared]
        if self.reset_run:
            frames = []
        for frame in rng.sample(frames, min(len(frames), rng.randint(0, 3))):
            first, mode, seg = self.segment_of(frame)
            allowed = [beam for beam in range(mode.m) if self.host_owned(beam)]
            if not allowed:
                continue
            beams = sorted(rng.sample(allowed, rng.randint(1, len(allowed))))
            if first != self.layout[-1][0] and rng.random() < 0.6:
                # The valid beams stay in one bank for the next PREPARE.
                beams = [beam for beam in seg.get("commit", range(mode.m)) if beam in allowed]
                if not beams:
                    continue
            commits.append({"frame": frame, "beams": beams, "weights": rng.choice(WEIGHT_KINDS)})
        if commits:
            self.spec["commits"] = sorted(commits, key=lambda item: item["frame"])
            self.notes.append(f"{len(commits)} host commits")

    def host_owned(self, beam):
        """A beam the host may write and commit at any pause: overridden and never frozen."""
        refresh = self.spec.get("refresh")
        if refresh is None:
            return True
        masks = [refresh] + self.spec.get("mask_at", [])
        return all(item["override"] >> beam & 1 and not item["freeze"] >> beam & 1 for item in masks)

    def host_commits(self):
        """Later modes of a refreshing run load only the beams the host owns."""
        if "refresh" not in self.spec:
            return
        for _, mode, seg in self.layout[1:]:
            owned = [beam for beam in seg.get("commit", range(mode.m)) if self.host_owned(beam)]
            seg["commit"] = owned

    def training(self):
        rng = self.rng
        if not self.train:
            return
        if rng.random() < 0.3:
            self.spec["lambda"] = rng.choice([0xFFFF, 0xFF00, 0xF000, 0xC000])
        if rng.random() < 0.2 and not self.reset_run:
            frame = rng.choice(self.paused_frames())
            self.spec["lambda_at"] = [{"frame": frame, "value": rng.choice([0xFFF0, 0xFE00, 0xE000])}]
            self.notes.append("LAMBDA change")

    def refresh(self):
        """Update boundaries, each waited for at the frame after it so that its commit frame is fixed."""
        rng = self.rng
        # Where the boundary count stands after a soft reset is not specified.
        if self.soft_reset():
            return
        if not self.train or rng.random() < 0.35:
            return
        period = rng.randint(4, 24)
        if self.version >= 3 and rng.random() < 0.3:
            # Short periods give a scheduled scan with PERIOD above 1 several boundaries.
            period = rng.randint(4, 8)
        self.dump_weights = rng.random() < 0.5
        if self.dump_weights:
            # Each weight dump is waited for before the next boundary.
            period = max(period, max(dump_frames(mode) for _, mode, _ in self.layout) + 2)
        m_max = max(mode.m for _, mode, _ in self.layout)
        beams = [{"angle": rng.randint(-70, 70)} if rng.random() < 0.7 else
                 {"delays": [round(rng.uniform(-1.5, 1.5), 3) for _ in range(im.ELEM_MAX)]}
                 for _ in range(m_max)]
        # One beam of every mode stays solvable, so every boundary starts a refresh.
        self.free_beam = rng.randrange(min(mode.m for _, mode, _ in self.layout))
        override = self.held_mask(0.2)
        freeze = self.held_mask(0.15)
        self.held = override | freeze
        refresh = {"update_period": period, "fc_fs": round(rng.uniform(-8, 8), 3), "beams": beams,
                   "override": override, "freeze": freeze, "wait": []}
        if rng.random() < 0.4:
            refresh["eps"] = rng.choice([0x0010, 0x0020, 0x0100, 0x1000])
        if rng.random() < 0.4:
            refresh["s_floor"] = rng.choice([0x0000, 0x0001, 0x0040, 0x0800])
        windows = not self.paused_reset
        if windows and len(self.layout) == 1 and (rng.random() < 0.4 or self.reset_run) and self.refresh_traffic(refresh):
            return
        if windows and self.version >= 2 and len(self.layout) > 1 and rng.random() < 0.4 \
                and self.refresh_traffic_modes(refresh):
            return
        if self.reset_run:
            return
        changes = {}
        aborted = None
        if self.version >= 2 and len(self.layout) > 1 and rng.random() < 0.7:
            aborted = self.abort_boundary(period)
        if aborted is None and rng.random() < 0.3:
            for frame in rng.sample(self.paused_frames(), 2):
                changes[frame] = rng.choice([0, period, rng.randint(period, 2 * period)])
            refresh["period_at"] = [{"frame": frame, "value": value} for frame, value in sorted(changes.items())]
        settle = []
        boundaries = []
        now = period
        for first, mode, seg in self.layout:
            # Boundaries before frame 16 of a mode only count as prepared, and the pause before
            # frame 16 pins the end of the change at egress.
            settle.append(first + im.SYN_FRAMES)
            last = 0
            for local in range(seg["frames"]):
                now = changes.get(first + local, now)
                if not now or local - last < now:
                    continue
                last = local
                if local >= im.SYN_FRAMES and first + local not in self.prepared_frames():
                    boundaries.append((first + local, mode))
        if boundaries and boundaries[-1][0] == self.frames - 1:
            # A refresh of the last frame would have no frame left for its commit.
            self.layout[-1][2]["frames"] += 1
            self.frames += 1
        if aborted is not None:
            if aborted not in [frame for frame, _ in boundaries]:
                raise ValueError(f"no boundary at frame {aborted} for the change to abort")
            self.clocks += refresh_clocks(self.segment_of(aborted)[1])
            boundaries = [item for item in boundaries if item[0] != aborted]
            self.notes.append(f"mode change at frame {aborted + 1} aborts the refresh of frame {aborted}")
        for frame, mode in boundaries:
            refresh["wait"].append(frame + 1)
            self.clocks += refresh_clocks(mode)
        if settle:
            refresh["settle_at"] = settle
        self.spec["refresh"] = refresh
        self.boundaries = boundaries
        self.notes.append(f"refresh every {period} frames, {len(refresh['wait'])} waited, "
                          f"override {override:02X} freeze {freeze:02X}"
                          + (f", period changes {changes}" if changes else ""))
        self.refresh_steps(refresh, boundaries)

    def abort_boundary(self, period):
        """Stretch a mode so that its last frame is a boundary whose refresh still runs when the
        next mode change is written. The change aborts it, and its tables go in at an earlier pause
        so that the abort comes at once."""
        rng = self.rng
        choices = []
        for index in range(1, len(self.layout)):
            _, before, _ = self.layout[index - 1]
            _, _, seg = self.layout[index]
            if "prepare_at" in seg or "prepare_at" in self.layout[index - 1][2]:
                continue
            if refresh_clocks(before) > 4 * frame_clocks(before) + 1200:
                choices.append(index)
        if not choices:
            return None
        index = rng.choice(choices)
        first, before, seg_before = self.layout[index - 1]
        multiple = -(-(im.SYN_FRAMES + 1) // period)
        frames = period * multiple + 1
        delta = frames - seg_before["frames"]
        seg_before["frames"] = frames
        self.clocks += delta * frame_clocks(before)
        layout = []
        start = 0
        for number, (_, mode, seg) in enumerate(self.layout):
            if number > index and "prepare_at" in seg:
                seg["prepare_at"] += delta
            layout.append((start, mode, seg))
            start += seg["frames"]
        self.layout = layout
        self.frames = start
        self.notes[0] = "modes " + ", ".join(
            f"N{mode.n} K{mode.k} M{mode.m} P{mode.p} R{mode.r} x{seg['frames']}" for _, mode, seg in layout)
        _, _, seg = self.layout[index]
        seg["during_refresh"] = True
        # The shadow tables refuse writes until the previous change has ended at egress, which the
        # settle pause at frame 16 of the mode pins, so they go in one pause later.
        seg["tables_at"] = first + im.SYN_FRAMES + 1
        return first + frames - 1

    def refresh_traffic(self, refresh):
        """Refreshes while the traffic runs on, so the commit may ride any frame of a window. The
        input is slowed so that the window stays short, and R keeps to one selected frame per
        refresh, so no frame is skipped."""
        rng = self.rng
        first, mode, seg = self.layout[0]
        if mode.k > 32 or mode.n > 8:
            return False
        p = max(rng.choice([16, 32, 64]), mode.columns)
        clocks = mode.hop * p
        window = -(-2 * refresh_clocks(mode) // clocks) + 2
        r = max(mode.r, -(-2 * refresh_clocks(mode) // clocks))
        mode = replace(mode, p=p, r=r)
        if im.legality(mode):
            return False
        period = window + im.SYN_FRAMES - 1 + rng.randint(0, 6)
        count = rng.randint(1, 2)
        seg.update({"p": p, "r": r, "frames": period * count + window + im.SYN_FRAMES + rng.randint(0, 4)})
        self.layout[0] = (first, mode, seg)
        self.frames = seg["frames"]
        self.clocks = seg["frames"] * clocks
        refresh.pop("wait")
        refresh.update({"update_period": period, "window": window, "counts": {"min_refreshes": count}})
        self.spec["refresh"] = refresh
        self.notes[0] = f"mode N{mode.n} K{mode.k} M{mode.m} P{p} R{r} x{seg['frames']}"
        self.notes.append(f"refresh under traffic every {period} frames, window {window}, "
                          f"override {refresh['override']:02X} freeze {refresh['freeze']:02X}")
        return True

    def refresh_traffic_modes(self, refresh):
        """Refreshes under traffic in every mode of a run, as in refresh_traffic. One period fits
        the longest window, and each mode ends at least 16 frames after its last window, so every
        commit has taken effect before the next change."""
        rng = self.rng
        modes = []
        for _, mode, seg in self.layout:
            if mode.k > 32 or mode.n > 8:
                return False
            p = max(rng.choice([16, 32]), mode.columns)
            clocks = mode.hop * p
            window = -(-2 * refresh_clocks(mode) // clocks) + 2
            r = max(mode.r, -(-2 * refresh_clocks(mode) // clocks))
            mode = replace(mode, p=p, r=r)
            if im.legality(mode):
                return False
            modes.append((mode, window))
        window = max(item[1] for item in modes)
        period = window + im.SYN_FRAMES + rng.randint(0, 6)
        # Every beam is solved, so all valid beams share one bank at each PREPARE and LAYOUT_READY
        # rises with the source paused.
        refresh.update({"override": 0, "freeze": 0})
        self.held = 0
        layout = []
        first = 0
        self.clocks = 0
        for (_, _, seg), (mode, _) in zip(self.layout, modes):
            seg.pop("prepare_at", None)
            # A second boundary would come at the change, where the model cannot tell whether the
            # PREPARE aborts its refresh or finds it done.
            frames = min(period + window + im.SYN_FRAMES + rng.randint(0, 4), 2 * period)
            seg.update({"p": mode.p, "r": mode.r, "frames": frames})
            layout.append((first, mode, seg))
            first += seg["frames"]
            self.clocks += seg["frames"] * frame_clocks(mode)
        self.layout = layout
        self.frames = first
        refresh.pop("wait")
        refresh.update({"update_period": period, "window": window, "counts": {"min_refreshes": len(layout)},
                        "settle_at": [start + im.SYN_FRAMES for start, _, _ in layout[1:]]})
        self.spec["refresh"] = refresh
        self.notes[0] = "modes " + ", ".join(f"N{mode.n} K{mode.k} M{mode.m} P{mode.p} R{mode.r} x{seg['frames']}"
                                             for _, mode, seg in layout)
        self.notes.append(f"refresh under traffic in {len(layout)} modes every {period} frames, window {window}, "
                          f"override {refresh['override']:02X} freeze {refresh['freeze']:02X}")
        return True

    def held_mask(self, chance):
        return sum(1 << beam for beam in range(im.BEAM_MAX) if beam != self.free_beam and self.rng.random() < chance)

    def refresh_steps(self, refresh, boundaries):
        rng = self.rng
        waits = refresh["wait"]
        masks = []
        writes = []
        table = []
        for wait in waits:
            _, mode, _ = self.segment_of(wait - 1)
            long_enough = refresh_clocks(mode) > 3 * frame_clocks(mode) + 2500
            kinds = ["done"] + (["busy"] if long_enough else [])
            if rng.random() < 0.25:
                masks.append({"frame": wait, "when": rng.choice(kinds),
                              "freeze": self.held_mask(0.2), "override": self.held_mask(0.3)})
                self.held |= masks[-1]["freeze"] | masks[-1]["override"]
            if rng.random() < 0.25:
                writes.append({"frame": wait, "when": rng.choice(kinds), "beam": rng.randrange(mode.m),
                               "bin": rng.randrange(mode.k), "element": rng.randrange(mode.n)})
            if long_enough and rng.random() < 0.2:
                table.append(wait)
        if rng.random() < 0.3:
            delays = []
            for frame in sorted(rng.sample(waits, min(len(waits), rng.randint(1, 3)))):
                delays.append({"frame": frame, "row": rng.randrange(im.BEAM_MAX), "element": rng.randrange(im.ELEM_MAX),
                               "value": rng.randrange(-(1 << 17), 1 << 17)})
            self.spec["delay_pokes"] = delays
            self.notes.append(f"{len(delays)} steering delay writes after refreshes")
        if masks:
            self.spec["mask_at"] = masks
        if writes:
            self.spec["host_writes"] = writes
        if table:
            self.spec["busy_table"] = table
        if masks or writes or table:
            self.notes.append(f"{len(masks)} mask changes, {len(writes)} weight writes, "
                              f"{len(table)} delay writes at refreshes")
        if self.dump_weights and waits:
            # Every dump is waited for before the next boundary, which must not meet it.
            steps = []
            later = [frame for frame, _ in boundaries[1:]] + [self.frames]
            for wait, following in zip(waits, later):
                first, mode, _ = self.segment_of(wait)
                need = dump_frames(mode)
                if self.version >= 2 and wait + need - 1 < self.frames and self.segment_of(wait + need - 1)[0] != first:
                    # The next mode command aborts the dump, which may have written any of its beats.
                    start = self.segment_of(wait + need - 1)[0]
                    if self.segment_of(following)[0] == first or start + 1 >= self.frames:
                        break
                    steps.append({"do": "wdump_dropped", "at": start + 1})
                    continue
                if wait + need > following or self.segment_of(wait + need - 1)[1] != mode:
                    break
                steps.append({"do": "wdump_wait", "at": wait + need if wait + need < self.frames else "end"})
            else:
                self.spec["weight_dump"] = {"base": self.base()}
                self.spec.setdefault("jobs", []).extend(steps)
                self.notes.append("weight dumps")

    def base(self):
        return self.rng.randrange(SCAN_BASE_MIN, MEMORY_TOP) & ~0xF

    def error_range(self, item, beats):
        """SLVERR or DECERR on a few beats inside the job."""
        rng = self.rng
        first = rng.randrange(beats)
        last = min(beats - 1, first + rng.choice([0, 0, 3, 15, 40]))
        item["errors"] = [first, last, rng.choice([2, 3])]
        item["expect"] = "error"

    def mid_jobs(self):
        """A scan or state dump at a pause in the traffic. TRAIN_EN is cleared there, which waits for
        the array to settle, and set again at a later pause."""
        rng = self.rng
        if not self.train or "weight_dump" in self.spec or rng.random() < 0.6 or self.reset_run:
            return
        starts = [first for first, _, _ in self.layout]
        frames = [frame for frame in self.paused_frames()
                  if frame - max(first for first in starts if first <= frame) > im.SYN_FRAMES
                  and frame not in self.prepared_frames()]
        if not frames:
            return
        if "wait" in self.spec.get("refresh", {}) and rng.random() < 0.5 and self.preempted_scan(frames):
            return
        if self.version >= 3:
            # The state reads at a pause come before its refresh wait, so they avoid the frame after a
            # boundary, whose refresh still holds the array then.
            frames = [frame for frame in frames if frame - 1 not in self.boundary_frames()]
            if not frames:
                return
        frame = rng.choice(frames)
        _, mode, _ = self.segment_of(frame)
        toggles = [{"frame": frame, "value": 0}]
        if frame + 2 < self.frames:
            toggles.append({"frame": rng.randint(frame + 1, self.frames - 1), "value": 1})
        self.spec["train_en_at"] = toggles
        if rng.random() < 0.3:
            self.spec["state_reads"] = [{"frame": frame, "bins": sorted(rng.sample(range(mode.k), 2))}]
        self.scan_directions()
        item = self.job(mode)
        item["at"] = frame
        self.spec.setdefault("jobs", []).append(item)
        self.notes.append(f"at frame {frame}: {self.describe(item)}"
                          + (", state reads" if "state_reads" in self.spec else ""))

    def preempted_scan(self, frames):
        """A scan started a few frames ahead of a boundary and long enough to be running there, so
        that the refresh takes the array in mid-scan. TRAIN_EN is cleared at the start, so the scan
        and the refresh see one state."""
        rng = self.rng
        for boundary, mode in rng.sample(self.boundaries, len(self.boundaries)):
            first, _, seg = self.segment_of(boundary)
            start = boundary - rng.randint(1, 3)
            end = boundary + 2
            if start not in frames or end >= first + seg["frames"]:
                continue
            if any(start < other < end for other, _ in self.boundaries if other != boundary):
                continue
            needed = 3 * (boundary - start + 1) * frame_clocks(mode) + 2000
            dirs = -(-2 * needed // (mode.k * (mode.n + 6)))
            if dirs > 64:
                continue
            self.scan_directions(64)
            dirs = rng.randint(dirs, 64)
            item = {"do": "scan", "dirs": dirs, "sum": rng.randint(0, 1), "base": self.base(), "at": start,
                    "wait": False, "limit": 20 * scan_clocks(mode, dirs) + 50000 + 2 * refresh_clocks(mode)}
            self.clocks += scan_clocks(mode, dirs)
            self.spec.setdefault("jobs", []).extend([item, {"do": "scan_wait", "at": end}])
            toggles = [{"frame": start, "value": 0}]
            if end + 1 < self.frames:
                toggles.append({"frame": rng.randint(end + 1, self.frames - 1), "value": 1})
            self.spec["train_en_at"] = toggles
            self.notes.append(f"at frame {start}: {self.describe(item)} into the boundary of frame {boundary}")
            return True
        return False

    def scan_directions(self, count=None):
        if "scan_setup" not in self.spec:
            rng = self.rng
            self.dirs_max = count or rng.choice([8, 16, 32, 64])
            self.spec["scan_setup"] = {"angles": [rng.randint(-80, 0), rng.randint(1, 80), self.dirs_max]}

    def job(self, mode, abort=False):
        rng = self.rng
        if rng.random() < 0.7:
            dirs = rng.randint(1, self.dirs_max)
            summed = rng.random() < 0.4
            item = {"do": "scan", "dirs": dirs, "sum": int(summed), "base": self.base(),
                    "limit": 20 * scan_clocks(mode, dirs) + 50000}
            self.clocks += scan_clocks(mode, dirs)
            beats = sum(count for _, count in scan.jobs(item["base"], mode.k, dirs, summed))
        else:
            item = {"do": "sdump", "base": self.base()}
            beats = dump.state_job(item["base"], mode.n, mode.k)[1]
            self.clocks += beats * 2 + mode.k * mode.n * mode.n
        draw = rng.random()
        if draw < 0.3:
            self.error_range(item, beats)
        elif abort and item["do"] == "scan" and draw < 0.45:
            item["abort"] = rng.choice(["soft_reset", "soft_reset", "prepare", "reset"])
        if rng.random() < 0.3:
            item["irq"] = True
        if rng.random() < 0.3:
            item["checks"] = True
        return item

    @staticmethod
    def describe(item):
        if item["do"] == "scan":
            label = f"scan {item['dirs']}{' summed' if item['sum'] else ''}"
        else:
            label = "state dump"
        if "errors" in item:
            label += f" {'SLVERR' if item['errors'][2] == 2 else 'DECERR'} on beats {item['errors'][0]}-{item['errors'][1]}"
        if "abort" in item:
            label += f" aborted by {item['abort']}"
        return label

    def end_jobs(self):
        """Scans and state dumps after the traffic, from the settled state of the last mode."""
        rng = self.rng
        _, mode, _ = self.layout[-1]
        if not self.train or rng.random() < 0.3:
            return
        self.scan_directions()
        jobs = self.spec.setdefault("jobs", [])
        described = []
        for _ in range(rng.randint(1, 4)):
            item = self.job(mode, abort=True)
            jobs.append(item)
            described.append(self.describe(item))
            if item.get("abort") == "reset":
                break
        self.notes.append("after the traffic: " + ", ".join(described))

    def training_jobs(self):
        """Drawn from version 2 on: periodic scans between refreshes, a scan while zero frames
        train, and a state read while the array holds a row."""
        rng = self.rng
        if self.version < 2 or not self.train or self.reset_run:
            return
        if rng.random() < 0.8:
            self.periodic_scans()
        if rng.random() < 0.7 and not self.soft_reset():
            self.grouped_scan()
        if rng.random() < 0.6 and not self.soft_reset():
            self.busy_read()

    def boundary_frames(self):
        return {frame for frame, _ in getattr(self, "boundaries", [])}

    def periodic_scans(self):
        """SCAN_CTRL.PERIOD from a pause in the last mode, with TRAIN_EN cleared there, so every
        scan starts at a boundary and sees the same state as its refresh. The write clears the
        boundary count, so the PERIOD-th later boundary starts the first scan. Versions before 3
        draw PERIOD = 1 only."""
        rng = self.rng
        refresh = self.spec.get("refresh", {})
        if "wait" not in refresh or "weight_dump" in self.spec or "train_en_at" in self.spec:
            return
        if any(seg.get("during_refresh") for _, _, seg in self.layout):
            return
        first, mode, _ = self.layout[-1]
        boundaries = [frame for frame in self.boundary_frames() if frame > first]
        frames = [frame for frame in self.paused_frames()
                  if frame > first + im.SYN_FRAMES and frame not in self.prepared_frames()
                  and any(boundary >= frame for boundary in boundaries)]
        if not frames:
            return
        if self.version >= 3:
            # Early frames leave more boundaries for a PERIOD above 1.
            frames = frames[:max(1, len(frames) // 3)]
        frame = rng.choice(frames)
        self.scan_directions()
        dirs = rng.randint(1, min(8, self.dirs_max))
        count = len([boundary for boundary in boundaries if boundary >= frame])
        self.spec["train_en_at"] = [{"frame": frame, "value": 0}]
        self.spec["scan_period"] = {"frame": frame, "dirs": dirs, "sum": rng.randint(0, 1), "base": self.base(),
                                    "limit": 20 * scan_clocks(mode, dirs) + 50000 + 2 * refresh_clocks(mode)}
        period = 1
        if self.version >= 3:
            period = rng.randint(1, max(2, count))
            self.spec["scan_period"]["period"] = period
        self.clocks += count // period * scan_clocks(mode, dirs)
        self.notes.append(f"at frame {frame}: TRAIN_EN cleared and SCAN_CTRL.PERIOD {period}, a scan of {dirs} "
                          f"directions at {count // period} of the {count} later boundaries")

    def grouped_scan(self):
        """A scan while the last mode trains on zero input, checked group by group against a window
        of trained frame counts. The skip count of the last mode comes from the block."""
        rng = self.rng
        if "refresh" in self.spec or "train_en_at" in self.spec or "scan_period" in self.spec:
            return
        # SCANGROUPS takes the frames trained before the scan from TRAIN_ROW_CNT, which also counts
        # the rows of earlier modes. From version 3 a pause early in the last mode reads the count
        # of those rows.
        if len(self.layout) > 1 and self.version < 3:
            return
        first, mode, seg = self.layout[-1]
        if any(item.get("at", "end") != "end" and item["at"] >= first for item in self.spec.get("jobs", [])):
            return
        if any(item["frame"] >= first for item in self.spec.get("lambda_at", [])):
            return
        zero = im.SYN_FRAMES + rng.randint(0, 3)
        start = zero + im.SYN_FRAMES
        self.scan_directions()
        dirs = rng.randint(1, min(16, self.dirs_max))
        # The wait polls for the end, so the scan may outlast the frames left to it.
        need = -(-scan_clocks(mode, dirs) // frame_clocks(mode)) + 4
        end = start + need
        if end + 2 > seg["frames"]:
            added = end + 2 - seg["frames"]
            seg["frames"] += added
            self.frames += added
            self.clocks += added * frame_clocks(mode)
        seg["signal"]["zero_from"] = zero
        jobs = [item for item in self.spec.get("jobs", []) if item.get("at", "end") != "end"]
        if len(self.layout) > 1:
            jobs.append({"do": "row_base", "at": first + zero})
        jobs += [{"do": "scan", "dirs": dirs, "sum": 0, "base": self.base(), "at": first + start, "groups": True,
                  "wait": False, "limit": 20 * scan_clocks(mode, dirs) + 50000},
                 {"do": "scan_wait", "at": first + end}]
        self.spec["jobs"] = jobs
        held = len([local for local in range(start, seg["frames"]) if local % mode.r == 0])
        self.spec["train_skips"] = {"min": 0, "max": max(0, held - im.SKIP_FIRST)}
        self.clocks += scan_clocks(mode, dirs)
        self.notes.append(f"at frame {first + start}: scan of {dirs} directions under training, waited at "
                          f"frame {first + end}, input zero from frame {first + zero}")

    def busy_read(self):
        """A state read that must answer PSLVERR while half of a frame's rows are still in the
        array, in the first mode, whose row count the model knows exactly."""
        rng = self.rng
        if "window" in self.spec.get("refresh", {}):
            return
        first, mode, seg = self.layout[0]
        if mode.k < 32 or mode.n < 4:
            return
        toggles = [item["frame"] for item in self.spec.get("train_en_at", [])]
        boundaries = self.boundary_frames()
        frames = []
        for frame in self.paused_frames():
            local = frame - first - 1
            if frame >= first + seg["frames"] or local < 1 or local % mode.r:
                continue
            if frame in self.prepared_frames() or frame in boundaries or frame - 1 in boundaries:
                continue
            if toggles and frame >= min(toggles):
                continue
            if "zero_from" in seg["signal"] and frame >= first + seg["signal"]["zero_from"]:
                continue
            frames.append(frame)
        if not frames:
            return
        frame = rng.choice(frames)
        self.spec["busy_reads"] = [{"frame": frame}]
        self.notes.append(f"at frame {frame}: state read while the array is busy")

    def illegal_mode(self):
        """A mode that breaks one of rules 1 to 8, as MODE0 and MODE1 fields can hold it."""
        rng = self.rng
        while True:
            mode = Mode(n=rng.randint(0, 31), klog=rng.randint(0, 7), m=rng.randint(0, 15),
                        p=rng.choice([0, 1, 2, 3, 4, 4096, 4097, 8191]))
            if im.legality(mode):
                return mode

    def commands(self):
        """Refused mode commands before the first mode and at pauses, with the model's reason."""
        rng = self.rng
        if rng.random() < 0.3:
            checks = []
            for _ in range(rng.randint(1, 4)):
                mode = self.illegal_mode()
                checks.append({"n": mode.n, "klog": mode.klog, "m": mode.m, "p": mode.p, "r": 1, "train": 0,
                               "cmd": rng.choice([1, 2, 3]), "code": im.legality(mode)})
            self.spec["illegal"] = checks
            self.notes.append(f"{len(checks)} refused commands before the first mode")
        if rng.random() < 0.3 and not self.reset_run:
            prepared = set()
            for first, _, seg in self.layout:
                if "prepare_at" in seg:
                    prepared |= set(range(seg["prepare_at"], first + 1))
            frames = [frame for frame in self.paused_frames() if frame not in prepared]
            rejects = []
            for frame in rng.sample(frames, min(len(frames), rng.randint(1, 3))):
                mode = self.illegal_mode()
                rejects.append({"frame": frame, "n": mode.n, "klog": mode.klog, "m": mode.m, "p": mode.p,
                                "cmd": 2, "code": im.legality(mode)})
            self.spec["rejects"] = rejects
            self.notes.append(f"{len(rejects)} refused commits at pauses")

    def tables(self):
        """Mode changes that keep the tables, shadow writes while a change is in flight and weight
        writes outside the mode."""
        rng = self.rng
        kept = 0
        for (_, before, _), (first, mode, seg) in zip(self.layout, self.layout[1:]):
            if self.version >= 2 and seg.get("during_refresh"):
                continue
            if mode.k == before.k and mode.n <= before.n and "prepare_at" not in seg and rng.random() < 0.4:
                seg["swap"] = False
                kept += 1
        busy = []
        for first, _, seg in self.layout[1:]:
            if rng.random() < 0.3:
                busy.append(first + rng.randint(1, im.SYN_FRAMES - 2))
        if busy:
            self.spec["shadow_busy"] = busy
        _, mode, _ = self.layout[0]
        if rng.random() < 0.2:
            top = im.BEAM_MAX - 1
            self.spec["bad_writes"] = [{"beam": rng.randint(mode.m, top) if mode.m <= top else 0,
                                        "bin": rng.randrange(im.K_MAX), "element": rng.randrange(im.ELEM_MAX)}]
        if kept or busy or "bad_writes" in self.spec:
            self.notes.append(f"{kept} changes keep the tables, {len(busy)} shadow writes in flight, "
                              f"{len(self.spec.get('bad_writes', []))} weight writes outside the mode")

    def ingress(self):
        """Junk beats ahead of the first frame sync and flipped tuser bits."""
        rng = self.rng
        _, mode, _ = self.layout[0]
        if rng.random() < 0.3:
            lead = [rng.randint(0, 6) for _ in range(im.LANES)]
            self.spec["lead"] = lead_within_window(lead, mode)
        # A soft reset replays the frames before it, and SYNC_ERR_CNT keeps their errors.
        if rng.random() < 0.25 and not self.reset_run and not self.soft_reset():
            faults = {}
            for _ in range(rng.randint(1, 6)):
                frame = rng.randrange(1, self.frames)
                first, mode, _ = self.segment_of(frame)
                if frame == first:
                    continue
                snapshot = rng.randrange(mode.hop)
                column = rng.randrange(mode.columns)
                used = [lane for lane in range(im.LANES) if 4 * column + lane < mode.n]
                lanes = sorted(rng.sample(used, rng.randint(1, len(used))))
                faults.setdefault((frame, snapshot, column), set()).update(lanes)
            self.spec["sync_faults"] = [{"frame": frame, "snapshot": snapshot, "column": column,
                                         "lanes": sorted(lanes)}
                                        for (frame, snapshot, column), lanes in sorted(faults.items())]
            if not faults:
                return
            self.spec["sync_errors"] = len(faults)
            self.notes.append(f"{len(faults)} sync faults")

    def bench_settings(self):
        """Input gaps, sink stalls within the egress allowance, AXI readiness and response delay,
        and a reset in mid-traffic where the scenario has no pause."""
        rng = self.rng
        modes = [mode for _, mode, _ in self.layout]
        if rng.random() < 0.3:
            self.bench["gap_pct"] = rng.choice([5, 10, 30])
        stall = rng.random()
        if stall < 0.5:
            if all(mode.p >= 4 for mode in modes) and len(modes) == 1:
                self.spec["sink"] = "random"
                self.bench["stall_pct"] = rng.choice([10, 25, 40])
            elif self.reset_run or self.paused_reset:
                pass
            elif all(mode.p >= 2 for mode in modes):
                self.bench["stall_longest"] = rng.randint(1, SINK_STALL_LONGEST)
                self.bench["stall_space"] = SINK_STALL_SPACE
            else:
                self.bench["stall_longest"] = rng.randint(1, SINK_ONCE_LONGEST)
                self.bench["stall_space"] = SINK_STALL_SPACE
                self.bench["stall_count"] = 1
        if rng.random() < 0.25:
            self.bench["axi_ready"] = 1
        self.bench["axi_bdelay"] = rng.choice([0, 5, 40, 40, 100])
        keys = ("commits", "lambda_at", "train_en_at", "rejects", "shadow_busy", "mask_at", "host_writes")
        pauses = (len(self.layout) > 1 or any(key in self.spec for key in keys)
                  or "wait" in self.spec.get("refresh", {}))
        if not pauses and not self.bench.get("stall_longest") and self.reset_run:
            # Kept only when the host program has no pause, see generate.
            kind = rng.choice(["reset", "soft_reset", "disable", "overflow"])
            if "window" in self.spec.get("refresh", {}):
                self.bench["refresh_busy"] = 1
            _, mode, seg = self.layout[0]
            if self.train and "refresh" not in self.spec:
                # The block's skip count decides the state after a restart.
                self.spec["train_skips"] = {"min": 0, "max": max(0, min(4, seg["frames"] // mode.r - 2))}
            # The testbench waits at most about 1,000 clocks for a retired row, and a wait for
            # one could let a refresh end before the reset.
            gap = mode.r * frame_clocks(mode) - mode.k * t_row(mode.n) // 2
            if self.train and "refresh_busy" not in self.bench and gap < 600:
                self.bench["train_busy"] = 1
            self.bench["reset_test"] = {"reset": 1, "soft_reset": 2, "disable": 3, "overflow": 4}[kind]
            if kind == "overflow":
                # Enough output beats arrive in the window to overflow a lane's FIFO.
                self.bench["stall_window"] = 200 * max(mode.p, mode.columns) + rng.randint(200, 800)
                self.bench.pop("stall_pct", None)
                self.spec["sink"] = "full"
                self.bench.pop("refresh_busy", None)
                self.bench.pop("train_busy", None)
            self.notes.append(f"{kind} in mid-traffic")
        if self.paused_reset:
            kind = self.paused_reset
            self.bench["reset_test"] = {"reset": 1, "soft_reset": 2, "disable": 3}[kind]
            self.bench["reset_frame"] = rng.randint(2, RESET_ROOM - 2)
            self.notes.append(f"{kind} after frame {self.bench['reset_frame']}, ahead of the first pause")
        self.notes.append("bench " + " ".join(f"{key}={value}" for key, value in sorted(self.bench.items())))


def draw(rng, version=1):
    scenario = Draw(rng, version)
    scenario.segments()
    scenario.training()
    scenario.refresh()
    scenario.host_commits()
    scenario.commits()
    scenario.mid_jobs()
    scenario.end_jobs()
    scenario.training_jobs()
    scenario.commands()
    scenario.tables()
    scenario.ingress()
    scenario.bench_settings()
    scenario.spec["seed"] = rng.randrange(1 << 30)
    if version >= 2:
        scenario.spec["version"] = version
    return scenario


class RandomScenario(vectors.Scenario):
    """The vector writer's scenario with delay table writes at pauses between refreshes
    (delay_pokes: frame, row, element, value), scans started by SCAN_CTRL.PERIOD (scan_period:
    frame, dirs, sum, base, limit, period), a read of the row count ahead of the last mode (job
    row_base) and weight dumps that a mode command drops (job wdump_dropped)."""

    def __init__(self, spec, cases=vectors.CASES):
        super().__init__(spec, cases)
        self.periodic = spec.get("scan_period")
        self.scheduled = None
        self.period_count = 0  # decided boundaries since the PERIOD write
        if self.periodic:
            scheduled_scans(self)

    def refresh_pauses(self):
        frames = super().refresh_pauses() | {item["frame"] for item in self.spec.get("delay_pokes", [])}
        if self.periodic:
            frames.add(self.periodic["frame"])
        return frames

    def job_steps(self, frame, local):
        for item in self.jobs:
            if item["do"] == "wdump_dropped" and item.get("at", "end") == frame:
                self.weight_dump_dropped(item)
            if item["do"] == "row_base" and item["at"] == frame:
                self.row_base()
        jobs = self.jobs
        self.jobs = [item for item in jobs if item["do"] not in ("wdump_dropped", "row_base")]
        try:
            super().job_steps(frame, local)
        finally:
            self.jobs = jobs

    def weight_dump_dropped(self, item):
        """The dump was aborted by the mode command, so each of its beats may or may not have been
        written, and DUMP_DONE may be set if it ended just before. Only the data of the beats
        written is checked."""
        host = self.host
        if self.model.wdump is not None:
            raise ValueError(f"{item['name']}: the weight dump still runs")
        limit = item.get("limit", vectors.JOB_CLOCKS)
        host.poll(im.JOB_STATUS, 0, im.JOB_WDUMP_BUSY, limit)
        host.op(f"AXIIDLE {limit}", limit)
        host.w(im.IRQ_STATUS, im.IRQ_DUMP_DONE)
        host.memory_check(item["name"])

    def row_base(self):
        """TRAIN_ROW_CNT less the rows of the mode in use, read with training quiet. Rows of
        earlier modes may or may not count, so only the block knows this base."""
        segment = self.model.segments[-1]
        self.settle(segment.mode)
        self.host.op(f"ROWBASE {segment.mode.k * len(segment.trained())}")

    def scheduled_wait(self):
        """Wait for the scan of the boundary just waited for and check its image."""
        host, model = self.host, self.model
        name, self.scheduled = self.scheduled, None
        limit = self.periodic["limit"]
        model.finish_scan()
        host.poll(im.JOB_STATUS, 0, im.JOB_SCAN_BUSY, limit)
        host.r(im.IRQ_STATUS, im.IRQ_SCAN_DONE | im.IRQ_SCAN_ERROR | im.IRQ_AXI_ERROR)
        host.r(im.SCAN_CNT)
        host.w(im.IRQ_STATUS, im.IRQ_SCAN_DONE)
        host.memory_check(name)

    def refresh_steps(self, frame, local, seg, mode):
        super().refresh_steps(frame, local, seg, mode)
        host = self.host
        if self.scheduled is not None:
            self.scheduled_wait()
        if self.periodic and self.periodic["frame"] == frame:
            item = self.periodic
            host.w(im.SCAN_BASE, item["base"])
            host.w(im.SCAN_CTRL, (item["sum"] << 1) | ((item["dirs"] - 1) << 8) | (item.get("period", 1) << 16))
            self.period_count = 0
            host.r(im.SCAN_CTRL)
        for item in self.spec.get("delay_pokes", []):
            if item["frame"] != frame:
                continue
            host.w(im.TBL_SEL, im.TBL_DELAY)
            host.w(im.TBL_ADDR, im.delay_addr(item["row"], item["element"]))
            host.w(im.TBL_DATA, item["value"] & 0xFFFFFF)
            host.w(im.TBL_ADDR, im.delay_addr(item["row"], item["element"]))
            host.r(im.TBL_DATA)


def scheduled_scans(scenario):
    """A scan starts at every PERIOD-th boundary that control decides on, counted from the write
    that set PERIOD."""
    model = scenario.model
    update_boundary = model.update_boundary

    def update_counted(segment, frame, weights):
        count = len(segment.boundaries)
        update_boundary(segment, frame, weights)
        if len(segment.boundaries) == count or segment.boundaries[-1][1] == "prepared":
            return
        if not model.scan_period:
            return
        scenario.period_count += 1
        if scenario.period_count < model.scan_period:
            return
        scenario.period_count = 0
        if model.scan is not None:
            raise ValueError(f"boundary at frame {frame} finds the scheduled scan still running")
        if model.in_flight or model.prepared is not None or not model.active.train:
            raise ValueError(f"boundary at frame {frame} cannot start a scan")
        model.start_scan()
        scenario.scheduled = f"period{len(scenario.host.images)}_{frame}"

    model.update_boundary = update_counted


def watch_banks(model):
    """Refuse a PREPARE that finds valid beams in both banks. The block then copies a frame before
    LAYOUT_READY rises, and the host program polls it while the source is paused."""
    gen = [0] * im.BEAM_MAX
    flip_ready = model.flip_ready
    prepare = model.prepare

    def flip_tracked():
        flipped = flip_ready()
        for beam in range(im.BEAM_MAX):
            gen[beam] ^= flipped >> beam & 1
        return flipped

    def prepare_checked(mode):
        banks = {gen[beam] for beam in range(im.BEAM_MAX) if model.beam_valid[beam]}
        if len(banks) > 1:
            raise ValueError("PREPARE with valid beams in both banks")
        gen[:] = [banks.pop() if banks else 0] * im.BEAM_MAX
        prepare(mode)

    model.flip_ready = flip_tracked
    model.prepare = prepare_checked


def first_pause(lines):
    frames = [int(line.split()[1]) for line in lines if line.startswith("AT ")]
    return min(frames) if frames else None


def generate(seed, out, budget=CLOCK_BUDGET, version=1, reduced=False):
    rng = random.Random(seed)
    refused = []
    if reduced:
        im.use_reduced_build()
    for attempt in range(TRIES):
        candidate = draw(rng, version)
        if reduced:
            candidate.spec["build"] = "reduced"
        if candidate.clocks > budget:
            refused.append(f"{candidate.clocks} clocks")
            continue
        spec = copy.deepcopy(candidate.spec)
        try:
            scenario = RandomScenario(copy.deepcopy(spec))
            watch_banks(scenario.model)
            scenario.run()
        except (ValueError, im.TableError, im.TimingError, NotImplementedError) as error:
            refused.append(f"{type(error).__name__}: {error}")
            continue
        pause = first_pause(scenario.host.lines)
        if "reset_test" in candidate.bench and "reset_frame" not in candidate.bench and pause is not None:
            refused.append("reset in mid-traffic with a paused source")
            continue
        # The first output frame leaves only after SYN_FRAMES input frames, and the reset waits for it.
        if "reset_frame" in candidate.bench and pause is not None \
                and pause <= max(candidate.bench["reset_frame"] + 1, im.SYN_FRAMES):
            refused.append(f"pause at frame {pause} before the reset")
            continue
        clocks = candidate.clocks + 4 * scenario.host.writes
        if clocks > budget:
            refused.append(f"{clocks} clocks with the host program")
            continue
        candidate.clocks = clocks
        spec["bench"] = candidate.bench
        write(scenario, spec, out)
        print(f"RANDOM SEED {seed} version {version} draw {attempt} ({len(refused)} refused), "
              f"about {candidate.clocks} clocks")
        for note in candidate.notes:
            print(f"  {note}")
        return 0
    print(f"RANDOM SEED {seed}: no drawn scenario was accepted in {TRIES} draws")
    for reason in refused[-5:]:
        print(f"  {reason}")
    return 1


def write(scenario, spec, out):
    """Vectors, the scenario with its bench settings, and the settings as meta.txt lines."""
    os.makedirs(out, exist_ok=True)
    scenario.write(out)
    with open(os.path.join(out, "scenario.json"), "w") as handle:
        json.dump(spec, handle, indent=1)
    with open(os.path.join(out, "meta.txt"), "a") as handle:
        for key, value in sorted(spec.get("bench", {}).items()):
            handle.write(f"{key} {value}\n")


def replay(path, out):
    """A scenario drawn earlier, kept in dv/tests/cases so that a generator change leaves it alone."""
    with open(path) as handle:
        spec = json.load(handle)
    if spec.get("build") == "reduced":
        im.use_reduced_build()
    scenario = RandomScenario(copy.deepcopy(spec))
    scenario.run()
    write(scenario, spec, out)
    print(f"RANDOM SCENARIO {os.path.basename(path)}, bench "
          + " ".join(f"{key}={value}" for key, value in sorted(spec.get("bench", {}).items())))
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int)
    parser.add_argument("--replay", help="a scenario.json written by an earlier draw")
    parser.add_argument("--out", required=True)
    parser.add_argument("--budget", type=int, default=CLOCK_BUDGET)
    parser.add_argument("--version", type=int, default=1, choices=range(1, VERSION + 1),
                        help="generator version; seeds of the CI tests keep version 1")
    parser.add_argument("--reduced", action="store_true", help="draw for the IB_REDUCED build")
    args = parser.parse_args()
    if args.replay:
        return replay(args.replay, args.out)
    if args.seed is None:
        parser.error("--seed or --replay is required")
    return generate(args.seed, args.out, args.budget, args.version, args.reduced)


if __name__ == "__main__":
    sys.exit(main())

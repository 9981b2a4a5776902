#!/usr/bin/env python3
import argparse
import json
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import ib_model as im  # noqa: E402
import vectors  # noqa: E402

AHEAD_CLOCKS = 2000
CLEAR_CLOCKS = 4000


class Realign(vectors.Scenario):
    """Two modes and a clear near the change, from a source that runs on through it. Ingress must
    lock on the frame after realign_frame, and rtx<l>.txt holds the output of the mode in use from
    there on."""

    key = None

    def __init__(self, spec, reset=False):
        super().__init__(spec)
        self.clear = spec[self.key]
        self.reset = reset
        if len(self.segments) != 2 or self.training or self.refreshing or self.jobs:
            raise ValueError("a clear near a change has two modes without training, refreshes or jobs")
        if self.faults or "lead" in spec or spec.get("commits"):
            raise ValueError("a clear near a change has no commits, sync faults or lead beats")
        self.first, _, seg = self.segments[1]
        if seg["frames"] < im.SYN_FRAMES + 1:
            raise ValueError("the mode after the change leaves no output after the clear")
        self.ahead = vectors.beam_mask(self.clear["ahead"])
        # A lane ahead has met its limit once its beat has waited longer than the old mode takes
        # to release a snapshot.
        old = self.segments[0][1]
        self.stall = 8 * max(old.p, old.columns)
        self.cleared = None  # the model ahead of rst_n

    def model_clear(self):
        if self.reset:
            self.cleared = self.model
            self.model = self.host.model = im.IbModel(self.cleared.fmt)
            return
        self.model.restart_allowed = True
        self.model.soft_reset()
        self.model.restart_allowed = False
        self.model.write(im.IRQ_STATUS, im.IRQ_SRST_DONE)

    def run(self):
        super().run()
        if self.cleared is not None:
            # Only the model ahead of rst_n has the output that tx<l>.txt must give up to the clear.
            for lane in range(im.LANES):
                self.tx[lane] = [line for mode, y in self.cleared.outputs() if lane < mode.m
                                 for line in vectors.tx_lines(y, lane, mode)]

    def write(self, out):
        super().write(out)
        mode, y = self.model.outputs()[-1]
        counts = []
        for lane in range(im.LANES):
            lines = vectors.tx_lines(y, lane, mode) if lane < mode.m else []
            with open(os.path.join(out, f"rtx{lane}.txt"), "w") as handle:
                handle.write("\n".join(lines) + ("\n" if lines else ""))
            counts.append(len(lines))
        with open(os.path.join(out, "meta.txt"), "a") as handle:
            handle.write(f"realign_frame {self.realign_frame}\n")
            for lane, count in enumerate(counts):
                handle.write(f"rtx{lane}_count {count}\n")
            if self.reset:
                handle.write(f"realign_in_frames {self.model.read(im.IN_FRAME_CNT)[0]}\n")
                handle.write(f"realign_out_frames {self.model.read(im.OUT_FRAME_CNT)[0]}\n")
        return counts


class ModeRealign(Realign):
    """The second mode is prepared at the pause before the last frame of the first. The source
    then runs on, with only the lanes ahead going on into the new mode's first frame. The COMMIT
    is written under traffic, and the clear follows once the held lanes have taken their sync
    beats. After it the host commits new weights for the mode in use, and ingress must lock on
    the next frame."""

    key = "realign_change"

    def __init__(self, spec, reset=False):
        super().__init__(spec, reset)
        if reset:
            raise ValueError("rst_n drops the change that ingress took before it")
        seg = self.segments[1][2]
        if seg.get("prepare_at") != self.first - 1 or seg.get("command"):
            raise ValueError("the second mode is prepared at the frame before its first and committed alone")
        if "lead" not in self.clear and not self.clear.get("late"):
            raise ValueError("the COMMIT comes lead beats ahead of the frame, or late")
        self.realign_frame = self.first

    def commit_mode(self, seg):
        if seg is not self.segments[1][2]:
            super().commit_mode(seg)
            return

        # The source runs on through the change, so the pause before its first frame goes.
        host = self.host
        if host.lines[-1] != f"AT {self.first}":
            raise ValueError(f"no pause to drop before frame {self.first}")
        host.lines.pop()

        command = 2 | (4 if seg.get("swap", True) else 0)
        if self.clear.get("late"):
            host.op(f"AHEAD {self.first} {self.ahead:X} {self.stall}", AHEAD_CLOCKS)
            host.w(im.MODE_CMD, command)
        else:
            host.op(f"AHEAD {self.first} {self.ahead:X} {self.stall} {self.clear['lead']} {command:08X}",
                    AHEAD_CLOCKS)
            if self.model.write(im.MODE_CMD, command):
                raise ValueError("the model refuses the COMMIT")
            host.writes += 1
        host.r(im.MODE_STATUS, 0xF)
        host.op("CLEAR", CLEAR_CLOCKS)

        # Ingress takes the change with the first column, and the clear drops the weight commit
        # before that frame reaches the store, so no beam flips and none stays valid.
        self.model.beam_ready = [0] * im.BEAM_MAX
        self.model.commit_pending = False

    def job_steps(self, frame, local):
        super().job_steps(frame, local)
        if frame == self.first + 1:
            self.after_clear()

    def after_clear(self):
        self.model_clear()
        host = self.host
        mode = self.model.active
        host.r(im.ACTIVE0)
        host.r(im.ACTIVE1)
        host.r(im.STATUS, 0x1F)
        weights = self.segment_weights(mode, self.segments[1][2])
        vectors.load_weights(host, mode, weights)
        host.w(im.WCOMMIT, vectors.beam_mask(weights))
        host.op("RELOCK", 4 * im.frame_clocks(mode) + 2000)


class CommitRealign(Realign):
    """The source stops the lanes that are not ahead in the last frame of the first mode, before
    the given snapshot, and the lanes ahead run on to their limit. The clear comes there, and the
    host then loads the second mode's tables and weights and commits it without a PREPARE before
    ingress locks again."""

    key = "realign_commit"

    def __init__(self, spec, reset=False):
        super().__init__(spec, reset)
        seg = self.segments[1][2]
        if "prepare_at" in seg or seg.get("command") != "commit":
            raise ValueError("the second mode is committed after the clear, without a PREPARE")
        self.realign_frame = self.first - 1

    def mode_change(self, mode, seg, initial):
        if seg is not self.segments[1][2]:
            super().mode_change(mode, seg, initial)
            return

        # The source pauses before the last frame of the old mode instead, and the host program
        # lets it run into that frame.
        host = self.host
        if host.lines[-1] != f"AT {self.first}":
            raise ValueError(f"no pause to move before frame {self.first}")
        host.lines[-1] = f"AT {self.realign_frame}"
        host.op(f"HOLD {self.realign_frame} {self.clear['snapshot']} {self.ahead:X} {self.stall}",
                AHEAD_CLOCKS)
        host.op("CLEAR 0", CLEAR_CLOCKS)
        self.model_clear()

        super().mode_change(mode, seg, initial)
        if self.reset:
            self.model.ctrl = self.cleared.ctrl  # ENABLE, which RELOCK writes
        host.op("RELOCK", 4 * im.frame_clocks(mode) + 2000)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scenario", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--reset", action="store_true", help="the clear is rst_n")
    args = parser.parse_args()
    with open(args.scenario) as handle:
        spec = json.load(handle)
    kind = ModeRealign if ModeRealign.key in spec else CommitRealign
    scenario = kind(spec, args.reset)
    scenario.run()
    counts = scenario.write(args.out)
    ahead = ", ".join(str(lane) for lane in scenario.clear["ahead"])
    print(f"{os.path.basename(args.scenario)}: clear at frame {scenario.realign_frame}, lanes {ahead} ahead, "
          f"rtx beats {' '.join(str(count) for count in counts)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

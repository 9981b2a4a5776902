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


class ModeRealign(vectors.Scenario):
    """Two modes, the second prepared at the pause before the last frame of the first. The source
    then runs on, with only the lanes ahead going on into the new mode's first frame. The COMMIT
    is written under traffic, and the clear follows once the held lanes have taken their sync
    beats. After it the host commits new weights for the mode in use, and ingress must lock on
    the next frame."""

    def __init__(self, spec):
        super().__init__(spec)
        self.clear = spec["realign_change"]
        if len(self.segments) != 2 or self.training or self.refreshing or self.jobs:
            raise ValueError("a clear after a change has two modes without training, refreshes or jobs")
        if self.faults or "lead" in spec or spec.get("commits"):
            raise ValueError("a clear after a change has no commits, sync faults or lead beats")
        self.first, _, seg = self.segments[1]
        if seg.get("prepare_at") != self.first - 1 or seg.get("command"):
            raise ValueError("the second mode is prepared at the frame before its first and committed alone")
        if seg["frames"] < im.SYN_FRAMES + 1:
            raise ValueError("the mode after the change leaves no output after the clear")
        if "lead" not in self.clear and not self.clear.get("late"):
            raise ValueError("the COMMIT comes lead beats ahead of the frame, or late")
        # A lane ahead has met its limit once its beat has waited longer than the old mode takes
        # to release a snapshot.
        old = self.segments[0][1]
        self.stall = 8 * max(old.p, old.columns)

    def commit_mode(self, seg):
        if seg is not self.segments[1][2]:
            super().commit_mode(seg)
            return

        # The source runs on through the change, so the pause before its first frame goes.
        host = self.host
        if host.lines[-1] != f"AT {self.first}":
            raise ValueError(f"no pause to drop before frame {self.first}")
        host.lines.pop()

        mask = vectors.beam_mask(self.clear["ahead"])
        command = 2 | (4 if seg.get("swap", True) else 0)
        if self.clear.get("late"):
            host.op(f"AHEAD {self.first} {mask:X} {self.stall}", AHEAD_CLOCKS)
            host.w(im.MODE_CMD, command)
        else:
            host.op(f"AHEAD {self.first} {mask:X} {self.stall} {self.clear['lead']} {command:08X}",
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
        model, host = self.model, self.host
        model.restart_allowed = True
        model.soft_reset()
        model.restart_allowed = False
        model.write(im.IRQ_STATUS, im.IRQ_SRST_DONE)

        mode = model.active
        host.r(im.ACTIVE0)
        host.r(im.ACTIVE1)
        host.r(im.STATUS, 0x1F)
        weights = self.segment_weights(mode, self.segments[1][2])
        vectors.load_weights(host, mode, weights)
        host.w(im.WCOMMIT, vectors.beam_mask(weights))
        host.op("RELOCK", 4 * im.frame_clocks(mode) + 2000)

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
            handle.write(f"realign_frame {self.first}\n")
            for lane, count in enumerate(counts):
                handle.write(f"rtx{lane}_count {count}\n")
        return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scenario", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    with open(args.scenario) as handle:
        spec = json.load(handle)
    scenario = ModeRealign(spec)
    scenario.run()
    counts = scenario.write(args.out)
    ahead = ", ".join(str(lane) for lane in scenario.clear["ahead"])
    print(f"{os.path.basename(args.scenario)}: clear at frame {scenario.first}, lanes {ahead} ahead, "
          f"rtx beats {' '.join(str(count) for count in counts)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

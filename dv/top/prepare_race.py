#!/usr/bin/env python3
import argparse
import copy
import json
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import ib_model as im  # noqa: E402
import vectors  # noqa: E402

DROPPED = 2  # variant of a host race whose commit no frame carries
RIDES = (0, 1)  # variants whose commit rides the frame of the WCOMMIT, or the one after
IRQ_CLEAR = im.IRQ_COMMIT_DONE | im.IRQ_MODE_DONE


def shifted(items, offset, keys=("frame", "at")):
    out = []
    for item in items:
        item = copy.deepcopy(item)
        for key in keys:
            if isinstance(item.get(key), int):
                item[key] += offset
        out.append(item)
    return out


# HOST COMMIT MET BY A PREPARE
def host_rounds(spec):
    """Segment A of each round carries the race, segment B is entered by its COMMIT and holds the
    later PREPARE under traffic, and a short last segment commits that PREPARE. A first segment
    like B puts the same history ahead of every round, because the clock at which the commit's
    outcome changes also depends on what came before the round."""
    race = spec["prepare_race"]
    template = spec["segments"][0]
    first, last = race["offsets"]
    lead = copy.deepcopy(template)
    lead.update({"frames": race["hold"], "race_role": "W"})
    segments = [lead]
    rounds = []
    frame = lead["frames"]
    for index, offset in enumerate(range(first, last + 1)):
        stage = copy.deepcopy(template)
        stage.update({"swap": False, "race_role": "A"})
        rounds.append({"round": index, "pause": frame + race["at"], "frame": frame + race["at"] + 1,
                       "offset": offset})
        segments.append(stage)
        frame += stage["frames"]
        hold = copy.deepcopy(template)
        hold.update({"frames": race["hold"], "swap": False, "race_role": "B"})
        segments.append(hold)
        frame += hold["frames"]
    tail = copy.deepcopy(template)
    tail.update({"frames": im.SYN_FRAMES + 1, "swap": False, "race_role": "Z"})
    segments.append(tail)
    expanded = {key: value for key, value in spec.items() if key != "prepare_race"}
    expanded["segments"] = segments
    pauses = [race["at"]] + [item["pause"] for item in rounds]
    expanded["jobs"] = [{"do": "wstatus", "at": pause} for pause in pauses]
    return expanded, rounds


class HostRace(vectors.Scenario):
    """A WCOMMIT of beam 0 under traffic, aligned to the sync beat of the frame after the pause,
    then a PREPARE of the mode in use a swept number of clocks later. The model runs one variant
    for every round: the commit rides that frame, rides the next one, or is dropped."""

    def __init__(self, spec, variant):
        expanded, rounds = host_rounds(spec)
        super().__init__(expanded)
        self.race = spec["prepare_race"]
        self.rounds = {item["pause"]: item for item in rounds}
        self.variant = variant
        mode = self.segments[0][1]
        self.frame_clocks = im.frame_clocks(mode)
        self.layout_limit = self.race["layout_frames"] * self.frame_clocks
        self.model_ops = {}  # frame: model-only writes of the variant ahead of that frame

    def model_write(self, addr, data):
        if self.model.write(addr, data) or (addr == im.MODE_CMD and self.model.reason):
            raise ValueError(f"the model refuses the write of {data:08X} to {addr:04X}")

    def job_steps(self, frame, local):
        super().job_steps(frame, local)
        for addr, data in self.model_ops.pop(frame, []):
            self.model_write(addr, data)
        if frame == self.race["at"]:
            self.later_prepare(self.model.active)
        if frame not in self.rounds:
            return
        item = self.rounds[frame]
        host, mode = self.host, self.model.active
        host.poll(im.STATUS, 0, 1, self.poll_bound(mode))
        host.w(im.IRQ_STATUS, IRQ_CLEAR)
        vectors.load_weights(host, mode, {0: vectors.make_weights("random", 0, mode, self.rng)})
        host.w(im.MODE0, mode.mode0())
        host.w(im.MODE1, mode.mode1())
        host.op(f"PRACE {item['round']} {item['frame']} {item['offset']} {self.race['phase']} "
                f"{self.layout_limit} 00000001", self.layout_limit + 4 * self.frame_clocks)
        host.writes += 6
        if self.variant == DROPPED:
            self.model_write(im.WCOMMIT, 1)
            self.model_write(im.MODE_CMD, 1)
        else:
            ride = item["frame"] + self.variant
            self.model_ops.setdefault(ride, []).append((im.WCOMMIT, 1))
            self.model_ops.setdefault(ride + 1, []).append((im.MODE_CMD, 1))

    def mode_change(self, mode, seg, initial):
        if initial:
            super().mode_change(mode, seg, initial)
            return
        host = self.host
        if seg["race_role"] != "B":
            # the PREPARE written under traffic in the segment before
            self.model_write(im.MODE_CMD, 1)
        host.poll(im.STATUS, 0x10, 0x10, self.poll_bound(mode))
        host.w(im.IRQ_STATUS, IRQ_CLEAR)
        weights = self.segment_weights(mode, seg)
        vectors.load_weights(host, mode, weights)
        host.w(im.WCOMMIT, vectors.beam_mask(weights))
        host.w(im.MODE_CMD, 2)
        host.r(im.MODE_STATUS, 0xF)
        if seg["race_role"] == "B":
            self.later_prepare(mode)

    def later_prepare(self, mode):
        """Under traffic: MODE_BUSY low, then a PREPARE of the mode in use with no commit in
        flight, which the model takes at the next mode change."""
        host = self.host
        busy = self.poll_bound(mode)
        host.op("RESUME")
        host.op(f"POLL {im.STATUS:04X} 00000000 00000001 {busy}", busy)
        host.idle(self.race["idle"])
        host.op(f"W {im.MODE_CMD:04X} 00000001")
        host.op(f"R {im.MODE_STATUS:04X} 00000000 0000000F")
        host.op(f"POLL {im.STATUS:04X} 00000010 00000010 {self.layout_limit}", self.layout_limit)
        host.writes += 2


def host_race(spec, out):
    runs = []
    for variant in (*RIDES, DROPPED):
        scenario = HostRace(copy.deepcopy(spec), variant)
        scenario.run()
        runs.append(scenario)
    truth = runs[DROPPED]
    if any(run.host.lines != truth.host.lines for run in runs):
        raise ValueError("the variants give different host programs")
    truth.write(out)

    # The candidates of a round differ only inside its segment A.
    lines = []
    for item in sorted(truth.rounds.values(), key=lambda item: item["round"]):
        index = 2 * item["round"] + 1
        mode = truth.segments[index][1]
        entry = [f"SWITCH {item['round']} {item['frame']} {len(runs)}"]
        for lane in range(min(im.LANES, mode.m)):
            start = truth.beat_offset(index, lane)
            count = truth.model.segments[index].complete_samples()
            streams = [run.tx[lane][start:start + count] for run in runs]
            differ = [beat for beat in range(count) if len({stream[beat] for stream in streams}) > 1]
            if not differ:
                continue
            low, high = differ[0], differ[-1] + 1
            entry.append(f"REGION {lane} {start + low} {high - low}")
            for variant, stream in enumerate(streams):
                path = os.path.join(out, f"sw{item['round']}_{variant}_tx{lane}.txt")
                with open(path, "w") as handle:
                    handle.write("\n".join(stream[low:high]) + "\n")
        if len(entry) == 1:
            raise ValueError(f"round {item['round']}: the candidates give the same output")
        lines += entry
    with open(os.path.join(out, "switch.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    first, last = spec["prepare_race"]["offsets"]
    return f"{len(truth.rounds)} rounds, PREPARE {first} to {last} clocks after WCOMMIT"


# REFRESH COMMIT MET BY A PREPARE
def refresh_rounds(spec):
    """The template segment once per delay and once more. Each later segment is entered by the
    PREPARE written under traffic in the one before, at the pause of that segment's race frame."""
    race = spec["prepare_race"]
    template = spec["segments"][0]
    at = race["at"]
    delays = list(range(race["delays"][0], race["delays"][1] + 1))
    expanded = {key: value for key, value in spec.items() if key not in ("prepare_race", "segments")}
    expanded["segments"] = []
    expanded["train_en_at"] = []
    expanded["jobs"] = []
    refresh = copy.deepcopy(spec["refresh"])
    refresh["wait"] = []
    refresh["period_at"] = []
    refresh["settle_at"] = []
    frame = 0
    for index in range(len(delays) + 1):
        seg = copy.deepcopy(template)
        last = index == len(delays)
        if last:
            seg["frames"] = race["last_frames"]
        if index:
            seg.update({"commit": [], "swap": False,
                        "prepare_live": {"at": frame - template["frames"] + at, "delay": delays[index - 1]}})
            expanded["train_en_at"].append({"frame": frame, "value": 1})
            refresh["period_at"].append({"frame": frame, "value": spec["refresh"]["update_period"]})
        expanded["segments"].append(seg)
        refresh["wait"] += [frame + wait for wait in spec["refresh"]["wait"]]
        refresh["settle_at"] += [frame + settle for settle in spec["refresh"].get("settle_at", [])]
        for item in shifted(spec.get("jobs", []), frame):
            if "name" in item:
                item["name"] = f"{item['name']}_{index}"
            expanded["jobs"].append(item)
        if not last:
            expanded["train_en_at"] += shifted(spec.get("train_en_at", []), frame)
            refresh["period_at"] += shifted(spec["refresh"].get("period_at", []), frame)
        frame += seg["frames"]
    expanded["refresh"] = refresh
    return expanded, delays


class RefreshRace(vectors.Scenario):
    """The PREPARE of prepare_live written a swept number of clocks after REFRESH_DONE, with
    LAYOUT_READY polled under traffic right after it."""

    def __init__(self, spec):
        expanded, self.delays = refresh_rounds(spec)
        super().__init__(expanded)
        mode = self.segments[0][1]
        self.layout_limit = spec["prepare_race"]["layout_frames"] * im.frame_clocks(mode)

    def live_prepare(self, item):
        host = self.host
        done = f"{im.IRQ_REFRESH_DONE:08X}"
        host.op("RESUME")
        host.op(f"POLL {im.IRQ_STATUS:04X} {done} {done} {vectors.REFRESH_CLOCKS}", vectors.REFRESH_CLOCKS)
        host.idle(item["delay"])
        host.op(f"W {im.MODE_CMD:04X} 00000001")
        host.op(f"R {im.MODE_STATUS:04X} 00000000 0000000F")
        host.op(f"POLL {im.STATUS:04X} 00000010 00000010 {self.layout_limit}", self.layout_limit)
        host.op(f"SHOW {im.WSTATUS:04X}")
        host.op(f"W {im.IRQ_STATUS:04X} {done}")
        host.writes += 5


def refresh_race(spec, out):
    scenario = RefreshRace(spec)
    scenario.run()
    scenario.write(out)
    return f"{len(scenario.delays)} rounds, PREPARE {scenario.delays[0]} to {scenario.delays[-1]} clocks after REFRESH_DONE"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scenario", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    with open(args.scenario) as handle:
        spec = json.load(handle)
    os.makedirs(args.out, exist_ok=True)
    if spec["prepare_race"]["kind"] == "host":
        summary = host_race(spec, args.out)
    else:
        summary = refresh_race(spec, args.out)
    print(f"{os.path.basename(args.scenario)}: {summary}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ib_model as im  # noqa: E402
import proto  # noqa: E402
from ib_model import Mode  # noqa: E402

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
UNITY = 1 << 14


# STIMULUS
def make_signal(spec, samples, elements, rng):
    kind = spec.get("kind", "noise")
    x = np.zeros((samples, elements), dtype=complex)
    if kind in ("noise", "mix"):
        rms = spec.get("rms", 0.2)
        x += rms * (rng.standard_normal((samples, elements))
                    + 1j * rng.standard_normal((samples, elements)))
    for tone in spec.get("tones", []):
        phase = np.pi * np.sin(np.radians(tone.get("angle", 0.0))) * np.arange(elements)
        t = np.arange(samples)[:, None]
        x += tone["amp"] * np.exp(1j * (2 * np.pi * tone["freq"] * t + phase[None, :]))
    if kind == "ramp":
        t = np.arange(samples)[:, None] + 64 * np.arange(elements)[None, :]
        x = ((t % 509) - 254) / 256.0 * 0.9 + 1j * (((t * 7) % 251) - 125) / 128.0 * 0.9
    scaled = x * (1 << 15)
    re = np.clip(np.round(scaled.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(scaled.imag), -32768, 32767).astype(np.int64)
    return np.stack([re, im], axis=-1)


def make_cal(kind, mode, rng):
    cal = np.zeros((mode.k, mode.n, 2), dtype=np.int64)
    if kind == "unity":
        cal[..., 0] = UNITY
        return cal
    gain = 1 + 0.1 * rng.uniform(-1, 1, (mode.k, mode.n))
    phase = np.radians(30) * rng.uniform(-1, 1, (mode.k, mode.n))
    value = UNITY * gain * np.exp(1j * phase)
    cal[..., 0] = np.round(value.real)
    cal[..., 1] = np.round(value.imag)
    return cal


def make_weights(kind, beam, mode, rng):
    if isinstance(kind, list):
        kind = kind[beam % len(kind)]
    w = np.zeros((mode.k, mode.n, 2), dtype=np.int64)
    if kind == "unity":
        w[:, beam % mode.n, 0] = UNITY
    elif kind == "loud":
        w[...] = rng.choice([-1, 1], size=w.shape) * (2 * UNITY - 1 - rng.integers(0, 512, size=w.shape))
    elif kind == "random":
        limit = int(1.5 * UNITY / mode.n)
        w[...] = rng.integers(-limit, limit + 1, size=w.shape)
    elif kind == "steer":
        angle = np.radians(-60 + 120 * beam / max(1, mode.m - 1)) if mode.m > 1 else 0.0
        phase = np.pi * np.sin(angle) * np.arange(mode.n)
        value = UNITY / mode.n * np.exp(1j * phase)
        w[:, :, 0] = np.round(value.real)[None, :]
        w[:, :, 1] = np.round(value.imag)[None, :]
    else:
        raise ValueError(f"weight kind {kind}")
    return w


def pack(value):
    return (int(value[0]) & 0xFFFF) | ((int(value[1]) & 0xFFFF) << 16)


# HOST PROGRAM
class Host:
    def __init__(self, model):
        self.model = model
        self.lines = []
        self.writes = 0
        self.poll_cycles = 0

    def w(self, addr, data):
        err = self.model.write(addr, data)
        self.lines.append(f"{'WE' if err else 'W'} {addr:04X} {data & 0xFFFFFFFF:08X}")
        self.writes += 1

    def r(self, addr, mask=0xFFFFFFFF):
        data, err = self.model.read(addr)
        if err:
            raise ValueError(f"read of {addr:04X} answers PSLVERR")
        self.lines.append(f"R {addr:04X} {data & mask:08X} {mask:08X}")
        self.writes += 1
        return data

    def poll(self, addr, data, mask, cycles):
        value, _ = self.model.read(addr)
        if value & mask != data:
            raise ValueError(f"poll of {addr:04X} can never end: model has {value:08X}")
        self.lines.append(f"POLL {addr:04X} {data:08X} {mask:08X} {cycles}")
        self.poll_cycles += cycles

    def at(self, frame):
        self.lines.append(f"AT {frame}")

    def end(self):
        self.lines.append("END")


def load_tables(host, mode, h, g, cal):
    for table, coef in ((im.TBL_AFB, h), (im.TBL_SFB, g)):
        host.w(im.TBL_SEL, table)
        host.w(im.TBL_ADDR, 0)
        for value in coef:
            host.w(im.TBL_DATA, int(value) & 0xFFFF)
    host.w(im.TBL_SEL, im.TBL_CAL)
    for bin_index in range(mode.k):
        host.w(im.TBL_ADDR, bin_index << 4)
        for element in range(mode.n):
            host.w(im.TBL_DATA, pack(cal[bin_index, element]))


def load_weights(host, mode, weights):
    host.w(im.TBL_SEL, im.TBL_WEIGHT)
    for beam, table in sorted(weights.items()):
        for bin_index in range(mode.k):
            host.w(im.TBL_ADDR, (beam << 11) | (bin_index << 4))
            for element in range(mode.n):
                host.w(im.TBL_DATA, pack(table[bin_index, element]))


def beam_mask(beams):
    mask = 0
    for beam in beams:
        mask |= 1 << beam
    return mask


# SCENARIO
class Scenario:
    def __init__(self, spec, cases=CASES):
        self.spec = spec
        self.cases = cases
        self.rng = np.random.default_rng(spec.get("seed", 1))
        self.model = im.IbModel()
        self.host = Host(self.model)
        self.segments = []
        first = 0
        for index, seg in enumerate(spec["segments"]):
            mode = Mode(n=seg["n"], klog=int(seg["k"]).bit_length() - 1, m=seg["m"], p=seg["p"],
                        r=seg.get("r", 1), train=seg.get("train", 0))
            if im.legality(mode):
                raise ValueError(f"segment {index} mode is illegal, rule {im.legality(mode)}")
            if index + 1 < len(spec["segments"]) and seg["frames"] < im.SYN_FRAMES:
                raise ValueError(f"segment {index} ends before its first output sample")
            self.segments.append((first, mode, seg))
            first += seg["frames"]
        self.frames = first
        self.faults = {}
        for fault in spec.get("sync_faults", []):
            key = (fault["frame"], fault.get("snapshot", 0), fault.get("column", 0))
            self.faults.setdefault(key, set()).update(fault["lanes"])

    def poll_bound(self, mode):
        return 16 * mode.k * max(mode.p, mode.columns) + 4000

    def segment_tables(self, mode, seg):
        h, g = proto.load(self.cases, mode.k)
        cal = make_cal(seg.get("cal", "unity"), mode, self.rng)
        return h, g, cal

    def segment_weights(self, mode, seg):
        beams = seg.get("commit", list(range(mode.m)))
        kind = seg.get("weights", "unity")
        return {beam: make_weights(kind, beam, mode, self.rng) for beam in beams}

    def mode_change(self, mode, seg, initial):
        host = self.host
        swap = seg.get("swap", True)
        if not initial:
            host.poll(im.STATUS, 0, 1, self.poll_bound(mode))
        if swap:
            load_tables(host, mode, *self.segment_tables(mode, seg))
        host.w(im.MODE0, mode.mode0())
        host.w(im.MODE1, mode.mode1())
        host.w(im.MODE_CMD, 1)
        host.r(im.MODE_STATUS, 0xF)
        host.poll(im.STATUS, 0x10, 0x10, self.poll_bound(mode))
        weights = self.segment_weights(mode, seg)
        if weights:
            load_weights(host, mode, weights)
            host.w(im.WCOMMIT, beam_mask(weights))
        if initial:
            self.bad_writes()
        host.w(im.MODE_CMD, 2 | (4 if swap else 0))
        host.r(im.MODE_STATUS, 0xF)

    def illegal_checks(self):
        host = self.host
        for check in self.spec.get("illegal", []):
            mode = Mode(n=check["n"], klog=check["klog"], m=check["m"], p=check["p"],
                        r=check.get("r", 1), train=check.get("train", 0))
            host.w(im.MODE0, mode.mode0())
            host.w(im.MODE1, mode.mode1())
            host.w(im.MODE_CMD, check.get("cmd", 1))
            got = host.r(im.MODE_STATUS, 0xF)
            if got != check["code"]:
                raise ValueError(f"illegal check {check}: model gives {got}")
            if got == 0:
                host.w(im.CTRL, 2)
                host.poll(im.CTRL, 0, 2, 1000)

    def bad_writes(self):
        host = self.host
        for item in self.spec.get("bad_writes", []):
            host.w(im.TBL_SEL, im.TBL_WEIGHT)
            host.w(im.TBL_ADDR, (item["beam"] << 11) | (item["bin"] << 4) | item["element"])
            host.w(im.TBL_DATA, 0x00001000)

    def shadow_busy(self, frame):
        host = self.host
        if frame not in self.spec.get("shadow_busy", []):
            return
        for table in (im.TBL_AFB, im.TBL_SFB, im.TBL_CAL):
            host.w(im.TBL_SEL, table)
            host.w(im.TBL_ADDR, 0)
            host.w(im.TBL_DATA, 0x00000123)

    def readback(self):
        host = self.host
        mode = self.segments[-2][1]
        for table in (im.TBL_AFB, im.TBL_SFB):
            host.w(im.TBL_SEL, table)
            host.w(im.TBL_ADDR, 4 * mode.k - 2)
            for _ in range(4):
                host.r(im.TBL_DATA, 0xFFFF)
        host.w(im.TBL_SEL, im.TBL_CAL)
        host.w(im.TBL_ADDR, (mode.k - 1) << 4)
        for _ in range(mode.n):
            host.r(im.TBL_DATA)
        host.w(im.TBL_SEL, im.TBL_WEIGHT)
        host.w(im.TBL_ADDR, 0)
        host.r(im.TBL_DATA)

    def frame_commit(self, frame, mode, commit):
        host = self.host
        beams = commit["beams"]
        host.poll(im.WSTATUS, 0, beam_mask(beams), self.poll_bound(mode))
        kind = commit.get("weights", "random")
        load_weights(host, mode, {beam: make_weights(kind, beam, mode, self.rng) for beam in beams})
        host.w(im.WCOMMIT, beam_mask(beams))

    def frame_rejects(self, frame):
        host = self.host
        for check in self.spec.get("rejects", []):
            if check["frame"] != frame:
                continue
            mode = Mode(n=check["n"], klog=check["klog"], m=check["m"], p=check["p"])
            host.w(im.MODE0, mode.mode0())
            host.w(im.MODE1, mode.mode1())
            host.w(im.MODE_CMD, check.get("cmd", 2))
            got = host.r(im.MODE_STATUS, 0xF)
            if got != check["code"]:
                raise ValueError(f"reject check {check}: model gives {got}")

    def tuser_of(self, frame, mode):
        tuser = np.zeros((mode.hop, mode.columns, im.LANES), dtype=np.int64)
        tuser[0, 0, :] = 1
        for (fault_frame, snapshot, column), lanes in self.faults.items():
            if fault_frame == frame:
                for lane in lanes:
                    if column * 4 + lane >= mode.n:
                        raise ValueError(f"sync fault on an empty slot: frame {frame}")
                    tuser[snapshot, column, lane] ^= 1
        return tuser

    def run(self):
        host = self.host
        rx = [[] for _ in range(im.LANES)]
        host.r(im.ID)
        self.illegal_checks()

        # lanes ahead of the first sync
        first_mode = self.segments[0][1]
        lead = self.spec.get("lead", [0] * im.LANES)
        for lane in range(min(im.LANES, first_mode.n)):
            for _ in range(lead[lane]):
                rx[lane].append(f"0 {int(self.rng.integers(0, 1 << 32)):08X}")

        commits = {commit["frame"]: commit for commit in self.spec.get("commits", [])}
        paused = set(commits) | set(self.spec.get("shadow_busy", []))
        paused |= {check["frame"] for check in self.spec.get("rejects", [])}
        paused |= {first for first, _, _ in self.segments[1:]}
        frame = 0
        for index, (first, mode, seg) in enumerate(self.segments):
            samples = make_signal(seg.get("signal", {}), seg["frames"] * mode.hop, mode.n, self.rng)
            for local in range(seg["frames"]):
                if frame == 0:
                    self.mode_change(mode, seg, True)
                    host.w(im.CTRL, 1)
                if frame in paused:
                    host.at(frame)
                if local == 0 and index > 0:
                    self.mode_change(mode, seg, False)
                if frame in commits:
                    self.frame_commit(frame, mode, commits[frame])
                self.frame_rejects(frame)
                self.shadow_busy(frame)

                block = samples[local * mode.hop:(local + 1) * mode.hop]
                tuser = self.tuser_of(frame, mode)
                self.model.frame(block, tuser)
                for lane in range(im.LANES):
                    rx[lane].append(f"F {frame}")
                for snapshot in range(mode.hop):
                    for column in range(mode.columns):
                        for lane in range(im.LANES):
                            element = 4 * column + lane
                            if element < mode.n:
                                rx[lane].append(f"{tuser[snapshot, column, lane]} "
                                                f"{pack(block[snapshot, element]):08X}")
                frame += 1

        # expected output
        tx = [[] for _ in range(im.LANES)]
        for mode, y in self.model.outputs():
            for lane in range(min(im.LANES, mode.m)):
                keep = 0x0F | (0xF0 if lane + 4 < mode.m else 0)
                for n in range(y.shape[0]):
                    low = pack(y[n, lane])
                    high = pack(y[n, lane + 4]) if lane + 4 < mode.m else 0
                    tx[lane].append(f"{int(n % mode.hop == 0)} {keep:02X} {(high << 32) | low:016X}")

        # final checks
        host.end()
        host.r(im.STATUS, 0x10B)
        host.r(im.MODE_STATUS, 0xF)
        host.r(im.ACTIVE0)
        host.r(im.ACTIVE1)
        host.r(im.WSTATUS, 0xFFFF)
        host.r(im.IRQ_STATUS, 0x2F)
        errors = host.r(im.SYNC_ERR_CNT)
        if errors != self.spec.get("sync_errors", 0):
            raise ValueError(f"model counts {errors} sync errors")
        host.r(im.IN_FRAME_CNT)
        host.r(im.OUT_FRAME_CNT)
        for lane in range(im.LANES):
            host.r(im.DROP_CNT + 4 * lane)
        if self.spec.get("readback"):
            self.readback()
        self.rx, self.tx = rx, tx

    def cycles_max(self):
        clocks = 0
        for first, mode, seg in self.segments:
            clocks += seg["frames"] * mode.hop * max(mode.p, mode.columns)
        return 8 * clocks + 40 * self.host.writes + self.host.poll_cycles + 20000

    def write(self, out):
        os.makedirs(out, exist_ok=True)
        with open(os.path.join(out, "host.txt"), "w") as handle:
            handle.write("\n".join(self.host.lines) + "\n")
        for lane in range(im.LANES):
            with open(os.path.join(out, f"rx{lane}.txt"), "w") as handle:
                handle.write("\n".join(self.rx[lane]) + ("\n" if self.rx[lane] else ""))
            with open(os.path.join(out, f"tx{lane}.txt"), "w") as handle:
                handle.write("\n".join(self.tx[lane]) + ("\n" if self.tx[lane] else ""))
        with open(os.path.join(out, "meta.txt"), "w") as handle:
            handle.write(f"frames {self.frames}\n")
            handle.write(f"cycles_max {self.cycles_max()}\n")
            for lane in range(im.LANES):
                handle.write(f"tx{lane}_count {len(self.tx[lane])}\n")
            for lane in range(im.LANES):
                beats = sum(1 for line in self.rx[lane] if not line.startswith("F"))
                handle.write(f"rx{lane}_count {beats}\n")
            handle.write(f"sink {self.spec.get('sink', 'full')}\n")
            handle.write(f"segments {len(self.segments)}\n")
            for index, (first, mode, seg) in enumerate(self.segments):
                handle.write(f"segment{index} {first} {mode.n} {mode.k} {mode.m} {mode.p}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scenario", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    with open(args.scenario) as handle:
        spec = json.load(handle)
    scenario = Scenario(spec)
    scenario.run()
    scenario.write(args.out)
    counts = " ".join(str(len(lane)) for lane in scenario.tx)
    print(f"{os.path.basename(args.scenario)}: {scenario.frames} frames, tx beats {counts}")


if __name__ == "__main__":
    main()

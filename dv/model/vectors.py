#!/usr/bin/env python3
import argparse
import copy
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import fixed  # noqa: E402
import ib_model as im  # noqa: E402
import proto  # noqa: E402
import reference  # noqa: E402
import sgr  # noqa: E402
from test_sgr import row_bound  # noqa: E402
from ib_model import Mode  # noqa: E402

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
UNITY = 1 << 14
DRAIN_CLOCKS = 2000  # a paused frame has left calibration by then
VARIANTS_MAX = 6


# STIMULUS
def make_signal(spec, samples, elements, rng, hop=1):
    kind = spec.get("kind", "noise")
    x = np.zeros((samples, elements), dtype=complex)
    if kind in ("noise", "mix"):
        rms = spec.get("rms", 0.2)
        x += rms * (rng.standard_normal((samples, elements))
                    + 1j * rng.standard_normal((samples, elements)))
    if spec.get("common"):
        shared = spec["common"] * (rng.standard_normal(samples) + 1j * rng.standard_normal(samples))
        x += shared[:, None]
    for tone in spec.get("tones", []):
        phase = np.pi * np.sin(np.radians(tone.get("angle", 0.0))) * np.arange(elements)
        t = np.arange(samples)[:, None]
        wave = tone["amp"] * np.exp(1j * (2 * np.pi * tone["freq"] * t + phase[None, :]))
        x += np.where(t >= tone.get("start", 0) * hop, wave, 0)
    if kind == "ramp":
        t = np.arange(samples)[:, None] + 64 * np.arange(elements)[None, :]
        x = ((t % 509) - 254) / 256.0 * 0.9 + 1j * (((t * 7) % 251) - 125) / 128.0 * 0.9
    scaled = x * (1 << 15)
    re = np.clip(np.round(scaled.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(scaled.imag), -32768, 32767).astype(np.int64)
    return np.stack([re, im], axis=-1)


def make_cal(kind, mode, rng, settings=()):
    cal = np.zeros((mode.k, mode.n, 2), dtype=np.int64)
    if kind == "unity":
        cal[..., 0] = UNITY
    else:
        gain = 1 + 0.1 * rng.uniform(-1, 1, (mode.k, mode.n))
        phase = np.radians(30) * rng.uniform(-1, 1, (mode.k, mode.n))
        value = UNITY * gain * np.exp(1j * phase)
        cal[..., 0] = np.round(value.real)
        cal[..., 1] = np.round(value.imag)
    for item in settings:
        bins = item.get("bins", range(mode.k))
        elements = item.get("elements", range(mode.n))
        for bin_index in bins:
            for element in elements:
                cal[bin_index, element] = item["value"]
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

    def r_error(self, addr):
        data, err = self.model.read(addr)
        if not err or data:
            raise ValueError(f"read of {addr:04X} was meant to answer PSLVERR with zero data")
        self.lines.append(f"RE {addr:04X}")
        self.writes += 1

    def r_range(self, addr, low, high):
        data, _ = self.model.read(addr)
        if not low <= data <= high:
            raise ValueError(f"read of {addr:04X}: model has {data}, outside {low} to {high}")
        self.lines.append(f"RR {addr:04X} {low:08X} {high:08X}")
        self.writes += 1

    def poll(self, addr, data, mask, cycles):
        value, _ = self.model.read(addr)
        if value & mask != data:
            raise ValueError(f"poll of {addr:04X} can never end: model has {value:08X}")
        self.lines.append(f"POLL {addr:04X} {data:08X} {mask:08X} {cycles}")
        self.poll_cycles += cycles

    def poll_at_least(self, addr, value, cycles):
        data, _ = self.model.read(addr)
        if data < value:
            raise ValueError(f"poll of {addr:04X} for {value} can never end: model has {data}")
        self.lines.append(f"POLLGE {addr:04X} {value:08X} {cycles}")
        self.poll_cycles += cycles

    def idle(self, cycles):
        self.lines.append(f"IDLE {cycles}")
        self.poll_cycles += cycles

    def time(self, slot):
        self.lines.append(f"TIME {slot}")

    def at(self, frame):
        self.lines.append(f"AT {frame}")

    def end(self):
        self.lines.append("END")


def merge_variants(variants):
    """One host program from several that differ only in read data, one per skip count."""
    merged = []
    for lines in zip(*variants):
        if all(line == lines[0] for line in lines):
            merged.append(lines[0])
            continue
        words = [line.split() for line in lines]
        if any(word[:2] != words[0][:2] for word in words):
            raise ValueError(f"skip variants differ beyond read data: {lines}")
        if words[0][0] == "RR":
            low = min(int(word[2], 16) for word in words)
            high = max(int(word[3], 16) for word in words)
            merged.append(f"RR {words[0][1]} {low:08X} {high:08X}")
        elif words[0][0] == "R" and all(word[3] == words[0][3] for word in words):
            merged.append(" ".join(["RV", words[0][1], words[0][3]] + [word[2] for word in words]))
        else:
            raise ValueError(f"skip variants differ beyond read data: {lines}")
    return merged


def load_tables(host, mode, h, g, cal):
    for table, coef in ((im.TBL_AFB, h), (im.TBL_SFB, g)):
        host.w(im.TBL_SEL, table)
        host.w(im.TBL_ADDR, 0)
        for value in coef:
            host.w(im.TBL_DATA, int(value) & 0xFFFF)
    host.w(im.TBL_SEL, im.TBL_CAL)
    for bin_index in range(mode.k):
        host.w(im.TBL_ADDR, im.entry_addr(0, bin_index, 0))
        for element in range(mode.n):
            host.w(im.TBL_DATA, pack(cal[bin_index, element]))


def load_weights(host, mode, weights):
    host.w(im.TBL_SEL, im.TBL_WEIGHT)
    for beam, table in sorted(weights.items()):
        for bin_index in range(mode.k):
            host.w(im.TBL_ADDR, im.entry_addr(beam, bin_index, 0))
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

        # training steps by frame
        self.training = any(mode.train for _, mode, _ in self.segments)
        self.train_en = int(spec.get("train_en", self.training))
        self.train_en_at = {item["frame"]: item["value"] for item in spec.get("train_en_at", [])}
        self.lambda_at = {item["frame"]: item["value"] for item in spec.get("lambda_at", [])}
        self.state_reads = {item["frame"]: item for item in spec.get("state_reads", [])}
        self.busy_reads = {item["frame"]: item for item in spec.get("busy_reads", [])}
        self.rates = {item["frame"]: item for item in spec.get("row_rate", [])}

    def poll_bound(self, mode):
        return 16 * mode.k * max(mode.p, mode.columns) + 4000

    def train_bound(self, mode):
        return 4 * mode.k * (mode.n + 9) + 8000

    def segment_tables(self, mode, seg):
        h, g = proto.load(self.cases, mode.k)
        cal = make_cal(seg.get("cal", "unity"), mode, self.rng, seg.get("cal_set", []))
        return h, g, cal

    def segment_weights(self, mode, seg):
        beams = seg.get("commit", list(range(mode.m)))
        kind = seg.get("weights", "unity")
        return {beam: make_weights(kind, beam, mode, self.rng) for beam in beams}

    def mode_change(self, mode, seg, initial):
        self.prepare_mode(mode, seg, initial)
        self.commit_mode(seg)

    def prepare_mode(self, mode, seg, initial):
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
        if seg.get("shadow_locked"):
            host.w(im.MODE0, mode.mode0() ^ 0x1)
            host.w(im.MODE1, mode.mode1() ^ 0x1)
            host.r(im.MODE0)
            host.r(im.MODE1)
        host.poll(im.STATUS, 0x10, 0x10, self.poll_bound(mode))
        weights = self.segment_weights(mode, seg)
        if weights:
            load_weights(host, mode, weights)
            host.w(im.WCOMMIT, beam_mask(weights))
        if initial:
            self.bad_writes()

    def commit_mode(self, seg):
        self.host.w(im.MODE_CMD, 2 | (4 if seg.get("swap", True) else 0))
        self.host.r(im.MODE_STATUS, 0xF)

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
            host.w(im.TBL_ADDR, im.entry_addr(item["beam"], item["bin"], item["element"]))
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
        host.w(im.TBL_ADDR, im.entry_addr(0, mode.k - 1, 0))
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

    # TRAINING STEPS
    @staticmethod
    def store_mode(model):
        segment = model.store_segment()
        return segment.mode if segment is not None else None

    def settle(self, mode):
        host = self.host
        host.idle(DRAIN_CLOCKS)
        host.poll(im.STATUS, 0, im.STATUS_TRAIN_BUSY, self.train_bound(mode))

    def quiet(self, mode):
        self.host.w(im.CTRL, im.CTRL_ENABLE)
        self.host.poll(im.STATUS, 0, im.STATUS_TRAIN_BUSY, self.train_bound(mode))

    def read_state(self, item, host=None):
        host = host or self.host
        mode = self.store_mode(host.model)
        if mode is None:
            raise ValueError("state read before any row was trained")
        columns = im.ELEM_MAX if item.get("full") else mode.n
        host.w(im.TBL_SEL, im.TBL_STATE)
        for bin_index in item["bins"]:
            for row in range(im.ELEM_MAX if item.get("full") else mode.n):
                host.w(im.TBL_ADDR, im.state_addr(bin_index, row, 0))
                for _ in range(4 * columns):
                    host.r(im.TBL_DATA)
        if item.get("probe"):
            probes = [(0, 0, mode.n), (0, mode.n, 0), (0, mode.n, mode.n), (mode.k, 0, 0), (mode.k, 1, 0)]
            for bin_index, row, column in probes:
                if bin_index < im.K_MAX and row < im.ELEM_MAX and column < im.ELEM_MAX:
                    host.w(im.TBL_ADDR, im.state_addr(bin_index, row, column))
                    for _ in range(4):
                        host.r(im.TBL_DATA)
            host.w(im.TBL_DATA, 0)

    def selected_last(self, frame):
        segment = self.model.segments[-1]
        if not segment.selected or segment.selected[-1][0] != segment.frames - 1:
            raise ValueError(f"frame {frame - 1} before the pause at {frame} is not selected")
        return segment.mode

    def busy_read(self, frame):
        host, model = self.host, self.model
        mode = self.selected_last(frame)
        host.w(im.TBL_SEL, im.TBL_STATE)
        host.w(im.TBL_ADDR, 0)
        host.poll_at_least(im.TRAIN_ROW_CNT, model.rows_total() - mode.k // 2, self.train_bound(mode))
        model.array_busy = True
        host.r(im.STATUS, im.STATUS_TRAIN_BUSY)
        host.r_error(im.TBL_DATA)
        model.array_busy = False
        host.w(im.TBL_DATA, 0)

    def row_rate(self, frame):
        mode = self.selected_last(frame)
        target = self.model.rows_total()
        t_row = (mode.n + 9) // 2
        self.host.lines.append(f"ROWRATE {target} {mode.k} {self.train_bound(mode)} {t_row}")

    def train_steps(self, frame, mode):
        host = self.host
        if frame in self.busy_reads:
            self.busy_read(frame)
        if frame in self.rates:
            self.row_rate(frame)
        changes = frame in self.state_reads or frame in self.lambda_at or frame in self.train_en_at
        if changes:
            self.settle(mode)
        if frame in self.state_reads:
            self.read_state(self.state_reads[frame])
        if frame in self.lambda_at:
            host.w(im.LAMBDA, self.lambda_at[frame])
        if frame in self.train_en_at:
            self.train_en = self.train_en_at[frame]
            host.w(im.CTRL, self.ctrl_value())

    def ctrl_value(self):
        return im.CTRL_ENABLE | (im.CTRL_TRAIN_EN if self.train_en else 0)

    def train_reads(self, host):
        """Closing reads of training registers and state, on one skip variant of the model."""
        model = host.model
        host.r(im.LAMBDA)
        host.r(im.TRAIN_SKIP_CNT)
        low, high = model.rows_range()
        if low == high:
            host.r(im.TRAIN_ROW_CNT)
        else:
            host.r_range(im.TRAIN_ROW_CNT, low, high)
        host.r(im.IRQ_STATUS, im.IRQ_TRAIN_SKIP)
        if "state_readback" in self.spec:
            self.read_state(self.spec["state_readback"], host)

    def float_reference(self):
        """Per checked bin: the float64 factor U^H D U of the trained rows and the accumulated
        bound on the stored factor's distance from it, both in LSBs of 2^-36."""
        segment = self.model.store_segment()
        frames = segment.trained()
        lam = frames[0][1]
        if any(value != lam for _, value in frames):
            raise ValueError("the float64 check needs one LAMBDA for the whole run")
        x = np.concatenate(segment.inputs, axis=0)
        spectrum = fixed.front(x, frames[-1][0] + 1, segment.h, segment.cal)
        n, k = segment.mode.n, segment.mode.k
        checks = []
        for bin_index in self.spec["float_check"]["bins"]:
            if bin_index not in self.spec.get("state_readback", {}).get("bins", []):
                raise ValueError(f"bin {bin_index} is checked against float64 but never read")
            state = sgr.TrainState(n, k)
            rows = []
            bound = 0.0
            for frame, _ in frames:
                row = [tuple(int(part) for part in spectrum[frame, element, bin_index])
                       for element in range(n)]
                before = (list(state.d[bin_index]), [list(line) for line in state.u[bin_index]])
                shift, _ = state.train_row(bin_index, row, lam)
                after = state.factor(bin_index)
                step = row_bound(before, after, shift, row, lam)
                step += 2.0 ** -40 * np.linalg.norm(state.covariance(bin_index))
                bound = lam / 65536 * bound + step
                rows.append([complex(*value) for value in row])
            d, u = reference.weighted_factor(rows, lam / 65536)
            checks.append((bin_index, n, bound, (u.conj().T * d) @ u))
        return checks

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
        paused |= set(self.train_en_at) | set(self.lambda_at) | set(self.state_reads)
        paused |= set(self.busy_reads) | set(self.rates)
        prepares = {seg["prepare_at"]: index for index, (_, _, seg) in enumerate(self.segments)
                    if "prepare_at" in seg}
        paused |= set(prepares)
        frame = 0
        for index, (first, mode, seg) in enumerate(self.segments):
            samples = make_signal(seg.get("signal", {}), seg["frames"] * mode.hop, mode.n, self.rng,
                                  mode.hop)
            for local in range(seg["frames"]):
                if frame == 0:
                    self.mode_change(mode, seg, True)
                    if "lambda" in self.spec:
                        host.w(im.LAMBDA, self.spec["lambda"])
                    host.w(im.CTRL, self.ctrl_value())
                    if self.rates:
                        host.time(0)
                if frame in paused:
                    host.at(frame)
                if frame > 0:
                    self.train_steps(frame, self.segments[index - 1 if local == 0 else index][1])
                if local == 0 and index > 0:
                    self.model.set_skips(self.segments[index - 1][2].get("skips", 0))
                    if "prepare_at" in seg:
                        self.commit_mode(seg)
                    else:
                        self.mode_change(mode, seg, False)
                if frame in prepares:
                    if prepares[frame] != index + 1 or local == 0:
                        raise ValueError(f"mode {prepares[frame]} is prepared at frame {frame}, "
                                         "which is not inside the mode before it")
                    _, next_mode, next_seg = self.segments[index + 1]
                    self.prepare_mode(next_mode, next_seg, False)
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
        skip_range = self.spec.get("train_skips")
        if self.training:
            self.quiet(self.segments[-1][1])
            if skip_range is None:
                self.model.set_skips(self.segments[-1][2].get("skips", 0))
            else:
                host.lines.append(f"SKIPS {skip_range['min']} {skip_range['max']}")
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
        if self.training:
            self.closing_train_reads(skip_range)
        self.floats = []
        if "float_check" in self.spec:
            self.floats = self.float_reference()
            host.lines.append("FCHECK")
        self.rx, self.tx = rx, tx

    def closing_train_reads(self, skip_range):
        host = self.host
        if skip_range is None:
            self.train_reads(host)
        else:
            counts = range(skip_range["min"], skip_range["max"] + 1)
            if len(counts) > VARIANTS_MAX:
                raise ValueError(f"at most {VARIANTS_MAX} skip counts can be replayed")
            variants = []
            for count in counts:
                other = Host(copy.deepcopy(self.model))
                other.model.set_skips(count)
                self.train_reads(other)
                variants.append(other.lines)
            if len({len(lines) for lines in variants}) != 1:
                raise ValueError("skip variants read different entries")
            host.lines += merge_variants(variants)
            host.writes += other.writes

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
        if self.floats:
            with open(os.path.join(out, "float.txt"), "w") as handle:
                for bin_index, n, bound, want in self.floats:
                    handle.write(f"FLOAT {bin_index} {n} {bound:.6e}\n")
                    for value in want.flatten():
                        handle.write(f"{value.real:.17e} {value.imag:.17e}\n")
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
    if spec.get("build") == "reduced":
        im.use_reduced_build()
    scenario = Scenario(spec)
    scenario.run()
    scenario.write(args.out)
    counts = " ".join(str(len(lane)) for lane in scenario.tx)
    print(f"{os.path.basename(args.scenario)}: {scenario.frames} frames, tx beats {counts}")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
import argparse
import copy
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import dump  # noqa: E402
import fixed  # noqa: E402
import ib_model as im  # noqa: E402
import mvdr  # noqa: E402
import proto  # noqa: E402
import reference  # noqa: E402
import scan  # noqa: E402
import sgr  # noqa: E402
import stg  # noqa: E402
from test_sgr import row_bound  # noqa: E402
from ib_model import Mode  # noqa: E402

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
UNITY = 1 << 14  # calibration
WEIGHT_UNITY = (1 << 12, 0, 5)  # TBL_DATA 0x5000_1000
WGT_TOP = 1 << (sgr.WGT_M_W - 1)
DRAIN_CLOCKS = 2000  # a paused frame has left calibration by then
EPS_MIN = 0x0010  # a write that would leave EPS lower answers PSLVERR and is dropped
VARIANTS_MAX = 6
REFRESH_CLOCKS = 60000  # refresh time bound where a scenario gives none, three times the target
GAIN_DB = 0.05  # w^H a = 1 within this
A_OVER_N_LSB = 1.0  # weights of a swept bin against a/N, over mvdr.weight_tolerance
STORED_LSB = 1.0  # weights against float64 MVDR of the solved state, as in test_range
JOB_CLOCKS = 400000  # longest wait for a scan or dump where a scenario gives none
AXI_WAIT = 200000  # clocks to wait for a burst in flight
SUM_ABORT_CLOCKS = 100  # START to the abort of a summed scan, well inside its first group
SCAN_BUSY_BITS = im.IRQ_SCAN_DONE | im.IRQ_SCAN_ERROR | im.IRQ_AXI_ERROR
JOB_IRQS = im.IRQ_SCAN_DONE | im.IRQ_SCAN_ERROR | im.IRQ_AXI_ERROR | im.IRQ_DUMP_DONE | im.IRQ_CFG_REJECT


# STIMULUS
def array_signal(spec, samples, elements, rng, hop, fc_fs):
    """Wideband sources on an array. power_db is relative to the element noise, and the sum is
    scaled to peak_rms per part. Inside a window (frames of the segment) only the named sources
    listed as on are present, while unnamed ones stay on throughout."""
    sources = list(spec.get("sources", []))
    if spec.get("noise"):
        sources.append({"noise": True})
    total = sum(10 ** (item.get("power_db", 0.0) / 10) for item in sources)
    noise_rms = spec.get("peak_rms", 0.2) / np.sqrt(total)
    parts = []
    for item in sources:
        rms = noise_rms * 10 ** (item.get("power_db", 0.0) / 20)
        if item.get("noise"):
            part = rms * (rng.standard_normal((samples, elements)) + 1j * rng.standard_normal((samples, elements)))
        else:
            if "delays" in item:
                delays = np.asarray(item["delays"], dtype=float)
            else:
                delays = mvdr.line_delays(elements, item["angle"], item.get("spacing", 0.5), fc_fs)
            if delays.size != elements:
                raise ValueError(f"source delays for {delays.size} elements, the mode has {elements}")
            if "tones" in item:
                # one tone a bin, on its centre or at a random offset within it, as mvdr.Scene
                bins = 2 * hop
                freqs = mvdr.signed_bins(bins) / bins
                if item["tones"] == "offsets":
                    freqs = freqs + rng.uniform(-0.5, 0.5, bins) / bins
                elif item["tones"] != "centres":
                    raise ValueError(f"source tones {item['tones']}")
                part = mvdr.tone_signal(rng, samples, delays, fc_fs, freqs, rms * np.sqrt(2.0 / bins))
            else:
                part = mvdr.wideband(rng, samples, delays, fc_fs, rms)
        parts.append((item.get("name"), part))
    x = np.zeros((samples, elements), dtype=complex)
    windows = spec.get("windows", [])
    for name, part in parts:
        gate = np.ones(samples, dtype=bool)
        if name is not None:
            for window in windows:
                start, end = window["frames"]
                gate[start * hop:end * hop] = name in window["on"]
        x += np.where(gate[:, None], part, 0)
    return x


def make_signal(spec, samples, elements, rng, hop=1, fc_fs=4.0):
    kind = spec.get("kind", "noise")
    x = np.zeros((samples, elements), dtype=complex)
    if kind == "array":
        x = array_signal(spec, samples, elements, rng, hop, fc_fs)
    if kind in ("noise", "mix"):
        rms = np.asarray(spec.get("rms", 0.2), dtype=float)  # one value, or one per element
        x += rms * (rng.standard_normal((samples, elements))
                    + 1j * rng.standard_normal((samples, elements)))
    if spec.get("common"):
        shared = spec["common"] * (rng.standard_normal(samples) + 1j * rng.standard_normal(samples))
        x += shared[:, None]
    for tone in spec.get("tones", []):
        if "delays" in tone:
            phase = -2 * np.pi * (fc_fs + tone["freq"]) * np.asarray(tone["delays"], dtype=float)
        else:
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


# Both pairs sum to -1 - j, and between them each part takes both ends.
WEIGHT_PAIRS = (((-WGT_TOP, -WGT_TOP), (WGT_TOP - 1, WGT_TOP - 1)),
                ((WGT_TOP - 1, -WGT_TOP), (-WGT_TOP, WGT_TOP - 1)))


def make_weights(kind, beam, mode, rng):
    """Weights (K, N, 3) of (re, im, EXP) of one beam."""
    if isinstance(kind, list):
        kind = kind[beam % len(kind)]
    w = np.zeros((mode.k, mode.n, 3), dtype=np.int64)
    if kind == "unity":
        w[:, beam % mode.n] = WEIGHT_UNITY
    elif kind == "loud":
        # Parts near +-2 at EXP 5, with both mantissa extremes in every bin.
        shape = (mode.k, mode.n, 2)
        w[..., :2] = rng.choice([-1, 1], size=shape) * (WGT_TOP - 1 - rng.integers(0, 512, size=shape))
        w[..., 2] = WEIGHT_UNITY[2]
        w[:, 0, :2] = (-WGT_TOP, WGT_TOP - 1)
    elif kind == "random":
        # Every exponent, each with mantissas up to 1.5 / N in value, and one weight of each bin at
        # EXP 0 with both mantissa extremes and one at EXP 15.
        exp = rng.integers(0, 16, size=(mode.k, mode.n))
        limit = np.minimum(WGT_TOP - 1, (1.5 / mode.n) * 2.0 ** (sgr.WGT_BIAS - exp)).astype(np.int64)
        w[..., 0] = rng.integers(-limit, limit + 1)
        w[..., 1] = rng.integers(-limit, limit + 1)
        w[..., 2] = exp
        w[:, 0] = (-WGT_TOP, WGT_TOP - 1, 0)
        w[:, mode.n - 1] = (rng.choice([-1, 1]), rng.choice([-1, 0, 1]), 15)
    elif kind == "steer":
        angle = np.radians(-60 + 120 * beam / max(1, mode.m - 1)) if mode.m > 1 else 0.0
        phase = np.pi * np.sin(angle) * np.arange(mode.n)
        w[:] = fixed.quantize_weights(np.exp(1j * phase) / mode.n)[None]
    elif kind == "exp_sweep":
        # Every exponent on every element, each mantissa drawn so that the weight stays near 1/N.
        for k in range(mode.k):
            for n in range(mode.n):
                exp = (k + 3 * n + 5 * beam) % 16
                limit = max(1, min(WGT_TOP - 1, int(2.0 ** (sgr.WGT_BIAS - exp) * 0.75 / mode.n)))
                w[k, n, :2] = rng.integers(-limit, limit + 1, size=2)
                w[k, n, 2] = exp
    elif kind == "exp_extreme":
        # Every exponent on every element, each part at one end of its range.
        for k in range(mode.k):
            for n in range(mode.n):
                w[k, n, :2] = rng.choice([-WGT_TOP, WGT_TOP - 1], size=2)
                w[k, n, 2] = (k + 3 * n + 5 * beam) % 16
    elif kind == "exp_pairs":
        # Elements 2i and 2i + 1 hold mantissas at the ends of their range that cancel to -1 - j at
        # one exponent, so beams of equal inputs stay in range at every exponent. Pair i of beam b
        # in bin k takes exponent 4 (b + k) + i, modulo 16.
        if mode.n % 2:
            raise ValueError("exp_pairs needs an even N")
        for k in range(mode.k):
            for pair in range(mode.n // 2):
                first, second = WEIGHT_PAIRS[(pair + beam) % 2]
                exp = (4 * (beam + k) + pair) % 16
                w[k, 2 * pair] = (*first, exp)
                w[k, 2 * pair + 1] = (*second, exp)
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
        self.images = {}  # name: {beat: (data, written for sure)}
        self.switches = {}  # name: {beat: data from the switch on}

    def w(self, addr, data):
        if addr == im.EPS and data & 0xFFFF < EPS_MIN:
            raise ValueError(f"EPS {data & 0xFFFF:04X} is below {EPS_MIN:04X}, which the block refuses")
        err = self.model.write(addr, data)
        self.lines.append(f"{'WE' if err else 'W'} {addr:04X} {data & 0xFFFFFFFF:08X}")
        self.writes += 1

    def eps_refused(self, data):
        """An EPS write below the minimum. The block answers PSLVERR and keeps its EPS, so the
        model never sees the write."""
        if data & 0xFFFF >= EPS_MIN:
            raise ValueError(f"EPS {data & 0xFFFF:04X} is not below {EPS_MIN:04X}")
        self.lines.append(f"WE {im.EPS:04X} {data & 0xFFFFFFFF:08X}")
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

    def op(self, line, cycles=0):
        """A testbench operation that the model does not see."""
        self.lines.append(line)
        self.poll_cycles += cycles

    def memory_check(self, name):
        """Compare the memory with every beat the model expects since the last check, then clear it."""
        if name in self.images:
            raise ValueError(f"memory image {name} is checked twice")
        self.images[name] = dict(self.model.expect)
        self.switches[name] = dict(self.model.expect_switch)
        self.model.expect.clear()
        self.model.expect_switch.clear()
        self.lines.append(f"MEMCHECK {name}")
        self.lines.append("MEMCLEAR")

    def time(self, slot):
        self.lines.append(f"TIME {slot}")

    def at(self, frame):
        self.lines.append(f"AT {frame}")

    def end(self):
        self.lines.append("END")


def tx_lines(y, lane, mode, first=0, count=None):
    """Expected beats of output lane lane for samples first .. first + count - 1 of one mode."""
    keep = 0x0F | (0xF0 if lane + 4 < mode.m else 0)
    lines = []
    for n in range(first, y.shape[0] if count is None else first + count):
        high = pack(y[n, lane + 4]) if lane + 4 < mode.m else 0
        lines.append(f"{int(n % mode.hop == 0)} {keep:02X} {(high << 32) | pack(y[n, lane]):016X}")
    return lines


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
                host.w(im.TBL_DATA, sgr.weight_word(table[bin_index, element]))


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

        # refresh steps
        self.refresh = spec.get("refresh", {})
        self.refreshing = bool(self.refresh)
        self.fc_fs = self.refresh.get("fc_fs", 4.0)
        self.window = self.refresh.get("window", 1)
        self.model.switch_window = self.window
        self.holds = set()  # segments whose skips start at a solver hold
        self.preloaded = set()  # segments whose shadow tables were loaded ahead of their change

        # scan and dump steps
        self.scan_spec = spec.get("scan_setup", {})
        self.thesis = None
        if self.scan_spec.get("thesis"):
            self.thesis = mvdr.thesis_scenario(self.scan_spec.get("seed", 1))
            self.fc_fs = self.thesis.fc_fs / float(1 << mvdr.FCFS_FRAC)
        self.jobs = spec.get("jobs", [])
        for index, item in enumerate(self.jobs):
            item.setdefault("name", f"{item['do']}{index}")
        self.pending_scan = None  # scan step whose wait comes at a later step
        self.pending_sdump = None
        self.dump_hold = None  # segment whose skips start at a state dump's request
        self.peaks = None

        # direct mode commands and table probes
        self.deferred = set()  # segments whose weights wait for LAYOUT_READY at their COMMIT

        # realignment after a reset under traffic
        self.realign = spec.get("realign")
        self.fresh = None  # the model as configured, fed the frames after the realignment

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
        if seg.get("command") in ("commit", "prepare_commit"):
            self.direct_change(mode, seg, initial)
            return
        self.prepare_mode(mode, seg, initial)
        if not seg.get("commit_first"):
            self.commit_mode(seg)

    def prepare_mode(self, mode, seg, initial):
        host = self.host
        swap = seg.get("swap", True)
        if not initial:
            host.poll(im.STATUS, 0, 1, self.poll_bound(mode))
        if swap and id(seg) not in self.preloaded:
            load_tables(host, mode, *self.segment_tables(mode, seg))
        host.w(im.MODE0, mode.mode0())
        host.w(im.MODE1, mode.mode1())
        if "sdump_abort" in seg:
            self.sdump_start(seg["sdump_abort"])
        host.w(im.MODE_CMD, 1)
        host.r(im.MODE_STATUS, 0xF)
        if "sdump_abort" in seg:
            self.sdump_dropped(seg["sdump_abort"])
        if not self.model.layout_ready:
            self.layout_wait(seg, initial)
            return
        if seg.get("shadow_locked"):
            host.w(im.MODE0, mode.mode0() ^ 0x1)
            host.w(im.MODE1, mode.mode1() ^ 0x1)
            host.r(im.MODE0)
            host.r(im.MODE1)
        host.poll(im.STATUS, 0x10, 0x10, self.poll_bound(mode))
        if seg.get("commit_first"):
            self.commit_mode(seg)
        weights = self.segment_weights(mode, seg)
        if weights:
            load_weights(host, mode, weights)
            host.w(im.WCOMMIT, beam_mask(weights))
        if initial:
            self.bad_writes()

    def commit_mode(self, seg):
        if id(seg) in self.deferred or seg.get("command") == "prepare_commit":
            self.late_commit(seg)
            return
        self.host.w(im.MODE_CMD, 2 | (4 if seg.get("swap", True) else 0))
        self.host.r(im.MODE_STATUS, 0xF)

    # DIRECT COMMANDS AND LAYOUT WAITS
    def direct_change(self, mode, seg, initial):
        """COMMIT without a PREPARE before it, or PREPARE and COMMIT in one write. Either prepares,
        so the weights of the new mode follow the command."""
        host = self.host
        swap = seg.get("swap", True)
        if not initial:
            host.poll(im.STATUS, 0, 1, self.poll_bound(mode))
        if swap:
            load_tables(host, mode, *self.segment_tables(mode, seg))
        host.w(im.MODE0, mode.mode0())
        host.w(im.MODE1, mode.mode1())
        prepare = 1 if seg["command"] == "prepare_commit" else 0
        host.w(im.MODE_CMD, prepare | 2 | (4 if swap else 0))
        host.r(im.MODE_STATUS, 0xF)
        host.r(im.STATUS, 0x3)
        host.r(im.ACTIVE0)
        host.r(im.ACTIVE1)
        self.commit_weights(mode, seg)
        if initial:
            self.bad_writes()

    def commit_weights(self, mode, seg):
        host = self.host
        host.poll(im.STATUS, 0x10, 0x10, self.poll_bound(mode))
        host.r(im.WSTATUS, 0xFF)
        weights = self.segment_weights(mode, seg)
        if weights:
            load_weights(host, mode, weights)
            host.w(im.WCOMMIT, beam_mask(weights))

    def late_commit(self, seg):
        """COMMIT of a prepared mode whose weights could not be written at its PREPARE, or PREPARE
        and COMMIT together, which prepares again and drops the commit waiting since."""
        host = self.host
        mode = self.model.prepared
        if mode is None:
            raise ValueError("a late COMMIT with nothing prepared")
        swap = 4 if seg.get("swap", True) else 0
        if seg.get("command") == "prepare_commit":
            host.w(im.MODE_CMD, 3 | swap)
            host.r(im.MODE_STATUS, 0xF)
            self.commit_weights(mode, seg)
            return
        self.commit_weights(mode, seg)
        host.w(im.MODE_CMD, 2 | swap)
        host.r(im.MODE_STATUS, 0xF)

    def layout_wait(self, seg, initial):
        """The PREPARE found valid beams in both banks, so LAYOUT_READY stays low while the source
        is paused. Weight writes and WCOMMIT are tried (and a weight read with layout_read), and
        the weights wait for the COMMIT at the start of the mode."""
        host, model = self.host, self.model
        if initial or "prepare_at" not in seg:
            raise ValueError("a PREPARE with valid beams in both banks needs prepare_at")
        host.r(im.STATUS, 0x13)
        mode = model.prepared
        host.w(im.TBL_SEL, im.TBL_WEIGHT)
        host.w(im.TBL_ADDR, im.entry_addr(0, 0, 0))
        host.w(im.TBL_DATA, 0x00001000)
        host.w(im.TBL_ADDR, im.entry_addr(mode.m - 1, mode.k - 1, mode.n - 1))
        host.w(im.TBL_DATA, 0x00002000)
        if seg.get("layout_read"):
            host.w(im.TBL_ADDR, im.entry_addr(0, 1, 0))
            host.r(im.TBL_DATA)
            host.r(im.TBL_ADDR)
        host.w(im.WCOMMIT, 1)
        host.r(im.WSTATUS, 0xFF)
        host.r(im.STATUS, 0x13)
        self.deferred.add(id(seg))

    # COMMANDS UNDER TRAFFIC
    def live_prepare(self, item):
        """The source runs on from this pause, and the host writes PREPARE a given number of clocks
        after REFRESH_DONE, while the refresh's commit may still ride a frame. The model takes the
        PREPARE at the next pause, because it changes no output in between."""
        host = self.host
        done = f"{im.IRQ_REFRESH_DONE:08X}"
        host.op("RESUME")
        host.op(f"POLL {im.IRQ_STATUS:04X} {done} {done} {REFRESH_CLOCKS}", REFRESH_CLOCKS)
        host.idle(item["delay"])
        host.op(f"SHOW {im.WSTATUS:04X}")
        host.op(f"W {im.MODE_CMD:04X} 00000001")
        host.op(f"W {im.IRQ_STATUS:04X} {done}")
        host.writes += 3

    def same_mode_command(self, mode, seg):
        model = self.model
        words = (mode.mode0(), mode.mode1())
        if words != (model.mode0, model.mode1) or words != (model.active.mode0(), model.active.mode1()) \
                or seg.get("swap", True) or seg.get("commit", []):
            raise ValueError("a command under traffic re-enters the mode in use, without a table swap or weights")

    def live_commit(self, mode, seg):
        """COMMIT at the first frame of the segment, after the PREPARE written under traffic."""
        host, model = self.host, self.model
        self.same_mode_command(mode, seg)
        at = seg["prepare_live"]["at"]
        segment = model.last_segment
        if segment is not model.segments[-1] or self.first_frame(segment) + segment.refreshes[-1].frame != at:
            raise ValueError(f"no refresh of the mode in use starts at frame {at}")
        if model.running is not None or model.frames_in - at < self.window:
            raise ValueError(f"the refresh of frame {at} may not have committed by the next mode")
        model.write(im.MODE_CMD, 1)
        if model.reason or model.prepared is None:
            raise ValueError("the PREPARE under traffic is refused")
        model.write(im.IRQ_STATUS, im.IRQ_REFRESH_DONE)
        host.poll(im.STATUS, 0x10, 0x10, self.poll_bound(mode))
        # The refresh's beams flip only when its commit frame reached the engine ahead of the
        # PREPARE, so only READY is known here.
        host.r(im.WSTATUS, 0xFF)
        host.w(im.MODE_CMD, 2)
        host.r(im.MODE_STATUS, 0xF)

    def commit_follows(self, index, local):
        """The last frame of a segment that a COMMIT near the end of a refresh closes, when that
        refresh started at the frame before. The refresh is still running then."""
        if index + 1 >= len(self.segments) or "commit_near_end" not in self.segments[index + 1][2]:
            return False
        running = self.model.running
        return local == self.segments[index][2]["frames"] - 1 and running is not None \
            and running[0] is self.model.segments[-1] and running[1].frame == local - 1

    def commit_near_end(self, mode, seg):
        """COMMIT without PREPARE while a refresh of one of the two frames before the pause runs, a
        given number of clocks before the last timed refresh would end, then the source resumes."""
        host, model = self.host, self.model
        self.same_mode_command(mode, seg)
        item = seg["commit_near_end"]
        if model.running is None:
            raise ValueError("no refresh runs at the COMMIT")
        boundary = self.first_frame(model.running[0]) + model.running[1].frame
        if model.frames_in - boundary > 2:
            raise ValueError(f"the refresh of frame {boundary} started more than two frames before the pause")
        host.op(f"NEAREND {boundary} {item['before']}")
        host.w(im.MODE_CMD, 2)
        host.idle(item["resume"])
        host.op("RESUME")

    def sdump_start(self, item):
        """A state dump that the PREPARE after it aborts, with in_burst once a burst is in flight."""
        host, model = self.host, self.model
        self.settle(model.active)
        host.w(im.SDUMP_BASE, item["base"])
        host.w(im.DUMP_CTRL, model.dump_weights | im.DUMP_STATE)
        if model.sdump is None:
            raise ValueError("the state dump ahead of the PREPARE is refused by the model")
        host.r(im.JOB_STATUS, 0x1F)
        if item.get("in_burst"):
            host.op(f"WAITAXI {AXI_WAIT}", AXI_WAIT)

    def sdump_dropped(self, item):
        host = self.host
        if self.model.sdump is not None:
            raise ValueError("the PREPARE left the state dump running")
        host.poll(im.JOB_STATUS, 0, im.JOB_SDUMP_BUSY, JOB_CLOCKS)
        host.op(f"AXIIDLE {JOB_CLOCKS}", JOB_CLOCKS)
        host.r(im.IRQ_STATUS, im.IRQ_DUMP_DONE | im.IRQ_AXI_ERROR)
        host.r(im.JOB_STATUS, 0x1F)
        host.memory_check(item["name"])

    def table_probes(self, frame):
        """Accesses to tables 6 and 7, which do not exist, and reads and writes of the shadow tables,
        which a change in flight refuses. The model decides which answer PSLVERR."""
        host, model = self.host, self.model
        if frame not in self.spec.get("table_probes", []):
            return
        for table in (6, 7):
            host.w(im.TBL_SEL, table)
            host.r(im.TBL_SEL)
            host.w(im.TBL_ADDR, im.entry_addr(1, 2, 3))
            host.w(im.TBL_DATA, 0x12345678)
            host.r_error(im.TBL_DATA)
            host.r(im.TBL_ADDR)
        for table in (im.TBL_AFB, im.TBL_SFB, im.TBL_CAL):
            if not model.in_flight:
                raise ValueError(f"frame {frame}: the shadow table probes need a change in flight")
            host.w(im.TBL_SEL, table)
            host.w(im.TBL_ADDR, 5)
            host.r_error(im.TBL_DATA)
            host.w(im.TBL_DATA, 0x00000456)
            host.r(im.TBL_ADDR)

    def illegal_checks(self):
        host = self.host
        for check in self.spec.get("illegal", []):
            mode = Mode(n=check["n"], klog=check["klog"], m=check["m"], p=check["p"],
                        r=check.get("r", 1), train=check.get("train", 0))
            host.w(im.MODE0, mode.mode0())
            host.w(im.MODE1, mode.mode1())
            if check.get("read"):
                host.r(im.MODE0)
                host.r(im.MODE1)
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
            raise ValueError("state read before the first frame")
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

    # REFRESH STEPS
    def float_delays(self, item, elements):
        """Delays in sample periods of a beam or source: explicit, or a line array at an angle."""
        if "delays" in item:
            delays = list(item["delays"])
            return np.array(delays + [0.0] * (elements - len(delays)))[:elements]
        return mvdr.line_delays(elements, item["angle"], item.get("spacing", 0.5), self.fc_fs)

    def delay_rows(self):
        rows = []
        for item in self.refresh.get("beams", []):
            delays = self.float_delays(item, im.ELEM_MAX)
            rows.append([int(round(tau * (1 << mvdr.DELAY_FRAC))) for tau in delays])
        return rows

    def table_steering(self, beam, mode):
        """Float64 steering of a beam from the delays and f_c/Fs as the block holds them."""
        delays = np.array(self.delay_rows()[beam][:mode.n], dtype=float) / (1 << mvdr.DELAY_FRAC)
        fc_fs = round(self.fc_fs * (1 << mvdr.FCFS_FRAC)) / (1 << mvdr.FCFS_FRAC)
        return mvdr.steering(delays, fc_fs, mode.k)

    def adaptive_setup(self):
        """Steering, loading, masks and update period, written before ENABLE. Bits 31:24 of odd
        delay entries carry junk, which the table must ignore."""
        host, refresh = self.host, self.refresh
        if not self.refreshing:
            return
        host.w(im.FC_FS, int(round(self.fc_fs * (1 << mvdr.FCFS_FRAC))) & 0xFFFFFFFF)
        if refresh.get("eps_refused"):
            host.eps_refused(refresh["eps"])
            host.r(im.EPS)
        elif "eps" in refresh:
            host.w(im.EPS, refresh["eps"])
        if "s_floor" in refresh:
            host.w(im.S_FLOOR, refresh["s_floor"])
        host.w(im.TBL_SEL, im.TBL_DELAY)
        for row, delays in enumerate(self.delay_rows()):
            host.w(im.TBL_ADDR, im.delay_addr(row, 0))
            for element, tau in enumerate(delays):
                junk = 0x5A000000 if element % 2 else 0
                host.w(im.TBL_DATA, (tau & 0xFFFFFF) | junk)
        if "freeze" in refresh:
            host.w(im.FREEZE, refresh["freeze"])
        if "override" in refresh:
            host.w(im.OVERRIDE, refresh["override"])
        host.w(im.UPDATE_PERIOD, refresh["update_period"])
        if "watch" in refresh:
            host.lines.append(f"RWATCH {refresh['watch']['limit']} {refresh['watch'].get('min', 1)}")

    def refresh_pauses(self):
        frames = set(self.refresh.get("wait", []))
        frames |= {item["frame"] for item in self.refresh.get("period_at", [])}
        for key in ("host_writes", "mask_at", "delay_writes"):
            frames |= {item["frame"] for item in self.spec.get(key, [])}
        frames |= set(self.spec.get("busy_table", []))
        frames |= {first for first, _, seg in self.segments if seg.get("during_refresh")}
        frames |= {seg["tables_at"] for _, _, seg in self.segments if "tables_at" in seg}
        frames |= set(self.refresh.get("settle_at", []))
        return frames

    def early_tables(self, frame):
        """A change timed into a refresh must abort it at once, so its tables go in at an earlier pause."""
        for first, mode, seg in self.segments:
            if seg.get("tables_at") == frame:
                if not first > frame or not seg.get("swap", True):
                    raise ValueError(f"tables of the mode at frame {first} cannot be loaded at frame {frame}")
                load_tables(self.host, mode, *self.segment_tables(mode, seg))
                self.preloaded.add(id(seg))

    def boundary_writes(self, frame):
        """Writes at this pause that a boundary samples. The boundary of the frame before the pause
        comes at its first calibrated beat, after the pause has begun, so such writes wait until
        that frame has left calibration."""
        periods = [item for item in self.refresh.get("period_at", []) if item["frame"] == frame]
        return bool(periods or self.at_frame("mask_at", frame) or self.at_frame("host_writes", frame))

    def at_frame(self, key, frame, when=None):
        return [item for item in self.spec.get(key, []) if item["frame"] == frame and item.get("when") == when]

    def host_items(self, frame, when, mode):
        host = self.host
        if when is None and self.boundary_writes(frame):
            host.idle(DRAIN_CLOCKS)
        for item in self.at_frame("mask_at", frame, when):
            host.w(im.FREEZE, item["freeze"])
            host.w(im.OVERRIDE, item["override"])
            if item.get("read"):
                for addr in (im.FREEZE, im.OVERRIDE, im.EFFECTIVE, im.WSTATUS):
                    host.r(addr)
        for item in self.at_frame("host_writes", frame, when):
            host.w(im.TBL_SEL, im.TBL_WEIGHT)
            host.w(im.TBL_ADDR, im.entry_addr(item["beam"], item["bin"], item["element"]))
            host.w(im.TBL_DATA, 0x00001000)
        for item in self.at_frame("delay_writes", frame, when):
            self.delay_write(item)
        if when is None:
            for item in self.refresh.get("period_at", []):
                if item["frame"] == frame:
                    host.w(im.UPDATE_PERIOD, item["value"])

    def refresh_steps(self, frame, local, seg, mode):
        """Host steps at a paused frame: plain ones, those timed into the running refresh (after
        polling REFRESH_BUSY), the wait for the refresh, and those after it."""
        if not self.refreshing:
            return
        host, model = self.host, self.model
        self.early_tables(frame)
        if frame in self.refresh.get("settle_at", []):
            host.poll(im.STATUS, 0, 1, self.poll_bound(mode))
            model.change_ended()
        self.host_items(frame, None, mode)
        busy = (self.at_frame("mask_at", frame, "busy") or self.at_frame("host_writes", frame, "busy")
                or frame in self.spec.get("busy_table", []) or (local == 0 and seg.get("during_refresh"))
                or self.at_frame("delay_writes", frame, "busy"))
        if busy:
            if model.running is None:
                raise ValueError(f"frame {frame}: no refresh runs for the steps timed into one")
            host.poll(im.JOB_STATUS, im.JOB_REFRESH_BUSY, im.JOB_REFRESH_BUSY, self.refresh_bound(mode))
            self.host_items(frame, "busy", mode)
            if frame in self.spec.get("busy_table", []):
                host.w(im.TBL_SEL, im.TBL_DELAY)
                host.w(im.TBL_ADDR, im.delay_addr(im.BEAM_MAX, 1))
                host.w(im.TBL_DATA, 0x00000123)
                host.w(im.TBL_ADDR, im.delay_addr(im.BEAM_MAX, 1))
                host.r_error(im.TBL_DATA)
                host.w(im.TBL_ADDR, im.delay_addr(0, 1))
                host.w(im.TBL_DATA, 0x00000123)
                host.w(im.TBL_ADDR, im.delay_addr(0, 1))
                host.r(im.TBL_DATA)
        if frame in self.refresh.get("wait", []):
            self.wait_refresh(frame, mode)
        self.host_items(frame, "done", mode)

    def wait_refresh(self, frame, mode):
        host, model = self.host, self.model
        if model.running is None:
            raise ValueError(f"frame {frame}: no refresh runs to wait for")
        segment, refresh = model.running
        boundary = self.first_frame(segment) + refresh.frame
        if boundary != frame - 1:
            raise ValueError(f"the wait at frame {frame} is not the frame after its boundary {boundary}")
        limit = self.refresh.get("limit", REFRESH_CLOCKS)
        host.lines.append(f"REFRESH {boundary} {limit} {2 * limit + self.train_bound(mode)}")
        model.finish_refresh()
        refresh.window = 1
        host.w(im.IRQ_STATUS, im.IRQ_REFRESH_DONE)

    def delay_write(self, item):
        """A beam-set row written while a refresh runs, then read back."""
        host = self.host
        delays = self.float_delays(item, im.ELEM_MAX)
        host.w(im.TBL_SEL, im.TBL_DELAY)
        host.w(im.TBL_ADDR, im.delay_addr(item["beam"], 0))
        for tau in delays:
            host.w(im.TBL_DATA, int(round(tau * (1 << mvdr.DELAY_FRAC))) & 0xFFFFFF)
        host.w(im.TBL_ADDR, im.delay_addr(item["beam"], 0))
        for _ in delays:
            host.r(im.TBL_DATA)

    def traffic_hold(self, index, local, frame):
        """A refresh that starts at this frame while traffic runs on holds the array, so selected
        frames from its boundary on wait and may be skipped. The count is timing, so either the
        segment states it or, in the last segment, it is read from the block."""
        model = self.model
        if model.running is None or model.running[1].frame != local or frame + 1 in self.refresh.get("wait", []):
            return
        segment = model.running[0]
        if self.dump_hold is segment and model.sdump is not None:
            # The dump keeps its own start point, because frames selected before this boundary
            # train only once the dump ends.
            self.holds.add(index)
            return
        if index in self.holds:
            if segment.skips or self.spec.get("train_skips") and index == len(self.segments) - 1:
                raise ValueError(f"frame {frame}: only the first refresh under traffic in a mode may skip")
            return
        if segment.skips and segment.skip_first != im.SKIP_FIRST:
            raise ValueError(f"frame {frame}: skips of segment {index} are placed twice")
        self.holds.add(index)
        model.hold_skips(segment, local)

    def check_skip_range(self):
        """With the skip count read from the block, no refresh may solve a state that depends on it."""
        if "train_skips" not in self.spec or not self.refreshing:
            return
        segment = self.model.segments[-1]
        if len(segment.selected) <= segment.skip_first:
            return
        first = segment.selected[segment.skip_first][0]
        if any(refresh.frame > first for refresh in segment.refreshes):
            raise ValueError("a refresh after the first frame that can be skipped needs the skip count")

    def refresh_bound(self, mode):
        return 2 * self.refresh.get("limit", REFRESH_CLOCKS) + self.train_bound(mode)

    def first_frame(self, segment):
        index = self.model.segments.index(segment)
        return self.segments[index][0]

    def refresh_reads(self, mode):
        host, model = self.host, self.model
        host.poll(im.JOB_STATUS, 0, im.JOB_REFRESH_BUSY, self.refresh_bound(mode))
        for addr in (im.UPDATE_PERIOD, im.EPS, im.S_FLOOR, im.FC_FS, im.EFFECTIVE):
            host.r(addr)
        host.r(im.JOB_STATUS, 0x7 if model.scan is None else 0x5)
        if model.counts_known:
            host.r(im.REFRESH_CNT)
            host.r(im.REFRESH_SKIP_CNT)
            host.r(im.IRQ_STATUS, im.IRQ_REFRESH_SKIP)
        if "counts" in self.refresh:
            boundaries = sum(1 for segment in model.segments for _, outcome in segment.boundaries
                             if outcome not in ("empty", "prepared", "aborted"))
            counts = self.refresh["counts"]
            host.lines.append(f"RCOUNT {boundaries} {counts.get('min_refreshes', 0)} {counts.get('min_skips', 0)}")
        host.w(im.TBL_SEL, im.TBL_DELAY)
        host.w(im.TBL_ADDR, im.delay_addr(0, 0))
        for _ in range(im.ELEM_MAX):
            host.r(im.TBL_DATA)
        host.w(im.TBL_ADDR, im.delay_addr(im.DELAY_ROWS, 0))
        host.r_error(im.TBL_DATA)

    # REFRESH OUTPUTS
    def beat_offset(self, segment_index, lane):
        """Beats of one output lane before a segment. A lane carries no beat in a mode with M <= lane."""
        return sum(segment.complete_samples() for segment, (_, mode, _) in
                   zip(self.model.segments[:segment_index], self.segments) if mode.m > lane)

    def switches(self):
        """Every refresh not waited for, with the beats of each lane that depend on its commit frame:
        (number, first frame, variants (W, samples, M, 2), mode, segment index, first sample, count)."""
        result = []
        number = 0
        for index, segment in enumerate(self.model.segments):
            count = segment.complete_samples()
            for refresh in segment.refreshes:
                number += 1
                if refresh.window == 1:
                    continue
                variants = self.model.switch_outputs(segment, refresh, refresh.window or self.window)
                differ = [n for n in range(count) if any(not np.array_equal(v[n], variants[0][n])
                                                         for v in variants[1:])]
                if not differ:
                    continue
                result.append((number - 1, self.first_frame(segment) + refresh.frame + 1, variants,
                               self.segments[index][1], index, differ[0],
                               differ[-1] - differ[0] + 1))
        return result

    def float_outputs(self):
        """Output of each segment through the float64 chain, with float64 MVDR weights from the
        same snapshots from the frame after each refresh's boundary on."""
        lam = self.spec.get("lambda", im.LAMBDA_RESET) / 65536
        outputs = []
        for index, (segment, (first, mode, seg)) in enumerate(zip(self.model.segments, self.segments)):
            x = np.concatenate(segment.inputs, axis=0)
            xf = (x[..., 0] + 1j * x[..., 1]) / 32768.0
            spectrum = fixed.front(x, segment.frames, segment.h, segment.cal)
            rows_all = spectrum[..., 0] + 1j * spectrum[..., 1]
            weights = np.zeros((segment.frames, mode.m, mode.k, mode.n), dtype=complex)
            for frame, beams in enumerate(segment.weights):
                for beam, value in enumerate(beams):
                    if value is not None:
                        weights[frame, beam] = fixed.weight_values(value)
            trained = segment.trained()
            for refresh in segment.refreshes:
                frames = [frame for frame, _ in trained if frame < refresh.frame]
                rows = [rows_all[frames, :, k] for k in range(mode.k)]
                eps, floor = refresh.loading
                for beam in refresh.weights:
                    steer = self.table_steering(beam, mode)
                    weights[refresh.frame + 1:, beam] = mvdr.weights(rows, lam, steer, eps, floor)
            cal = (segment.cal[..., 0] + 1j * segment.cal[..., 1]) / (1 << 14)
            y = reference.chain(xf, segment.frames, segment.h / 32768.0, segment.g / 32768.0, cal, weights,
                                segment.complete_samples())
            outputs.append(y * 32768.0)
        return outputs

    def measure_ops(self):
        """POWER, DB and FIG operations; powers are in LSB^2 of the output format."""
        host = self.host
        measures = self.spec.get("measure", [])
        if not measures and not self.spec.get("figures"):
            return
        floats = self.float_outputs() if measures else []
        want = {}
        for number, item in enumerate(measures):
            start, end = item["frames"]
            index = max(i for i, (first, _, _) in enumerate(self.segments) if first <= start)
            first, mode, _ = self.segments[index]
            local = (start - first) * mode.hop
            count = (end - start) * mode.hop
            beat = self.beat_offset(index, item["beam"] % im.LANES) + local
            host.lines.append(f"POWER {number} {item['beam']} {beat} {count}")
            y = floats[index][local:local + count, item["beam"]]
            want[item["name"]] = (number, float(np.mean(np.abs(y) ** 2)))
        for item in self.spec.get("compare", []):
            numerator, power = want[item["num"]]
            denominator, reference_power = want[item["den"]] if "den" in item else (-1, 1.0)
            value = 10 * np.log10(power / reference_power)
            host.lines.append(f"DB {numerator} {denominator} {value:.4f} {item['tolerance']:.4f} {item['label']}")
        for figure in self.spec.get("figures", []):
            for number, (index, first, refresh) in enumerate(self.refreshes()):
                mode = self.segments[index][1]
                for beam, w in sorted(refresh.weights.items()):
                    got = fixed.weight_values(w)
                    tolerance = mvdr.weight_tolerance(w)
                    steer = self.table_steering(beam, mode)
                    if figure == "wha":
                        value = float(np.max(np.abs(mvdr.gain_db(got, steer))))
                        host.lines.append(f"FIG wha_r{number}_b{beam} {value:.6f} 0 {GAIN_DB}")
                    elif figure == "weights_a_over_n":
                        value = float(np.max(np.abs(got - steer / mode.n) / tolerance))
                        host.lines.append(f"FIG a_over_n_r{number}_b{beam} {value:.4f} 0 {A_OVER_N_LSB}")
                    elif figure == "weights_stored":
                        value = float(np.max(np.abs(got - self.stored_weights(refresh, beam, mode)) / tolerance))
                        host.lines.append(f"FIG stored_r{number}_b{beam} {value:.4f} 0 {STORED_LSB}")
                    else:
                        raise ValueError(f"figure {figure}")

    def stored_weights(self, refresh, beam, mode):
        """Float64 MVDR weights of the state a refresh solved, with its loading and the block's
        steering values."""
        state = refresh.state
        factors = [state.covariance(k) for k in range(state.k)]
        traces = [state.t[k] * 2.0 ** state.e[k] for k in range(state.k)]
        fc_fs = int(round(self.fc_fs * (1 << mvdr.FCFS_FRAC)))
        table = stg.steering_table(self.delay_rows()[beam][:mode.n], fc_fs, mode.k)
        steer = np.array([[complex(re, im) for re, im in row] for row in table]) / (1 << stg.STG_FRAC)
        return mvdr.weights_from_factor(factors, traces, steer, *refresh.loading)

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

    # SCAN AND DUMP STEPS
    def scan_rows(self):
        """Delay rows 8 and up: the thesis directions, or a half-wavelength line at f_c over a grid of
        angles."""
        if self.thesis is not None:
            return [list(row) + [0] * (im.ELEM_MAX - len(row)) for row in self.thesis.delays]
        first, last, count = self.scan_spec["angles"]
        rows = []
        for angle in np.linspace(first, last, count):
            delays = mvdr.line_delays(im.ELEM_MAX, angle, 0.5, self.fc_fs)
            rows.append([int(round(tau * (1 << mvdr.DELAY_FRAC))) for tau in delays])
        return rows

    def scan_setup(self):
        """Scan directions, f_c/Fs and the weight dump, written before ENABLE."""
        host, spec = self.host, self.scan_spec
        if spec:
            if not self.refreshing:
                host.w(im.FC_FS, int(round(self.fc_fs * (1 << mvdr.FCFS_FRAC))) & 0xFFFFFFFF)
            host.w(im.TBL_SEL, im.TBL_DELAY)
            for direction, delays in enumerate(self.scan_rows()):
                host.w(im.TBL_ADDR, im.delay_addr(im.BEAM_MAX + direction, 0))
                for tau in delays:
                    host.w(im.TBL_DATA, tau & 0xFFFFFF)
        if "weight_dump" in self.spec:
            host.w(im.WDUMP_BASE, self.spec["weight_dump"]["base"])
            host.w(im.DUMP_CTRL, im.DUMP_WEIGHTS)

    def job_steps(self, frame, local):
        for item in self.jobs:
            if item.get("at", "end") != frame:
                continue
            kind = item["do"]
            if kind == "scan":
                self.scan_step(item, local)
            elif kind == "scan_wait":
                self.scan_wait(self.pending_scan)
            elif kind == "sdump":
                self.state_dump(item, local)
            elif kind == "scan_dropped":
                self.scan_dropped(item)
            elif kind == "sdump_wait":
                self.state_dump_wait(self.pending_sdump)
            elif kind == "wdump_wait":
                self.weight_dump_wait(item)
            elif kind == "soft_reset":
                self.job_soft_reset(item)
            elif kind == "hard_reset":
                self.job_hard_reset(item)
            elif kind == "scan_period":
                self.scan_period(item)
            elif kind == "scheduled_wait":
                self.scheduled_wait(item)
            elif kind == "scan_idle":
                self.scan_idle()
            elif kind == "scan_refused":
                self.scan_refused(item)
            elif kind == "wdump_on":
                self.host.w(im.WDUMP_BASE, item["base"])
                self.host.w(im.DUMP_CTRL, im.DUMP_WEIGHTS)
            elif kind == "wdump_off":
                self.host.w(im.DUMP_CTRL, 0)
            elif kind == "wstatus":
                self.host.r(im.WSTATUS, 0xFFFF)
            else:
                raise ValueError(f"job step {kind}")

    def job_soft_reset(self, item):
        """A soft reset after the traffic, with the jobs and requests of the moment. With commit, a
        mode change is committed first and waits for a frame that never comes."""
        host, model = self.host, self.model
        limit = item.get("limit", JOB_CLOCKS)
        host.w(im.IRQ_STATUS, im.IRQ_BITS)
        if "commit" in item:
            mode = Mode(**item["commit"])
            if im.legality(mode):
                raise ValueError(f"{item['name']}: the committed mode is illegal")
            host.w(im.MODE0, mode.mode0())
            host.w(im.MODE1, mode.mode1())
            host.w(im.MODE_CMD, 2)
            host.r(im.MODE_STATUS, 0xF)
            # LAYOUT_READY waits for frames when valid beams sit in both banks.
            host.r(im.STATUS, 0x107)
            host.r(im.ACTIVE0)
            host.r(im.ACTIVE1)
        host.r(im.JOB_STATUS, 0x1F)
        host.w(im.CTRL, model.ctrl | 2)
        host.op(f"SRSTWAIT {limit}", limit)
        for addr in (im.CTRL, im.JOB_STATUS, im.STATUS, im.MODE_STATUS, im.ACTIVE0, im.ACTIVE1, im.MODE0,
                     im.MODE1, im.WSTATUS, im.EFFECTIVE, im.REFRESH_CNT, im.REFRESH_SKIP_CNT, im.SCAN_CNT,
                     im.IRQ_STATUS, im.DUMP_CTRL):
            host.r(addr)
        host.w(im.IRQ_STATUS, im.IRQ_BITS)
        host.r(im.IRQ_STATUS)
        host.memory_check(item["name"])

    def job_hard_reset(self, item):
        """rst_n in mid-burst of the jobs started before, as the last step. Every register then reads
        its reset value, which a fresh model gives, and the aborted jobs may have written any beat."""
        host, model = self.host, self.model
        limit = item.get("limit", AXI_WAIT)
        host.r(im.JOB_STATUS, 0x1F)
        host.op(f"HARDRESET {limit}", limit)
        model.abort_jobs()
        fresh = im.IbModel()
        for addr in (im.ID, im.VERSION, im.CTRL, im.STATUS, im.MODE0, im.MODE1, im.MODE_STATUS, im.ACTIVE0,
                     im.ACTIVE1, im.WSTATUS, im.FREEZE, im.OVERRIDE, im.EFFECTIVE, im.TBL_SEL, im.TBL_ADDR,
                     im.IRQ_STATUS, im.IRQ_ENABLE, im.IN_FRAME_CNT, im.UPDATE_PERIOD, im.LAMBDA, im.EPS,
                     im.S_FLOOR, im.FC_FS, im.SCAN_CTRL, im.SCAN_BASE, im.DUMP_CTRL, im.WDUMP_BASE,
                     im.JOB_STATUS, im.REFRESH_SKIP_CNT, im.TRAIN_SKIP_CNT, im.TRAIN_ROW_CNT, im.REFRESH_CNT,
                     im.SDUMP_BASE, im.SCAN_CNT):
            data, _ = fresh.read(addr)
            host.lines.append(f"R {addr:04X} {data:08X} FFFFFFFF")
        host.op("IDLE 200", 200)
        host.op("AXIIDLE 100", 100)
        host.memory_check(item["name"])

    def error_range(self, item, base):
        if "errors" not in item:
            return
        first, last, resp = item["errors"]
        beat = base // im.BEAT_BYTES
        self.model.axi_error_beats = (beat + first, beat + last)
        self.host.op(f"AXIERR {beat + first:07X} {beat + last:07X} {resp}")

    def clear_errors(self, item):
        if "errors" in item:
            self.model.axi_error_beats = None
            self.host.op("AXIERR 0 0 0")

    def scan_step(self, item, local):
        host, model = self.host, self.model
        base = item.get("base", 0x10000)
        dirs = item["dirs"]
        control = im.SCAN_START | (item.get("sum", 0) << 1) | ((dirs - 1) << 8)
        if item.get("checks"):
            host.w(im.SCAN_BASE, base | 0x8)
            host.r(im.MODE_STATUS, 0xF)
            host.w(im.IRQ_STATUS, im.IRQ_CFG_REJECT)
        host.w(im.SCAN_BASE, base)
        host.r(im.SCAN_BASE)
        self.error_range(item, base)
        if item.get("irq"):
            host.w(im.IRQ_ENABLE, im.IRQ_SCAN_DONE | im.IRQ_SCAN_ERROR | im.IRQ_AXI_ERROR | im.IRQ_DUMP_DONE)
        if item.get("groups"):
            host.idle(DRAIN_CLOCKS)
            host.op("ROWMARK")
            item["start_state"] = copy.deepcopy(model.train_state())
            item["start_trained"] = len(model.store_segment().trained())
        host.w(im.SCAN_CTRL, control)
        if model.scan is None:
            raise ValueError(f"scan {item['name']} is refused by the model")
        item["base"] = base
        if item.get("groups"):
            model.hold_skips(model.segments[-1], local)
        if item.get("checks"):
            host.r(im.JOB_STATUS, im.JOB_SCAN_BUSY)
            host.r(im.SCAN_CTRL)
            host.w(im.SCAN_CTRL, control)
            host.r(im.MODE_STATUS, 0xF)
            host.w(im.TBL_SEL, im.TBL_DELAY)
            host.w(im.TBL_ADDR, im.delay_addr(im.BEAM_MAX, 0))
            host.w(im.TBL_DATA, 0)
            host.w(im.IRQ_STATUS, im.IRQ_CFG_REJECT)
        if item.get("delay_probe"):
            self.delay_probe()
        abort = item.get("abort")
        if abort:
            self.scan_abort(item, abort)
        elif item.get("wait", True):
            self.scan_wait(item)
        else:
            self.pending_scan = item

    def delay_probe(self):
        """While the scan runs, a scan-direction row answers PSLVERR both ways and a beam-set row
        does not."""
        host = self.host
        host.w(im.TBL_SEL, im.TBL_DELAY)
        host.w(im.TBL_ADDR, im.delay_addr(im.BEAM_MAX + 1, 2))
        host.r_error(im.TBL_DATA)
        host.w(im.TBL_DATA, 0x00000321)
        host.r(im.TBL_ADDR)
        host.w(im.TBL_ADDR, im.delay_addr(3, 0))
        host.w(im.TBL_DATA, 0x00FFF000)
        host.w(im.TBL_ADDR, im.delay_addr(3, 0))
        host.r(im.TBL_DATA)

    def scan_abort(self, item, abort):
        host, model = self.host, self.model
        limit = item.get("limit", JOB_CLOCKS)
        # A summed scan writes nothing until its sum, which may end the scan
        # before a reset lands, so it is aborted while the array computes.
        in_burst = not item.get("sum", 0)
        if in_burst:
            host.op(f"WAITAXI {AXI_WAIT}", AXI_WAIT)
        else:
            host.idle(SUM_ABORT_CLOCKS)
        if abort == "prepare":
            host.w(im.MODE_CMD, 1)
            host.r(im.MODE_STATUS, 0xF)
            host.poll(im.JOB_STATUS, 0, im.JOB_SCAN_BUSY, limit)
            host.op(f"AXIIDLE {limit}", limit)
            # A pending PREPARE refuses every later START, so a soft reset
            # clears it before the next scan.
            host.w(im.CTRL, model.ctrl | 2)
            host.op(f"SRSTWAIT {limit}", limit)
        elif abort == "soft_reset":
            host.w(im.CTRL, model.ctrl | 2)
            host.op(f"SRSTWAIT {limit}", limit)
            host.r(im.JOB_STATUS, 0x1F)
        elif abort == "reset":
            reset_wait = limit if in_burst else 0
            host.op(f"HARDRESET {reset_wait}", reset_wait)
            model.abort_jobs()
            for addr, mask in ((im.JOB_STATUS, 0x1F), (im.IRQ_STATUS, im.IRQ_BITS), (im.SCAN_CNT, 0xFFFFFFFF),
                               (im.SCAN_BASE, 0xFFFFFFFF), (im.CTRL, 0x7)):
                host.lines.append(f"R {addr:04X} 00000000 {mask:08X}")
            host.op("IDLE 200", 200)
            host.op("AXIIDLE 100", 100)
            host.memory_check(item["name"])
            self.model_reset = True
            return
        else:
            raise ValueError(f"abort {abort}")
        host.r(im.IRQ_STATUS, im.IRQ_SCAN_DONE | im.IRQ_SCAN_ERROR | im.IRQ_AXI_ERROR)
        host.w(im.IRQ_STATUS, im.IRQ_SCAN_ERROR | im.IRQ_SRST_DONE)
        host.r(im.SCAN_CNT)
        host.memory_check(item["name"])

    def scan_wait(self, item):
        host, model = self.host, self.model
        if item is None or model.scan is None:
            raise ValueError("no scan runs to wait for")
        self.pending_scan = None
        limit = item.get("limit", JOB_CLOCKS)
        host.op(f"POLLANY {im.IRQ_STATUS:04X} {im.IRQ_SCAN_DONE | im.IRQ_SCAN_ERROR:08X} {limit}", limit)
        job = model.scan
        model.finish_scan()
        status = host.r(im.IRQ_STATUS, im.IRQ_SCAN_DONE | im.IRQ_SCAN_ERROR | im.IRQ_AXI_ERROR)
        done = bool(status & im.IRQ_SCAN_DONE)
        if done != (item.get("expect", "done") == "done"):
            raise ValueError(f"scan {item['name']}: the model gives IRQ_STATUS {status:08X}")
        host.r(im.JOB_STATUS, 0x7)
        if done:
            host.op(f"SCANTIME {item.get('cycles', 0)}")
            host.r(im.SCAN_CNT)
        else:
            if item.get("irq"):
                host.op("IRQPIN 1")
            host.w(im.JOB_STATUS, im.JOB_AXI_ERROR)
            host.r(im.JOB_STATUS, 0x7)
        host.w(im.IRQ_STATUS, im.IRQ_SCAN_DONE | im.IRQ_SCAN_ERROR | im.IRQ_AXI_ERROR)
        if item.get("irq"):
            host.op("IRQPIN 0")
            host.w(im.IRQ_ENABLE, 0)
        self.clear_errors(item)
        # Peaks read the memory, so they come before the check clears it.
        if item.get("peaks"):
            self.scan_peaks(item, job)
        if item.get("groups"):
            self.scan_groups(item, job)
        else:
            host.memory_check(item["name"])

    def scan_period(self, item):
        """SCAN_CTRL with PERIOD, once the boundary of the frame before the pause has been decided."""
        host = self.host
        host.idle(DRAIN_CLOCKS)
        host.w(im.SCAN_BASE, item.get("base", 0x10000))
        host.w(im.SCAN_CTRL, (item.get("sum", 0) << 1) | ((item["dirs"] - 1) << 8) | (item["period"] << 16))
        host.r(im.SCAN_CTRL)

    def scheduled_wait(self, item):
        """The running scan, started by the boundary of the frame before the pause or by the host."""
        host, model = self.host, self.model
        if model.scan is None:
            raise ValueError(f"{item['name']}: no scheduled scan runs")
        limit = item.get("limit", JOB_CLOCKS)
        host.op(f"POLLANY {im.IRQ_STATUS:04X} {SCAN_BUSY_BITS:08X} {limit}", limit)
        model.finish_scan()
        host.r(im.IRQ_STATUS, SCAN_BUSY_BITS)
        host.r(im.JOB_STATUS, im.JOB_SCAN_BUSY)
        host.r(im.SCAN_CNT)
        host.w(im.IRQ_STATUS, im.IRQ_SCAN_DONE)
        host.memory_check(item["name"])

    def scan_refused(self, item):
        """A host START that keeps PERIOD, then a START refused while that scan runs, which
        changes PERIOD and so clears the count."""
        host, model = self.host, self.model
        host.idle(DRAIN_CLOCKS)
        kept = (model.scan_sum << 1) | ((item["dirs"] - 1) << 8) | (model.scan_period << 16)
        host.w(im.SCAN_BASE, item.get("base", 0x10000))
        host.w(im.SCAN_CTRL, kept | im.SCAN_START)
        if model.scan is None:
            raise ValueError(f"{item['name']}: the host START is refused by the model")
        host.w(im.SCAN_CTRL, (kept & 0xFFFF) | (item["period"] << 16) | im.SCAN_START)
        host.r(im.MODE_STATUS, 0xF)
        host.r(im.SCAN_CTRL)
        host.w(im.IRQ_STATUS, im.IRQ_CFG_REJECT)
        self.scheduled_wait(item)

    def scan_idle(self):
        """No scan may start at the boundary of the frame before the pause."""
        host, model = self.host, self.model
        if model.scan is not None:
            raise ValueError("a scheduled scan runs where the scenario expects none")
        host.idle(DRAIN_CLOCKS)
        host.r(im.JOB_STATUS, im.JOB_SCAN_BUSY)
        host.r(im.SCAN_CNT)

    def scan_dropped(self, item):
        """A scan that a mode command aborted: wait for its bursts, then check what it wrote."""
        host, model = self.host, self.model
        if model.scan is not None or self.pending_scan is None:
            raise ValueError(f"{item['name']}: no aborted scan to wait for")
        self.pending_scan = None
        limit = item.get("limit", JOB_CLOCKS)
        host.poll(im.JOB_STATUS, 0, im.JOB_SCAN_BUSY, limit)
        host.op(f"AXIIDLE {limit}", limit)
        host.r(im.IRQ_STATUS, im.IRQ_SCAN_DONE | im.IRQ_SCAN_ERROR | im.IRQ_AXI_ERROR)
        host.w(im.IRQ_STATUS, im.IRQ_SCAN_ERROR)
        host.r(im.SCAN_CNT)
        host.memory_check(item["name"])

    def scan_groups(self, item, job):
        """Scan under training: each group's image after any count of trained frames in a window.
        The frames that train during the scan are all zero, so the state depends on the count only."""
        model, host = self.model, self.host
        for beat in job.image:
            model.expect.pop(beat, None)
        segment = model.segments[-1]
        mode = segment.mode
        first = segment.selected[item["start_trained"]][0] if len(segment.selected) > item["start_trained"] else None
        zero_from = self.spec["segments"][-1].get("signal", {}).get("zero_from")
        # An analysis frame still sees 8 K - K/2 samples of earlier input, so
        # it is zero only that many hops after the input is.
        history = (8 * mode.k - mode.hop) // mode.hop
        if zero_from is None or (first is not None and first < zero_from + history):
            raise ValueError(f"frames that train during a grouped scan must be zero, but frame {first} "
                             f"holds input from before frame {zero_from}")
        groups = mode.k // scan.SCN_GROUP_BINS
        low = item["start_trained"]
        high = low + 2 * groups + item.get("slack", 4)
        state = item["start_state"] or sgr.TrainState(mode.n, mode.k)
        delays, fc_fs, eps, floor = scan.model_inputs(model, item["dirs"] - 1)
        zero = [(0, 0)] * mode.n
        lam = model.lam
        jobs = scan.jobs(item["base"], mode.k, item["dirs"], bool(item.get("sum", 0)))
        for count in range(low, high + 1):
            words = scan.spectrum(state, delays, fc_fs, eps, floor, mode.k)
            image = scan.image(words, item["base"])
            for group, (address, beats) in enumerate(jobs):
                host.images[f"{item['name']}_g{group}_t{count}"] = {
                    beat: (image[beat], True) for beat in range(address, address + beats)}
            state = copy.deepcopy(state)
            for bin_index in range(mode.k):
                state.train_row(bin_index, zero, lam)
        host.op(f"SCANGROUPS {item['name']} {groups} {low} {high} {mode.k} 2")
        host.op("MEMCLEAR")

    def scan_peaks(self, item, job):
        """Peaks of the thesis spectrum from memory against the float64 spectrum of the same rows."""
        thesis, model = self.thesis, self.model
        rows = mvdr.thesis_rows(thesis)
        want = mvdr.peak_angles(thesis, mvdr.thesis_reference(thesis, rows, model.eps, model.s_floor))
        words, _ = scan.model_scan(model, item["dirs"] - 1, item["base"])
        got = mvdr.peak_angles(thesis, scan.as_float(words[:, thesis.bin]))
        if any(abs(a - b) > 1.0 for a, b in zip(got, want)):
            raise ValueError(f"model peaks {got} are not within a grid step of float64 {want}")
        beat = item["base"] // im.BEAT_BYTES
        self.host.op(f"PEAKS {beat:07X} {thesis.bin} {item['dirs']} {want[0]:.0f} {want[1]:.0f} 1")

    def state_dump(self, item, local=None):
        host, model = self.host, self.model
        base = item.get("base", 0x40000)
        if item.get("hold") or item.get("settle"):
            self.settle(model.active)
        if item.get("hold"):
            # Frames selected from here on wait behind the dump's hold.
            model.hold_skips(model.segments[-1], local)
            self.dump_hold = model.segments[-1]
        host.w(im.SDUMP_BASE, base)
        self.error_range(item, base)
        if item.get("irq"):
            host.w(im.IRQ_ENABLE, im.IRQ_AXI_ERROR | im.IRQ_DUMP_DONE)
        host.w(im.DUMP_CTRL, model.dump_weights | im.DUMP_STATE)
        if model.sdump is None:
            raise ValueError(f"state dump {item['name']} is refused by the model")
        if item.get("checks"):
            host.r(im.JOB_STATUS, im.JOB_SDUMP_BUSY)
            host.r(im.DUMP_CTRL)
            host.w(im.DUMP_CTRL, model.dump_weights | im.DUMP_STATE)
            host.r(im.MODE_STATUS, 0xF)
            host.w(im.TBL_SEL, im.TBL_STATE)
            host.w(im.TBL_ADDR, 0)
            host.r_error(im.TBL_DATA)
            host.w(im.IRQ_STATUS, im.IRQ_CFG_REJECT)
        if item.get("wait", True):
            self.state_dump_wait(item)
        else:
            self.pending_sdump = item

    def state_dump_wait(self, item):
        host, model = self.host, self.model
        if item is None or model.sdump is None:
            raise ValueError("no state dump runs to wait for")
        self.pending_sdump = None
        self.dump_hold = None
        limit = item.get("limit", JOB_CLOCKS)
        model.finish_dump("state")
        host.poll(im.JOB_STATUS, 0, im.JOB_SDUMP_BUSY, limit)
        status = host.r(im.IRQ_STATUS, im.IRQ_DUMP_DONE | im.IRQ_AXI_ERROR)
        if bool(status & im.IRQ_DUMP_DONE) != (item.get("expect", "done") == "done"):
            raise ValueError(f"state dump {item['name']}: the model gives IRQ_STATUS {status:08X}")
        host.r(im.JOB_STATUS, item.get("status_mask", 0x1F))
        if not status & im.IRQ_DUMP_DONE:
            if item.get("irq"):
                host.op("IRQPIN 1")
            host.w(im.JOB_STATUS, im.JOB_AXI_ERROR)
            host.r(im.JOB_STATUS, 0x1F)
        host.w(im.IRQ_STATUS, im.IRQ_DUMP_DONE | im.IRQ_AXI_ERROR)
        if item.get("irq"):
            host.op("IRQPIN 0")
            host.w(im.IRQ_ENABLE, 0)
        self.clear_errors(item)
        # A dump that ends inside a running scan leaves its beats to the scan's check, which
        # then compares both images, so no scan beat is taken for a stray write.
        if item.get("check", True):
            host.memory_check(item["name"])

    def weight_dump_wait(self, item):
        """The dump reads one frame for every 32 weights at most, so it is waited for at a pause
        enough frames after the commit."""
        host, model = self.host, self.model
        job = model.wdump
        if job is None:
            raise ValueError(f"no weight dump runs at {item['name']}")
        mode = model.active
        frames = -(-mode.k * mode.n * mode.m // 32) + 2
        if model.frames_in - job.frame < frames:
            raise ValueError(f"the weight dump is waited for {model.frames_in - job.frame} frames after its "
                             f"commit, it may need {frames}")
        model.finish_dump("weight")
        host.poll(im.JOB_STATUS, 0, im.JOB_WDUMP_BUSY, item.get("limit", JOB_CLOCKS))
        host.r(im.IRQ_STATUS, im.IRQ_DUMP_DONE | im.IRQ_AXI_ERROR)
        host.w(im.IRQ_STATUS, im.IRQ_DUMP_DONE)
        host.memory_check(item["name"])

    def restart(self, mode, index):
        """A soft reset at the pause, after which the source sends the same mode again from a
        frame sync. Output frames still waiting for later input are lost with the datapath."""
        host, model = self.host, self.model
        if mode != self.segments[index - 1][1]:
            raise ValueError(f"segment {index} follows a soft reset and must keep the mode before it")
        if model.running is not None or model.scan is not None or model.sdump is not None or model.wdump is not None:
            raise ValueError(f"segment {index}: a job still runs at the soft reset")
        host.idle(DRAIN_CLOCKS)
        model.restart_allowed = True
        host.w(im.CTRL, model.ctrl | im.CTRL_SOFT_RESET)
        model.restart_allowed = False
        host.op(f"SRSTWAIT {JOB_CLOCKS}", JOB_CLOCKS)
        host.r(im.IRQ_STATUS, im.IRQ_SRST_DONE)
        host.w(im.IRQ_STATUS, im.IRQ_SRST_DONE)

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
        if self.refreshing:
            paused |= self.refresh_pauses()
        paused |= {item["at"] for item in self.jobs if item.get("at", "end") != "end"}
        paused |= set(self.spec.get("table_probes", []))
        lives = {seg["prepare_live"]["at"]: seg for _, _, seg in self.segments if "prepare_live" in seg}
        paused |= set(lives)
        if self.realign:
            self.check_realign(paused)
        frame = 0
        for index, (first, mode, seg) in enumerate(self.segments):
            if seg.get("signal", {}).get("kind") == "thesis":
                samples = np.asarray(self.thesis.samples, dtype=np.int64)
                if samples.shape != (seg["frames"] * mode.hop, mode.n, 2):
                    raise ValueError(f"the thesis stimulus has shape {samples.shape}")
            else:
                samples = make_signal(seg.get("signal", {}), seg["frames"] * mode.hop, mode.n, self.rng,
                                      mode.hop, self.fc_fs)
            if "zero_from" in seg.get("signal", {}):
                samples[seg["signal"]["zero_from"] * mode.hop:] = 0
            for local in range(seg["frames"]):
                if frame == 0:
                    self.mode_change(mode, seg, True)
                    if "lambda" in self.spec:
                        host.w(im.LAMBDA, self.spec["lambda"])
                    self.adaptive_setup()
                    self.scan_setup()
                    host.w(im.CTRL, self.ctrl_value())
                    if self.rates:
                        host.time(0)
                    if self.realign:
                        self.fresh = copy.deepcopy(self.model)
                if frame in paused:
                    host.at(frame)
                if frame > 0:
                    self.train_steps(frame, self.segments[index - 1 if local == 0 else index][1])
                    self.refresh_steps(frame, local, seg, mode)
                    self.job_steps(frame, local)
                    if frame in lives:
                        self.live_prepare(lives[frame]["prepare_live"])
                if local == 0 and index > 0:
                    self.model.set_skips(self.segments[index - 1][2].get("skips", 0))
                    near_end = "commit_near_end" in seg
                    if self.refreshing and not seg.get("during_refresh") and not near_end:
                        host.idle(DRAIN_CLOCKS)
                    if seg.get("soft_reset"):
                        self.restart(mode, index)
                    elif "prepare_live" in seg:
                        self.live_commit(mode, seg)
                    elif near_end:
                        self.commit_near_end(mode, seg)
                    elif "prepare_at" in seg:
                        self.commit_mode(seg)
                    else:
                        self.mode_change(mode, seg, False)
                if frame in prepares:
                    if prepares[frame] != index + 1 or local == 0:
                        raise ValueError(f"mode {prepares[frame]} is prepared at frame {frame}, "
                                         "which is not inside the mode before it")
                    _, next_mode, next_seg = self.segments[index + 1]
                    if self.refreshing:
                        host.idle(DRAIN_CLOCKS)
                    self.prepare_mode(next_mode, next_seg, False)
                if frame in commits:
                    self.frame_commit(frame, mode, commits[frame])
                self.frame_rejects(frame)
                self.shadow_busy(frame)
                self.table_probes(frame)

                block = samples[local * mode.hop:(local + 1) * mode.hop]
                tuser = self.tuser_of(frame, mode)
                self.model.refresh_outlasts = self.commit_follows(index, local)
                self.model.frame(block, tuser)
                if self.realign and frame > self.realign["frame"]:
                    self.fresh.frame(block, tuser)
                if local == 0 and self.refreshing:
                    self.model.segments[-1].skips = seg.get("skips", 0)
                if self.refreshing:
                    self.traffic_hold(index, local, frame)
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
                tx[lane] += tx_lines(y, lane, mode)
        self.switched = self.switches() if self.refreshing else []
        self.realigned = [[] for _ in range(im.LANES)]
        if self.realign:
            for mode, y in self.fresh.outputs():
                for lane in range(min(im.LANES, mode.m)):
                    self.realigned[lane] += tx_lines(y, lane, mode)

        # final checks
        host.end()
        if self.refreshing and self.refresh.get("end_wait"):
            # A boundary at the last frame: its commit waits for a frame that never comes.
            self.wait_refresh(self.frames, self.segments[-1][1])
        if self.refreshing:
            self.refresh_reads(self.segments[-1][1])
            self.measure_ops()
        skip_range = self.spec.get("train_skips")
        self.check_skip_range()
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
        # A refresh whose commit frame is not fixed may still hold its beams ready at the end.
        windowed = any(refresh.window != 1 for segment in self.model.segments for refresh in segment.refreshes)
        host.r(im.WSTATUS, 0xFF00 if windowed or not self.model.counts_known else 0xFFFF)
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
        self.model.traffic_ended = True
        self.job_steps("end", None)
        if self.model.expect:
            raise ValueError("the scenario leaves expected memory beats unchecked")
        self.rx, self.tx = rx, tx

    def check_realign(self, paused):
        """The source runs on through the reset and ingress locks again at the frame after
        realign.frame, so the block starts over there with the settings it had at ENABLE."""
        frame = self.realign["frame"]
        if len(self.segments) != 1 or self.training or self.refreshing or self.jobs:
            raise ValueError("a realignment scenario has one mode without training, refreshes or jobs")
        if paused or self.faults or "lead" in self.spec or self.spec.get("commits"):
            raise ValueError("a realignment scenario has no pauses, commits, sync faults or lead beats")
        if frame < im.SYN_FRAMES or frame + 1 + im.SYN_FRAMES > self.frames:
            raise ValueError(f"realignment at frame {frame} leaves no output before or after it")

    def closing_train_reads(self, skip_range):
        host = self.host
        if skip_range is None:
            self.train_reads(host)
        else:
            counts = range(skip_range["min"], skip_range["max"] + 1)
            # Every variant of a state readback retrains the model, so only counter reads take a wide range.
            if len(counts) > VARIANTS_MAX and "state_readback" in self.spec:
                raise ValueError(f"at most {VARIANTS_MAX} skip counts can be replayed with a state readback")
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
        """Files of the scenario in folder out.

        A refresh that the host waits for (the refresh key's wait frames) has its commit ride the
        wait frame, which is the one after its boundary, and tx<l>.txt gives its outputs. Any
        other refresh's commit rides one of the window frames after its boundary, and tx<l>.txt
        gives the outputs for the earliest. When the next boundary comes within the window, the
        candidates end 14 frames before it, so that no output sample depends on both commits, and
        that boundary starts a refresh. switch.txt then lists, per such refresh,
        `SWITCH r <first frame> <W>` and, per output lane, `REGION <lane> <first beat> <beats>`
        over the beats that depend on the commit frame. sw<r>_<v>_tx<l>.txt holds those beats, in
        the format of tx<l>.txt, for the commit riding frame first frame + v.

        refresh.txt lists every refresh in order, as
        `REFRESH r <segment> <boundary frame of the segment> <boundary input frame> <mask> <EPS> <S_FLOOR>`,
        then the state it solved, `S <bin> <row j> <column i> <word 0> .. <word 3>` in the words
        of the state table for rows and columns below N, then the weights it wrote,
        `W <beam> <bin k> <element> <data>` with data as TBL_DATA packs a weight. Boundaries that
        start nothing are listed as `BOUNDARY <segment> <frame> <outcome>`, the outcome being
        skip, empty, or either when the outcome depends on timing but the weights would not change.

        meta.txt adds `switch_window W`, `refreshes <count>` and `refresh<r> <boundary input frame>
        <mask>` per refresh.
        """
        os.makedirs(out, exist_ok=True)
        with open(os.path.join(out, "host.txt"), "w") as handle:
            handle.write("\n".join(self.host.lines) + "\n")
        for lane in range(im.LANES):
            with open(os.path.join(out, f"rx{lane}.txt"), "w") as handle:
                handle.write("\n".join(self.rx[lane]) + ("\n" if self.rx[lane] else ""))
            with open(os.path.join(out, f"tx{lane}.txt"), "w") as handle:
                handle.write("\n".join(self.tx[lane]) + ("\n" if self.tx[lane] else ""))
            if self.realign:
                with open(os.path.join(out, f"rtx{lane}.txt"), "w") as handle:
                    handle.write("\n".join(self.realigned[lane]) + ("\n" if self.realigned[lane] else ""))
        if self.floats:
            with open(os.path.join(out, "float.txt"), "w") as handle:
                for bin_index, n, bound, want in self.floats:
                    handle.write(f"FLOAT {bin_index} {n} {bound:.6e}\n")
                    for value in want.flatten():
                        handle.write(f"{value.real:.17e} {value.imag:.17e}\n")
        if self.refreshing:
            self.write_refreshes(os.path.join(out, "refresh.txt"))
            self.write_switches(out)
        for name, image in self.host.images.items():
            with open(os.path.join(out, f"mem_{name}.txt"), "w") as handle:
                switch = self.host.switches.get(name, {})
                for beat, (data, written) in sorted(image.items()):
                    line = f"{beat:07X} {data:032X} {int(written)}"
                    if beat in switch:
                        line += f" {switch[beat]:032X}"
                    handle.write(line + "\n")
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
            if self.realign:
                handle.write(f"realign_frame {self.realign['frame']}\n")
                for lane in range(im.LANES):
                    handle.write(f"rtx{lane}_count {len(self.realigned[lane])}\n")
                handle.write(f"realign_in_frames {self.fresh.read(im.IN_FRAME_CNT)[0]}\n")
                handle.write(f"realign_out_frames {self.fresh.read(im.OUT_FRAME_CNT)[0]}\n")
            if self.refreshing:
                handle.write(f"switch_window {self.window}\n")
                refreshes = list(self.refreshes())
                handle.write(f"refreshes {len(refreshes)}\n")
                for number, (index, first, refresh) in enumerate(refreshes):
                    handle.write(f"refresh{number} {first + refresh.frame} {refresh.beams:02X}\n")

    def refreshes(self):
        for index, ((first, _, _), segment) in enumerate(zip(self.segments, self.model.segments)):
            for refresh in segment.refreshes:
                yield index, first, refresh

    def write_switches(self, out):
        lines = []
        for number, first_frame, variants, mode, index, start, count in self.switched:
            lines.append(f"SWITCH {number} {first_frame} {len(variants)}")
            for lane in range(min(im.LANES, mode.m)):
                lines.append(f"REGION {lane} {self.beat_offset(index, lane) + start} {count}")
                for variant, y in enumerate(variants):
                    with open(os.path.join(out, f"sw{number}_{variant}_tx{lane}.txt"), "w") as handle:
                        handle.write("\n".join(tx_lines(y, lane, mode, start, count)) + "\n")
        if lines:
            with open(os.path.join(out, "switch.txt"), "w") as handle:
                handle.write("\n".join(lines) + "\n")

    def write_refreshes(self, path):
        with open(path, "w") as handle:
            for index, segment in enumerate(self.model.segments):
                for frame, outcome in segment.boundaries:
                    if outcome != "refresh":
                        handle.write(f"BOUNDARY {index} {frame} {outcome}\n")
            for number, (index, first, refresh) in enumerate(self.refreshes()):
                eps, floor = refresh.loading
                handle.write(f"REFRESH {number} {index} {refresh.frame} {first + refresh.frame} "
                             f"{refresh.beams:02X} {eps:04X} {floor:04X}\n")
                state = refresh.state
                for bin_index in range(state.k):
                    for row in range(state.n):
                        for column in range(state.n):
                            words = " ".join(f"{word:08X}" for word in state.words(bin_index, row, column))
                            handle.write(f"S {bin_index} {row} {column} {words}\n")
                for beam, weights in sorted(refresh.weights.items()):
                    for bin_index in range(weights.shape[0]):
                        for element in range(weights.shape[1]):
                            data = sgr.weight_word(weights[bin_index, element])
                            handle.write(f"W {beam} {bin_index} {element} {data:08X}\n")


# STREAMS AHEAD OF THE SCENARIO
# Frames ahead of a scenario are numbered from PREROLL_BASE, so a pause at frame -1 lets all of
# them run and none of the scenario's.
PREROLL_BASE = -1000


def reset_mode_frames(count, rng):
    """Input of the reset mode (N = 4, K = 16, P = 1) on lanes 0 to 3."""
    reset = Mode()
    lines = [[] for _ in range(im.LANES)]
    for frame in range(count):
        for lane in range(im.LANES):
            lines[lane].append(f"F {PREROLL_BASE + frame}")
        for snapshot in range(reset.hop):
            for lane in range(reset.n):
                lines[lane].append(f"{int(snapshot == 0)} {int(rng.integers(0, 1 << 32)):08X}")
    return lines


def reset_mode_commit(lines):
    """Zero weights of beam 0 in the reset mode and their WCOMMIT, ahead of the first mode
    command, so that the commit rides the first frame after rst_n. The reset mode's tables are
    never loaded, and zero weights keep its output at zero whatever they hold."""
    reset = Mode()
    writes = [f"W {im.TBL_SEL:04X} {im.TBL_WEIGHT:08X}"]
    for bin_index in range(reset.k):
        writes.append(f"W {im.TBL_ADDR:04X} {im.entry_addr(0, bin_index, 0):08X}")
        writes += [f"W {im.TBL_DATA:04X} 00000000"] * reset.n
    writes.append(f"W {im.WCOMMIT:04X} 00000001")
    first = next(index for index, line in enumerate(lines) if line.startswith(f"W {im.MODE_CMD:04X}"))
    return lines[:first] + writes + lines[first:]


def shift_frames(lines):
    shifted = []
    for line in lines:
        word = line.split()
        if word and word[0] in ("F", "AT"):
            line = f"{word[0]} {PREROLL_BASE + int(word[1])}"
        shifted.append(line)
    return shifted


def after_reset_program(lines):
    """The scenario's program from its weight writes on, without mode commands. Interrupt bits
    that the run ahead of the reset sets are left out of the closing read."""
    start = lines.index(f"W {im.TBL_SEL:04X} {im.TBL_WEIGHT:08X}")
    kept = []
    skip_read = False
    for line in lines[start:]:
        word = line.split()
        if word[:2] == ["W", f"{im.MODE_CMD:04X}"]:
            skip_read = True
            continue
        if skip_read and word[:2] == ["R", f"{im.MODE_STATUS:04X}"]:
            skip_read = False
            continue
        # The generation and table bank depend on the commits ahead of the reset.
        ignored = {im.IRQ_STATUS: im.IRQ_MODE_DONE | im.IRQ_SRST_DONE | im.IRQ_COMMIT_DONE,
                   im.STATUS: 0x100, im.ACTIVE0: 0x80000000}
        address = int(word[1], 16) if word[0] == "R" else None
        if address in ignored:
            mask = int(word[3], 16) & ~ignored[address]
            line = f"R {word[1]} {int(word[2], 16) & mask:08X} {mask:08X}"
        kept.append(line)
    return kept


def add_streams_ahead(spec, scenario):
    """Reset-mode frames ahead of the first PREPARE, or a whole run ahead of a soft reset."""
    meta = []
    if "preroll" in spec:
        ahead = reset_mode_frames(spec["preroll"], np.random.default_rng(spec.get("seed", 1) + 1))
        scenario.rx = [lines + rx for lines, rx in zip(ahead, scenario.rx)]
        meta.append(f"preroll {spec['preroll']}")
        if spec.get("preroll_commit"):
            scenario.host.lines = reset_mode_commit(scenario.host.lines)
    if "srst_race" in spec:
        race = spec["srst_race"]
        before = Scenario({"seed": spec.get("seed", 1) + 1, "sink": spec.get("sink", "full"),
                           "segments": race["segments"]}, scenario.cases)
        before.run()
        program = before.host.lines[:before.host.lines.index("END")]
        scenario.host.lines = shift_frames(program) + ["AT -1"] + after_reset_program(scenario.host.lines)
        scenario.rx = [shift_frames(lines) + rx for lines, rx in zip(before.rx, scenario.rx)]
        meta.append(f"race_frame {PREROLL_BASE + before.segments[-1][0]}")
        meta.append(f"race_cycles {before.cycles_max()}")
    return meta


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
    extra = add_streams_ahead(spec, scenario)
    scenario.write(args.out)
    if extra:
        with open(os.path.join(args.out, "meta.txt"), "a") as handle:
            handle.write("\n".join(extra) + "\n")
    counts = " ".join(str(len(lane)) for lane in scenario.tx)
    print(f"{os.path.basename(args.scenario)}: {scenario.frames} frames, tx beats {counts}")


if __name__ == "__main__":
    main()

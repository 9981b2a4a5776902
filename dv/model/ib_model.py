import copy
from dataclasses import dataclass, field, replace

import numpy as np

import dump
import fixed
import scan
import sgr
import slv
import stg

LANES = 4
SYN_FRAMES = 16

# BUILD LIMITS
BEAM_MAX = 8
ELEM_MAX = 16
KLOG_MAX = 7
K_MAX = 1 << KLOG_MAX
PROTO_MAX = 8 * K_MAX
WEIGHTS_PER_BANK = 4096
STATE_ENTRIES_MAX = 8704
ELEM_BITS = 4
BIN_BITS = 7
BEAM_BITS = 3


def use_reduced_build():
    """Limits of a build with IB_REDUCED defined, which moves the table address fields too."""
    global BEAM_MAX, ELEM_MAX, KLOG_MAX, K_MAX, PROTO_MAX, WEIGHTS_PER_BANK, STATE_ENTRIES_MAX
    global ELEM_BITS, BIN_BITS, BEAM_BITS, ENTRY_BITS, DELAY_ROWS
    BEAM_MAX, ELEM_MAX, KLOG_MAX = 4, 8, 5
    DELAY_ROWS = BEAM_MAX + SCAN_DIRS
    scan.SCAN_ROW0 = BEAM_MAX
    K_MAX = 1 << KLOG_MAX
    PROTO_MAX = 8 * K_MAX
    WEIGHTS_PER_BANK = K_MAX * ELEM_MAX * BEAM_MAX
    STATE_ENTRIES_MAX = K_MAX * ELEM_MAX * (ELEM_MAX + 1) // 2
    ELEM_BITS, BIN_BITS, BEAM_BITS = 3, 5, 2
    ENTRY_BITS = (1 << (ELEM_BITS + BIN_BITS + BEAM_BITS)) - 1


def entry_addr(beam, bin_index, element):
    return (beam << (ELEM_BITS + BIN_BITS)) | (bin_index << ELEM_BITS) | element


def entry_fields(addr):
    element = addr & ((1 << ELEM_BITS) - 1)
    bin_index = (addr >> ELEM_BITS) & ((1 << BIN_BITS) - 1)
    beam = (addr >> (ELEM_BITS + BIN_BITS)) & ((1 << BEAM_BITS) - 1)
    return element, bin_index, beam


def delay_addr(row, element):
    return (row << ELEM_BITS) | element


def delay_fields(addr):
    return (addr >> ELEM_BITS) & 0x1FF, addr & ((1 << ELEM_BITS) - 1)


def state_addr(bin_index, row, column, word=0):
    return (bin_index << (2 + 2 * ELEM_BITS)) | (row << (2 + ELEM_BITS)) | (column << 2) | word


def state_fields(addr):
    mask = (1 << ELEM_BITS) - 1
    return addr & 3, (addr >> 2) & mask, (addr >> (2 + ELEM_BITS)) & mask, addr >> (2 + 2 * ELEM_BITS)


# REGISTER OFFSETS
ID = 0x000
VERSION = 0x004
CTRL = 0x008
STATUS = 0x00C
MODE0 = 0x010
MODE1 = 0x014
MODE_CMD = 0x018
MODE_STATUS = 0x01C
ACTIVE0 = 0x020
ACTIVE1 = 0x024
WCOMMIT = 0x028
WSTATUS = 0x02C
FREEZE = 0x030
OVERRIDE = 0x034
EFFECTIVE = 0x038
TBL_SEL = 0x040
TBL_ADDR = 0x044
TBL_DATA = 0x048
IRQ_STATUS = 0x050
IRQ_ENABLE = 0x054
SYNC_ERR_CNT = 0x060
IN_FRAME_CNT = 0x064
OUT_FRAME_CNT = 0x068
DROP_CNT = 0x070
UPDATE_PERIOD = 0x080
LAMBDA = 0x084
EPS = 0x088
S_FLOOR = 0x08C
FC_FS = 0x090
JOB_STATUS = 0x0A4
REFRESH_SKIP_CNT = 0x0A8
TRAIN_SKIP_CNT = 0x0AC
TRAIN_ROW_CNT = 0x0B0
REFRESH_CNT = 0x0B4
REFRESH_CYCLES = 0x0B8
SCAN_CTRL = 0x094
SCAN_BASE = 0x098
DUMP_CTRL = 0x09C
WDUMP_BASE = 0x0A0
SDUMP_BASE = 0x0BC
SCAN_CNT = 0x0C0
SCAN_CYCLES = 0x0C4

# IRQ BITS
IRQ_CFG_REJECT = 1 << 0
IRQ_SYNC_ERR = 1 << 1
IRQ_EGRESS_DROP = 1 << 2
IRQ_MODE_DONE = 1 << 3
IRQ_COMMIT_DONE = 1 << 4
IRQ_SRST_DONE = 1 << 5
IRQ_REFRESH_DONE = 1 << 8
IRQ_REFRESH_SKIP = 1 << 9
IRQ_SCAN_DONE = 1 << 10
IRQ_AXI_ERROR = 1 << 11
IRQ_TRAIN_SKIP = 1 << 12
IRQ_SCAN_ERROR = 1 << 13
IRQ_DUMP_DONE = 1 << 14
IRQ_BITS = 0x7F3F  # bits that exist in IRQ_STATUS and IRQ_ENABLE

# CONTROL AND STATUS BITS
CTRL_ENABLE = 1 << 0
CTRL_SOFT_RESET = 1 << 1
CTRL_TRAIN_EN = 1 << 2
STATUS_TRAIN_BUSY = 1 << 5
JOB_REFRESH_BUSY = 1 << 0
JOB_SCAN_BUSY = 1 << 1
JOB_AXI_ERROR = 1 << 2
JOB_WDUMP_BUSY = 1 << 3
JOB_SDUMP_BUSY = 1 << 4
SCAN_START = 1 << 0
SCAN_SUM = 1 << 1
DUMP_WEIGHTS = 1 << 0
DUMP_STATE = 1 << 1
REASON_BASE = 12
REASON_JOB = 13
BEAT_BYTES = 16

# TABLES
TBL_AFB = 0
TBL_SFB = 1
TBL_CAL = 2
TBL_WEIGHT = 3
TBL_DELAY = 4
TBL_STATE = 5
TBL_ADDR_BITS = 0x1FFFF
ENTRY_BITS = 0x3FFF  # element, bin and beam fields of the other tables
LAMBDA_RESET = 0xFF00
EPS_RESET = 0x0010
S_FLOOR_RESET = 0x0001

# DELAY TABLE
SCAN_DIRS = 256
DELAY_ROWS = BEAM_MAX + SCAN_DIRS  # beam sets, then scan directions
DELAY_W = 24

COUNT_MAX = (1 << 32) - 1
CHANGE_END_MARGIN = 16  # clocks of egress and handshakes on top of the unit latencies
SKIP_FIRST = 2  # skips start at the third selected frame of a mode start or soft reset
LAYOUT_COPY_FRAMES = 2  # the copied frame and the edge after it, with a frame of margin


@dataclass(frozen=True)
class Mode:
    n: int = 4
    klog: int = 4
    m: int = 1
    p: int = 1
    r: int = 1
    train: int = 0
    tbl_sel: int = 0

    @property
    def k(self):
        return 1 << self.klog

    @property
    def hop(self):
        return self.k // 2

    @property
    def columns(self):
        return (self.n + 3) // 4

    def mode0(self):
        return self.n | (self.klog << 8) | (self.m << 16) | (self.train << 24)

    def mode1(self):
        return self.p | (self.r << 16)

    @staticmethod
    def from_regs(mode0, mode1):
        return Mode(n=mode0 & 0x1F, klog=(mode0 >> 8) & 0x7, m=(mode0 >> 16) & 0xF,
                    train=(mode0 >> 24) & 1, p=mode1 & 0x1FFF, r=(mode1 >> 16) & 0x1FFF)


def legality(mode, in_flight=False):
    """Lowest failing rule code, 0 when legal."""
    n, k, m, p, r = mode.n, 1 << mode.klog, mode.m, mode.p, mode.r
    rules = [
        2 <= n <= ELEM_MAX,
        4 <= mode.klog <= KLOG_MAX,
        1 <= m <= BEAM_MAX,
        1 <= p <= 4096,
        1 <= r <= 4096,
        p >= (n + 3) // 4,
        2 * n * m <= 32 * p,
        k * n * m <= WEIGHTS_PER_BANK,
        mode.train == 0 or k * n * (n + 1) // 2 <= STATE_ENTRIES_MAX,
        mode.train == 0 or r * p >= 2 * ((n + 8 + 1) // 2),
        not in_flight,
    ]
    for code, ok in enumerate(rules, start=1):
        if not ok:
            return code
    return 0


def lane_columns(n):
    """(column, lane) of every element in element order."""
    return [(element // LANES, element % LANES) for element in range(n)]


@dataclass(eq=False)
class Segment:
    """Frames of one mode, from its first frame."""

    mode: Mode
    h: np.ndarray
    g: np.ndarray
    cal: np.ndarray
    inputs: list = field(default_factory=list)
    weights: list = field(default_factory=list)
    ended: bool = False
    selected: list = field(default_factory=list)  # (frame, LAMBDA) of every selected frame
    skips: int = 0
    skip_first: int = SKIP_FIRST  # index in selected of the first skipped frame
    settled: int = None  # first frame whose boundary surely comes after the change has ended
    trainer: tuple = None  # (trained frames, TrainState) from the last call
    last_boundary: int = 0  # frame of the last update boundary, 0 at the mode start
    boundaries: list = field(default_factory=list)  # (frame, outcome) of every update boundary
    refreshes: list = field(default_factory=list)

    @property
    def frames(self):
        return len(self.inputs)

    def complete_samples(self):
        if self.ended:
            return self.frames * self.mode.hop
        return max(0, self.frames - (SYN_FRAMES - 1)) * self.mode.hop

    def trained(self):
        """(frame, LAMBDA) of the selected frames that were not skipped."""
        return [item for index, item in enumerate(self.selected)
                if not self.skip_first <= index < self.skip_first + self.skips]


@dataclass
class Refresh:
    """One refresh: its boundary frame in the segment, the solve set, the state it solved and the
    weights it wrote. before holds each beam's weights in use at the boundary (None when not
    valid), so outputs can be formed for any switch frame."""

    frame: int
    beams: int
    state: object
    weights: dict
    before: dict
    loading: tuple  # (EPS, S_FLOOR) sampled at the start
    window: int = 0  # frames in which its commit may ride, 0 for the model's switch window


@dataclass
class Job:
    """A scan or dump between its start and the host's wait for its end: the writer jobs in order
    (beat address, beats) and the memory image they write."""

    kind: str
    jobs: list
    image: dict
    frame: int = 0  # input frames at the start, for a weight dump
    switch: dict = None  # image after a host commit during a weight dump


class TableError(Exception):
    pass


class TimingError(Exception):
    """An outcome that depends on clock timing the model does not have."""


class IbModel:
    """Bit-exact transaction-level model: APB accesses and whole input frames."""

    def __init__(self, fmt=fixed.SPEC):
        self.fmt = fmt

        # registers
        self.ctrl = 0
        self.mode0 = Mode().mode0()
        self.mode1 = Mode().mode1()
        self.reason = 0
        self.freeze = 0
        self.override = 0xFF
        self.eff_freeze = 0
        self.eff_override = 0xFF
        self.tbl_sel = 0
        self.tbl_addr = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.sync_err_cnt = 0
        self.in_frame_cnt = 0
        self.out_frame_base = 0
        self.drop_cnt = [0] * LANES
        self.lam = LAMBDA_RESET
        self.skip_base = 0
        self.row_base = 0
        self.array_busy = False  # set by the host program around a read it times into training

        # adaptive core registers
        self.update_period = 0
        self.eps = EPS_RESET
        self.s_floor = S_FLOOR_RESET
        self.fc_fs = 0
        self.refresh_cnt = 0
        self.refresh_skip_cnt = 0
        self.switch_window = 1  # frames in which a refresh's commit may ride, from the one after its boundary
        self.last_refresh = None  # input frame count at the boundary of the newest refresh not aborted
        self.running = None  # refresh started and not yet done: (segment, Refresh)
        self.refresh_outlasts = False  # the running refresh is still busy when the next frame enters
        self.last_weights = None
        self.last_segment = None
        self.counts_known = True  # False once a boundary's outcome depends on timing
        self.frames_in = 0

        # scan and dump registers
        self.scan_sum = 0
        self.scan_last_dir = 0
        self.scan_period = 0
        self.scan_count = 0  # decided boundaries since the last scheduled start or clear
        self.scan_base = 0
        self.dump_weights = 0
        self.wdump_base = 0
        self.sdump_base = 0
        self.scan_cnt = 0
        self.axi_error = False
        self.scan = None  # Job of the running scan
        self.sdump = None
        self.wdump = None
        self.refresh_commit = False  # a refresh's commit rides the next flip
        self.axi_error_beats = None  # (first, last) beat addresses that answer an error
        self.expect = {}  # beat address: (128-bit data, written for sure)
        self.expect_switch = {}  # beat address: data from the switch word on
        self.traffic_ended = False
        self.store_swept = False
        self.restart_allowed = False  # the host program resets at a pause and then sends the mode again
        self.restart = False  # the next frame starts a new segment of the same mode

        # mode control
        self.gen = 0
        self.modes = [Mode(), Mode()]
        self.prepared = None
        self.change = None
        self.in_flight = False
        self.locked = False
        self.layout_ready = True
        self.layout_frames = 0  # frames since a PREPARE that found valid beams in both banks

        # tables, None where never written
        self.proto = [[[None] * PROTO_MAX for _ in range(2)] for _ in range(2)]
        self.cal = [[[None] * ELEM_MAX for _ in range(K_MAX)] for _ in range(2)]
        self.wbank = [[{} for _ in range(BEAM_MAX)] for _ in range(2)]
        self.delay = [[None] * ELEM_MAX for _ in range(DELAY_ROWS)]

        # beams
        self.beam_gen = [0] * BEAM_MAX
        self.beam_valid = [0] * BEAM_MAX
        self.beam_ready = [0] * BEAM_MAX
        self.commit_pending = False

        # data
        self.segments = []

    # MODE HELPERS
    @property
    def active(self):
        return self.modes[self.gen]

    def layout_mode(self):
        if self.prepared is not None:
            return self.prepared
        return self.active

    def shadow_bank(self):
        return 1 - self.active.tbl_sel if self.change is None else 1 - self.change[0].tbl_sel

    # APB
    def write(self, addr, data):
        """Returns True when the access answers PSLVERR."""
        addr &= 0xFFFC
        if addr == CTRL:
            if data & 2:
                self.soft_reset()
            self.ctrl = data & (CTRL_ENABLE | CTRL_TRAIN_EN)
            # Ingress searches for sync after a soft reset, and the model has one only after the
            # traffic, so no frame locks it again.
            if self.ctrl & CTRL_ENABLE and not data & 2:
                self.locked = True
            return False
        if addr in (MODE0, MODE1) and self.prepared is not None:
            return True
        if addr == MODE0:
            self.mode0 = data & 0x010F071F
            return False
        if addr == MODE1:
            self.mode1 = data & 0x1FFF1FFF
            return False
        if addr == LAMBDA:
            self.lam = data & 0xFFFF
            return False
        if addr == UPDATE_PERIOD:
            self.update_period = data & 0xFFFF
            return False
        if addr == EPS:
            self.eps = data & 0xFFFF
            return False
        if addr == S_FLOOR:
            self.s_floor = data & 0xFFFF
            return False
        if addr == FC_FS:
            self.fc_fs = data & 0xFFFFFFFF
            return False
        if addr == REFRESH_SKIP_CNT:
            self.refresh_skip_cnt = 0
            return False
        if addr == SCAN_CTRL:
            period = (data >> 16) & 0xFF
            if period != self.scan_period:
                self.scan_count = 0
            self.scan_sum = (data >> 1) & 1
            self.scan_last_dir = (data >> 8) & 0xFF
            self.scan_period = period
            return self.start_scan() if data & SCAN_START else False
        if addr in (SCAN_BASE, WDUMP_BASE, SDUMP_BASE):
            if data & 0xF:
                self.reject(REASON_BASE)
                return True
            setattr(self, {SCAN_BASE: "scan_base", WDUMP_BASE: "wdump_base", SDUMP_BASE: "sdump_base"}[addr], data)
            return False
        if addr == DUMP_CTRL:
            self.dump_weights = data & DUMP_WEIGHTS
            return self.start_sdump() if data & DUMP_STATE else False
        if addr == SCAN_CNT:
            self.scan_cnt = 0
            return False
        if addr == JOB_STATUS:
            if data & JOB_AXI_ERROR:
                self.axi_error = False
            return False
        if addr == REFRESH_CNT:
            self.refresh_cnt = 0
            return False
        if addr == TRAIN_SKIP_CNT:
            self.skip_base = self.skips_total()
            return False
        if addr == TRAIN_ROW_CNT:
            self.row_base = self.rows_total()
            return False
        if addr == MODE_CMD:
            self.mode_command(data)
            return False
        if addr == WCOMMIT:
            if not self.layout_ready:
                return True
            self.weight_commit(data & 0xFF)
            return False
        if addr == FREEZE:
            self.freeze = data & 0xFF
            self.update_effective()
            return False
        if addr == OVERRIDE:
            self.override = data & 0xFF
            self.update_effective()
            return False
        if addr == TBL_SEL:
            self.tbl_sel = data & 0x7
            return False
        if addr == TBL_ADDR:
            self.tbl_addr = data & TBL_ADDR_BITS
            return False
        if addr == TBL_DATA:
            return self.table_write(data)
        if addr == IRQ_STATUS:
            self.irq_status &= ~data
            return False
        if addr == IRQ_ENABLE:
            self.irq_enable = data & IRQ_BITS
            return False
        if addr == SYNC_ERR_CNT:
            self.sync_err_cnt = 0
            return False
        if addr == IN_FRAME_CNT:
            self.in_frame_cnt = 0
            return False
        if addr == OUT_FRAME_CNT:
            self.out_frame_base = self.out_frames_total()
            return False
        if DROP_CNT <= addr < DROP_CNT + 4 * LANES:
            self.drop_cnt[(addr - DROP_CNT) // 4] = 0
            return False
        if addr in (ID, VERSION, STATUS, MODE_STATUS, ACTIVE0, ACTIVE1, WSTATUS, EFFECTIVE,
                    REFRESH_CYCLES, SCAN_CYCLES):
            return False
        return True

    def read(self, addr):
        """Returns (data, pslverr)."""
        addr &= 0xFFFC
        if addr == ID:
            return 0x49424D56, False
        if addr == VERSION:
            return 0x00010000, False
        if addr == CTRL:
            return self.ctrl, False
        if addr == STATUS:
            value = (int(self.in_flight) | (int(self.prepared is not None) << 1)
                     | (int(self.locked) << 3) | (int(self.layout_ready) << 4) | (self.gen << 8))
            if self.array_busy:
                value |= STATUS_TRAIN_BUSY
            return value, False
        if addr == MODE0:
            return self.mode0, False
        if addr == MODE1:
            return self.mode1, False
        if addr == MODE_CMD:
            return 0, False
        if addr == MODE_STATUS:
            return self.reason, False
        if addr == ACTIVE0:
            mode = self.active if self.change is None else self.change[0]
            return mode.mode0() | (mode.tbl_sel << 31), False
        if addr == ACTIVE1:
            mode = self.active if self.change is None else self.change[0]
            return mode.mode1(), False
        if addr == WSTATUS:
            value = 0
            for beam in range(BEAM_MAX):
                value |= (self.beam_ready[beam] << beam) | (self.beam_valid[beam] << (8 + beam))
                value |= self.beam_gen[beam] << (16 + beam)
            return value, False
        if addr == FREEZE:
            return self.freeze, False
        if addr == OVERRIDE:
            return self.override, False
        if addr == EFFECTIVE:
            return self.eff_freeze | (self.eff_override << 8), False
        if addr == TBL_SEL:
            return self.tbl_sel, False
        if addr == TBL_ADDR:
            return self.tbl_addr, False
        if addr == TBL_DATA:
            return self.table_read()
        if addr == IRQ_STATUS:
            return self.irq_status, False
        if addr == IRQ_ENABLE:
            return self.irq_enable, False
        if addr == SYNC_ERR_CNT:
            return self.sync_err_cnt, False
        if addr == IN_FRAME_CNT:
            return self.in_frame_cnt, False
        if addr == OUT_FRAME_CNT:
            total = self.out_frames_total()
            return min(COUNT_MAX, total - self.out_frame_base), False
        if DROP_CNT <= addr < DROP_CNT + 4 * LANES:
            lane = (addr - DROP_CNT) // 4
            return self.drop_cnt[lane], False
        if addr == LAMBDA:
            return self.lam, False
        if addr == UPDATE_PERIOD:
            return self.update_period, False
        if addr == EPS:
            return self.eps, False
        if addr == S_FLOOR:
            return self.s_floor, False
        if addr == FC_FS:
            return self.fc_fs, False
        if addr == JOB_STATUS:
            value = int(self.running is not None) | (JOB_SCAN_BUSY if self.scan else 0)
            value |= JOB_AXI_ERROR if self.axi_error else 0
            value |= JOB_WDUMP_BUSY if self.wdump or self.wdump_pending() else 0
            value |= JOB_SDUMP_BUSY if self.sdump else 0
            return value, False
        if addr == SCAN_CTRL:
            return (self.scan_sum << 1) | (self.scan_last_dir << 8) | (self.scan_period << 16), False
        if addr == SCAN_BASE:
            return self.scan_base, False
        if addr == DUMP_CTRL:
            return self.dump_weights, False
        if addr == WDUMP_BASE:
            return self.wdump_base, False
        if addr == SDUMP_BASE:
            return self.sdump_base, False
        if addr == SCAN_CNT:
            return min(COUNT_MAX, self.scan_cnt), False
        if addr == SCAN_CYCLES:
            raise TimingError("SCAN_CYCLES counts clocks, which the model does not have")
        if addr == REFRESH_SKIP_CNT:
            return min(COUNT_MAX, self.refresh_skip_cnt), False
        if addr == REFRESH_CNT:
            return min(COUNT_MAX, self.refresh_cnt), False
        if addr == REFRESH_CYCLES:
            raise TimingError("REFRESH_CYCLES counts clocks, which the model does not have")
        if addr == TRAIN_SKIP_CNT:
            return min(COUNT_MAX, self.skips_total() - self.skip_base), False
        if addr == TRAIN_ROW_CNT:
            return min(COUNT_MAX, self.rows_total() - self.row_base), False
        return 0, True

    # MODE COMMANDS
    def reject(self, code):
        self.reason = code
        self.irq_status |= IRQ_CFG_REJECT

    def mode_command(self, data):
        if not data & 3:
            return
        mode = Mode.from_regs(self.mode0, self.mode1)
        code = legality(mode, self.in_flight)
        if not code and data & 3 == 1 and self.prepared is not None:
            code = 11
        if code:
            self.reject(code)
            return
        self.reason = 0
        if self.prepared is None or data & 1:
            self.prepare(mode)
        else:
            self.prepared = mode
        if data & 2:
            swap = (data >> 2) & 1
            old_sel = self.active.tbl_sel
            self.change = (replace(mode, tbl_sel=old_sel ^ swap), swap)
            self.in_flight = True

    def prepare(self, mode):
        # Every beam moves to the bank of the valid beams, and with valid beams
        # in both banks the store first copies a frame's words into bank 0.
        banks = {self.beam_gen[beam] for beam in range(BEAM_MAX) if self.beam_valid[beam]}
        if len(banks) > 1:
            self.layout_ready = False
            self.layout_frames = 0
            for beam in range(BEAM_MAX):
                if self.beam_gen[beam]:
                    self.wbank[0][beam] = self.wbank[1][beam] if self.beam_valid[beam] else {}
                    self.wbank[1][beam] = {}
                    self.beam_gen[beam] = 0
        elif banks:
            bank = banks.pop()
            for beam in range(BEAM_MAX):
                if self.beam_gen[beam] != bank:
                    self.wbank[0][beam] = {}
                    self.wbank[1][beam] = {}
                    self.beam_gen[beam] = bank
        self.prepared = mode
        self.commit_pending = False
        self.refresh_commit = False
        self.last_refresh = None
        self.abort_refresh()
        self.abort_jobs()
        for beam in range(BEAM_MAX):
            if self.beam_ready[beam]:
                self.beam_ready[beam] = 0
                self.wbank[1 - self.beam_gen[beam]][beam] = {}
        self.update_effective()

    def soft_reset(self):
        under_traffic = self.segments and not self.traffic_ended
        if under_traffic and not self.restart_allowed:
            raise NotImplementedError("soft reset under traffic is not modelled")
        self.abort_refresh()
        self.abort_jobs()
        if self.segments:
            self.store_swept = True
        self.restart = bool(under_traffic)
        self.last_refresh = None
        self.scan_count = 0
        self.prepared = None
        self.change = None
        self.in_flight = False
        self.commit_pending = False
        self.refresh_commit = False
        self.locked = False
        self.layout_ready = True
        self.beam_ready = [0] * BEAM_MAX
        self.irq_status |= IRQ_SRST_DONE

    def weight_commit(self, mask):
        for beam in range(BEAM_MAX):
            if mask >> beam & 1:
                self.beam_ready[beam] = 1
        if mask:
            self.commit_pending = True

    # TABLE PORT
    def advance(self):
        if self.tbl_sel == TBL_STATE:
            self.tbl_addr = (self.tbl_addr + 1) & TBL_ADDR_BITS
        else:
            self.tbl_addr = (self.tbl_addr & ~ENTRY_BITS) | ((self.tbl_addr + 1) & ENTRY_BITS)

    def table_write(self, data):
        addr = self.tbl_addr
        self.advance()
        if self.tbl_sel in (TBL_AFB, TBL_SFB):
            if self.in_flight:
                return True
            index = addr & (PROTO_MAX - 1)
            value = data & 0xFFFF
            self.proto[self.tbl_sel][self.shadow_bank()][index] = value - ((value & 0x8000) << 1)
            return False
        if self.tbl_sel == TBL_CAL:
            if self.in_flight:
                return True
            element, bin_index, _ = entry_fields(addr)
            self.cal[self.shadow_bank()][bin_index][element] = split(data)
            return False
        if self.tbl_sel == TBL_WEIGHT:
            element, bin_index, beam = entry_fields(addr)
            mode = self.layout_mode()
            if not self.layout_ready:
                return True
            if not (self.eff_override >> beam & 1) or self.beam_ready[beam]:
                return True
            if element >= mode.n or bin_index >= mode.k or beam >= mode.m:
                return True
            self.wbank[1 - self.beam_gen[beam]][beam][(bin_index, element)] = sgr.weight_of_word(data)
            return False
        if self.tbl_sel == TBL_DELAY:
            row, element = delay_fields(addr)
            if row >= DELAY_ROWS or (row >= BEAM_MAX and (self.running is not None or self.scan is not None)):
                return True
            self.delay[row][element] = sgr.to_signed(data, DELAY_W)
            return False
        return True

    def table_read(self):
        addr = self.tbl_addr
        self.advance()
        if self.tbl_sel in (TBL_AFB, TBL_SFB):
            if self.in_flight:
                return 0, True
            value = self.proto[self.tbl_sel][self.shadow_bank()][addr & (PROTO_MAX - 1)]
            if value is None:
                raise TableError("read of an unwritten prototype entry")
            return value & 0xFFFF, False
        if self.tbl_sel == TBL_CAL:
            if self.in_flight:
                return 0, True
            element, bin_index, _ = entry_fields(addr)
            value = self.cal[self.shadow_bank()][bin_index][element]
            if value is None:
                raise TableError("read of an unwritten calibration entry")
            return join(value), False
        if self.tbl_sel == TBL_WEIGHT:
            return 0, False
        if self.tbl_sel == TBL_DELAY:
            row, element = delay_fields(addr)
            if row >= DELAY_ROWS or (row >= BEAM_MAX and (self.running is not None or self.scan is not None)):
                return 0, True
            value = self.delay[row][element]
            if value is None:
                raise TableError(f"read of an unwritten delay entry, row {row} element {element}")
            return sgr.word32(value), False
        if self.tbl_sel == TBL_STATE:
            if self.array_busy or self.sdump is not None:
                return 0, True
            return self.state_word(addr), False
        return 0, True

    # TABLE SNAPSHOTS FOR A MODE
    def mode_tables(self, mode):
        length = 8 * mode.k
        bank = mode.tbl_sel
        h = self.proto[TBL_AFB][bank][:length]
        g = self.proto[TBL_SFB][bank][:length]
        if any(value is None for value in h + g):
            raise TableError(f"prototype bank {bank} not loaded for K={mode.k}")
        cal = np.zeros((mode.n, mode.k, 2), dtype=np.int64)
        for bin_index in range(mode.k):
            for element in range(mode.n):
                value = self.cal[bank][bin_index][element]
                if value is None:
                    raise TableError(f"calibration bank {bank} bin {bin_index} element {element}")
                cal[element, bin_index] = value
        return np.array(h, dtype=np.int64), np.array(g, dtype=np.int64), cal

    def beam_weights(self, beam, mode):
        table = self.wbank[self.beam_gen[beam]][beam]
        out = np.zeros((mode.k, mode.n, 3), dtype=np.int64)
        for bin_index in range(mode.k):
            for element in range(mode.n):
                value = table.get((bin_index, element))
                if value is None:
                    raise TableError(f"beam {beam} bin {bin_index} element {element} not written")
                out[bin_index, element] = value
        return out

    # ADAPTIVE CORE PORT
    def core_write(self, beam, bin_index, element, value):
        """Solver write into the beam's pending bank, as the host table port but without checks."""
        self.wbank[1 - self.beam_gen[beam]][beam][(bin_index, element)] = tuple(value)

    def core_done(self, mask):
        self.weight_commit(mask)

    def spectrum(self):
        """X' of every frame of the newest mode so far, for training."""
        segment = self.segments[-1]
        x = np.concatenate(segment.inputs, axis=0)
        return fixed.front(x, segment.frames, segment.h, segment.cal, self.fmt)

    # TRAINING
    def set_skips(self, count, segment=None):
        """Skipped frames of a segment, the selected frames from its third on."""
        segment = self.segments[-1] if segment is None else segment
        if count > max(0, len(segment.selected) - segment.skip_first):
            raise ValueError(f"{count} skips, but only {len(segment.selected)} frames were selected")
        segment.skips = count
        if count:
            self.irq_status |= IRQ_TRAIN_SKIP

    def change_ended(self):
        """The host has seen MODE_BUSY low, so the newest change has ended at egress."""
        if not self.in_flight and self.prepared is None and self.segments:
            self.segments[-1].settled = None

    def hold_skips(self, segment, frame):
        """Skips of the segment start at a solver hold that frames run into, not at the mode start.
        Frames from the boundary on fill both buffers, so the third selected frame from the
        boundary is the first that can be skipped."""
        segment.skip_first = sum(1 for selected, _ in segment.selected if selected < frame) + SKIP_FIRST

    def skips_total(self):
        return sum(segment.skips for segment in self.segments)

    def rows_total(self):
        return sum(segment.mode.k * len(segment.trained()) for segment in self.segments)

    def rows_range(self):
        """Fewest and most retired rows. Rows still in a training buffer when the next mode's
        first frame reaches the decimator may be dropped, so the last two trained frames of every
        mode but the last may count less."""
        high = self.rows_total()
        low = high
        for segment in self.segments[:-1]:
            low -= segment.mode.k * min(2, len(segment.trained()))
        return low, high

    def store_segment(self):
        """The segment whose state the store holds. A mode change sweeps the store into the new
        mode's layout once the old rows have retired, whether or not the new mode trains."""
        return self.segments[-1] if self.segments else None

    def train_state(self):
        segment = self.store_segment()
        if segment is None or self.store_swept:
            return None
        frames = segment.trained()
        done, state = segment.trainer or ([], None)
        if state is None or frames[:len(done)] != done:
            done, state = [], sgr.TrainState(segment.mode.n, segment.mode.k)
        todo = frames[len(done):]
        if todo:
            x = np.concatenate(segment.inputs, axis=0)
            spectrum = fixed.front(x, todo[-1][0] + 1, segment.h, segment.cal, self.fmt)
            for frame, lam in todo:
                block = spectrum[frame].tolist()  # (N, K, 2)
                for bin_index in range(segment.mode.k):
                    row = [tuple(block[element][bin_index]) for element in range(segment.mode.n)]
                    state.train_row(bin_index, row, lam)
        segment.trainer = (frames, state)
        return state

    def state_word(self, addr):
        word, column, row, bin_index = state_fields(addr)
        state = self.train_state()
        if state is None:
            return 0
        return state.words(bin_index, row, column)[word]

    # FRAMES
    def flip_ready(self):
        flipped = 0
        for beam in range(BEAM_MAX):
            if self.beam_ready[beam] and not (self.eff_freeze >> beam & 1):
                self.beam_gen[beam] ^= 1
                self.beam_valid[beam] = 1
                self.beam_ready[beam] = 0
                self.wbank[1 - self.beam_gen[beam]][beam] = {}
                flipped |= 1 << beam
        if flipped:
            self.irq_status |= IRQ_COMMIT_DONE
        if flipped and self.wdump is not None:
            self.switch_wdump()
        self.commit_pending = any(self.beam_ready)
        if self.refresh_commit and flipped:
            self.refresh_commit = False
            if self.dump_weights:
                self.start_wdump()
        return flipped

    def frame(self, samples, tuser=None):
        """One input frame: samples (K/2, N, 2) Q1.15 in the grid's mode; tuser (K/2, S, 4) as sent."""
        if not self.refresh_outlasts:
            self.finish_refresh()
        self.refresh_outlasts = False
        if not self.layout_ready:
            self.layout_frames += 1
            self.layout_ready = self.layout_frames > LAYOUT_COPY_FRAMES
        self.locked = True
        if self.change is not None:
            mode, _ = self.change
            self.change = None
            self.prepared = None
            if self.segments:
                self.segments[-1].ended = True
            self.gen ^= 1
            self.modes[self.gen] = mode
            flipped = self.flip_ready()
            for beam in range(BEAM_MAX):
                if not flipped >> beam & 1:
                    self.beam_valid[beam] = 0
            h, g, cal = self.mode_tables(mode)
            self.segments.append(Segment(mode, h, g, cal))
            self.irq_status |= IRQ_MODE_DONE
        elif self.commit_pending and self.prepared is None:
            self.flip_ready()
        if self.restart:
            # Filter history, training and the boundary count start again with the same mode and tables.
            self.restart = False
            self.store_swept = False
            old = self.segments[-1]
            self.segments.append(Segment(old.mode, old.h, old.g, old.cal))
        if not self.segments:
            h, g, cal = self.mode_tables(self.active)
            self.segments.append(Segment(self.active, h, g, cal))

        segment = self.segments[-1]
        mode = segment.mode
        assert samples.shape == (mode.hop, mode.n, 2), samples.shape

        # sync errors per column
        if tuser is not None:
            expected = np.zeros_like(tuser)
            expected[0, 0, :] = 1
            used = np.zeros_like(tuser)
            for column, lane in lane_columns(mode.n):
                used[:, column, lane] = 1
            errors = int(np.sum(np.any((tuser != expected) & (used == 1), axis=2)))
            if errors:
                self.irq_status |= IRQ_SYNC_ERR
                self.sync_err_cnt = min(COUNT_MAX, self.sync_err_cnt + errors)

        weights = []
        for beam in range(mode.m):
            weights.append(self.beam_weights(beam, mode) if self.beam_valid[beam] else None)
        segment.inputs.append(np.asarray(samples, dtype=np.int64))
        segment.weights.append(weights)
        index = segment.frames - 1
        decided = len(segment.boundaries)
        self.update_boundary(segment, index, weights)
        if len(segment.boundaries) > decided and segment.boundaries[-1][1] != "prepared":
            self.scheduled_boundary()
        if mode.train and self.ctrl & CTRL_TRAIN_EN and index % mode.r == 0:
            segment.selected.append((index, self.lam))
        self.in_frame_cnt = min(COUNT_MAX, self.in_frame_cnt + 1)
        self.frames_in += 1
        self.update_effective()
        if self.in_flight and segment.frames >= SYN_FRAMES:
            self.in_flight = False
            clocks = change_end_clocks(mode, len(self.segments) > 1)
            segment.settled = segment.frames + -(-clocks // frame_clocks(mode))

    # UPDATE BOUNDARY AND REFRESH
    def update_effective(self):
        """The masks follow the shadows only while no refresh runs and no commit is on its way."""
        unfrozen_ready = any(self.beam_ready[beam] and not self.eff_freeze >> beam & 1 for beam in range(BEAM_MAX))
        if self.running is None and not self.commit_pending and not unfrozen_ready:
            self.eff_freeze = self.freeze
            self.eff_override = self.override

    def solve_set(self, mode):
        held = self.eff_freeze | self.eff_override
        return sum(1 << beam for beam in range(mode.m) if not held >> beam & 1)

    def update_boundary(self, segment, frame, weights):
        if not segment.mode.train or not self.update_period:
            return
        if frame - segment.last_boundary < self.update_period:
            return
        segment.last_boundary = frame
        distance = None if self.last_refresh is None else self.frames_in - self.last_refresh
        # The frame that carries the commit cannot have reached the store at its own boundary, so
        # that boundary is skipped whether or not the dump has started.
        commit_frame = distance is not None and distance <= 1 and self.prepared is None and not self.in_flight
        if self.wdump is not None and not commit_frame:
            raise TimingError(f"update boundary at frame {frame} may meet the weight dump, which the host "
                              "has not yet waited for")

        # no start and no count while a change is on its way to egress
        if self.prepared is not None or self.in_flight:
            segment.boundaries.append((frame, "prepared"))
            return
        if segment.settled is not None and frame < segment.settled:
            raise TimingError(f"update boundary at frame {frame} of a mode may come before the change "
                              f"to it has ended at egress, which is sure from frame {segment.settled} on")
        beams = self.solve_set(segment.mode)
        if not beams:
            segment.boundaries.append((frame, "empty"))
            return

        # The previous commit rides one of the window's frames after its boundary and passes the
        # engine during that frame, so only boundaries clear of the window have a fixed outcome.
        if self.running is not None or (distance is not None and distance <= 1):
            self.refresh_skip_cnt += 1
            self.irq_status |= IRQ_REFRESH_SKIP
            segment.boundaries.append((frame, "skip"))
            return
        refresh = self.solve(segment, frame, beams, weights)
        window = None if distance is None else self.last_segment.refreshes[-1].window or self.switch_window
        if distance is not None and window > 1 and distance < window + SYN_FRAMES - 2:
            # Either outcome leaves the outputs alone when the weights would not change. Otherwise
            # the model takes the previous commit to have ridden SYN_FRAMES - 2 frames or more before
            # this boundary, so no output sample depends on both commits. The testbench finds out
            # when no candidate frame matches.
            if same_weights(self.last_weights, refresh.weights):
                segment.boundaries.append((frame, "either"))
                self.counts_known = False
                return
            if distance < SYN_FRAMES - 1 or self.last_segment is not segment:
                raise TimingError(f"update boundary at frame {frame} is {distance} frames after the last "
                                  "refresh, so whether it is skipped depends on timing")
            self.last_segment.refreshes[-1].window = distance - (SYN_FRAMES - 2)
        elif distance == 2:
            raise TimingError(f"update boundary at frame {frame} follows the last commit frame directly, "
                              "so whether it is skipped depends on timing")
        self.running = (segment, refresh)
        self.last_refresh = self.frames_in
        self.last_weights = refresh.weights
        self.last_segment = segment
        segment.refreshes.append(refresh)
        segment.boundaries.append((frame, "refresh"))

    def state_before(self, segment):
        """The factor trained from the selected frames taken so far, or a swept one."""
        if self.store_segment() is not segment:
            return sgr.TrainState(segment.mode.n, segment.mode.k)
        return copy.deepcopy(self.train_state())

    def steering(self, beam, mode):
        delays = self.delay[beam][:mode.n]
        if any(value is None for value in delays):
            raise TableError(f"delay row {beam} not loaded for N = {mode.n}")
        return stg.steering_table(delays, sgr.to_signed(self.fc_fs, 32), mode.k)

    def solve(self, segment, frame, beams, weights):
        mode = segment.mode
        state = self.state_before(segment)
        steering = {beam: self.steering(beam, mode) for beam in range(mode.m) if beams >> beam & 1}
        solved = slv.refresh_weights(state, steering, self.eps, self.s_floor)
        written = {beam: np.asarray(w, dtype=np.int64) for beam, w in solved.items()}
        before = {beam: weights[beam] for beam in written}
        return Refresh(frame, beams, state, written, before, (self.eps, self.s_floor))

    def abort_refresh(self):
        """A mode change request drops the running refresh before any of its writes."""
        if self.running is None:
            return
        segment, refresh = self.running
        self.running = None
        segment.refreshes.remove(refresh)
        segment.boundaries[segment.boundaries.index((refresh.frame, "refresh"))] = (refresh.frame, "aborted")

    def finish_refresh(self):
        """The running refresh writes its weights and gives done, which marks its beams ready."""
        if self.running is None:
            return
        _, refresh = self.running
        self.running = None
        for beam, w in refresh.weights.items():
            for bin_index in range(w.shape[0]):
                for element in range(w.shape[1]):
                    self.core_write(beam, bin_index, element, w[bin_index, element])
        self.core_done(refresh.beams)
        self.refresh_commit = True
        self.refresh_cnt += 1
        self.irq_status |= IRQ_REFRESH_DONE

    # SCAN AND DUMP JOBS
    # The model runs a job when it starts and settles its outcome when the host program waits for
    # it, so an error range or an abort in between decides which beats are surely written, which
    # may be written and which never are.

    def reject_job(self):
        self.reject(REASON_JOB)
        return True

    def start_scan(self):
        mode = self.active
        if self.scan is not None or self.in_flight or self.prepared is not None or not mode.train:
            return self.reject_job()
        dirs = self.scan_last_dir + 1
        state = self.train_state()
        if state is None:
            state = sgr.TrainState(mode.n, mode.k)
        _, image = scan.model_scan(self, self.scan_last_dir, self.scan_base, bool(self.scan_sum), state)
        self.scan = Job("scan", scan.jobs(self.scan_base, mode.k, dirs, bool(self.scan_sum)), image)
        return False

    def scheduled_boundary(self):
        """A decided boundary advances the PERIOD count, and the PERIOD-th starts a scan unless
        one runs. A boundary during a mode command or a soft reset drain is not decided."""
        if not self.scan_period:
            return
        self.scan_count += 1
        if self.scan_count < self.scan_period:
            return
        self.scan_count = 0
        if self.scan is None:
            self.start_scan()

    def start_sdump(self):
        mode = self.active
        if self.sdump is not None or self.in_flight or self.prepared is not None or not mode.train:
            return self.reject_job()
        state = self.train_state()
        if state is None:
            state = sgr.TrainState(mode.n, mode.k)
        image = dump.state_image(state, self.sdump_base)
        self.sdump = Job("state dump", [dump.state_job(self.sdump_base, state.n, state.k)], image)
        return False

    def wdump_pending(self):
        """WDUMP_BUSY rises when the refresh's commit is requested, ahead of the frame it rides."""
        return bool(self.refresh_commit and self.dump_weights)

    def start_wdump(self):
        mode = self.active
        weights = [self.beam_weights(beam, mode) if self.beam_valid[beam] else None for beam in range(mode.m)]
        image = dump.weight_image(weights, mode.n, mode.k, mode.m, self.wdump_base)
        self.wdump = Job("weight dump", [dump.weight_job(self.wdump_base, mode.n, mode.k, mode.m)], image,
                         self.frames_in)

    def switch_wdump(self):
        """A host commit during the dump flips its beams between two captured words, and which word
        that is depends on timing. The dump then holds the old image up to a word and the new one
        from there on."""
        job = self.wdump
        if job.switch is not None:
            raise TimingError("a second host commit during one weight dump")
        mode = self.active
        weights = [self.beam_weights(beam, mode) if self.beam_valid[beam] else None for beam in range(mode.m)]
        image = dump.weight_image(weights, mode.n, mode.k, mode.m, self.wdump_base)
        job.switch = {beat: data for beat, data in image.items() if data != job.image[beat]}

    def expect_beats(self, image, written, switch=None):
        for beat, data in image.items():
            if beat in self.expect:
                raise ValueError(f"beat {beat:07X} is written twice before the host checks memory")
            self.expect[beat] = (data, written)
            if switch and beat in switch:
                self.expect_switch[beat] = switch[beat]

    def settle_job(self, job):
        """Beats of the jobs before a failing one are written, those of the failing job may be, and
        later jobs write nothing. Returns True when a job failed."""
        failed = False
        for address, beats in job.jobs:
            part = {beat: data for beat, data in job.image.items() if address <= beat < address + beats}
            if failed:
                continue
            bad = self.axi_error_beats
            if bad is not None and address <= bad[1] and bad[0] < address + beats:
                failed = True
                self.expect_beats(part, False, job.switch)
            else:
                self.expect_beats(part, True, job.switch)
        if failed:
            self.axi_error = True
            self.irq_status |= IRQ_AXI_ERROR
        return failed

    def finish_scan(self):
        if self.scan is None:
            raise ValueError("no scan runs to wait for")
        job, self.scan = self.scan, None
        if self.settle_job(job):
            self.irq_status |= IRQ_SCAN_ERROR
        else:
            self.scan_cnt += 1
            self.irq_status |= IRQ_SCAN_DONE

    def finish_dump(self, kind):
        job = self.sdump if kind == "state" else self.wdump
        if job is None:
            raise ValueError(f"no {kind} dump runs to wait for")
        if kind == "state":
            self.sdump = None
        else:
            self.wdump = None
        if not self.settle_job(job):
            self.irq_status |= IRQ_DUMP_DONE
        return job

    def abort_jobs(self):
        """A mode command or a soft reset drops the scan and the dumps; what they wrote may stay."""
        for name in ("scan", "sdump", "wdump"):
            job = getattr(self, name)
            if job is None:
                continue
            setattr(self, name, None)
            self.expect_beats(job.image, False, job.switch)
            if name == "scan":
                self.irq_status |= IRQ_SCAN_ERROR

    # OUTPUT
    def out_frames_total(self):
        return sum(segment.complete_samples() // segment.mode.hop for segment in self.segments)

    def outputs(self):
        """Every complete output sample so far: list of (mode, y (samples, M, 2))."""
        result = []
        for segment in self.segments:
            count = segment.complete_samples()
            if segment.frames == 0:
                continue
            x = np.concatenate(segment.inputs, axis=0)
            y = fixed.chain(x, segment.frames, segment.h, segment.g, segment.cal,
                            segment.weights, count, self.fmt)
            result.append((segment.mode, y))
        return result

    def switch_outputs(self, segment, refresh, window):
        """Output samples of the segment for each frame in which the refresh's commit may ride,
        from the one after its boundary on: a list of window arrays y (samples, M, 2).

        The model flips at the frame after the boundary. A later switch keeps each refreshed beam's
        previous weights up to the frame before it, and a switch past the last frame leaves them
        on every frame."""
        first = refresh.frame + 1
        count = segment.complete_samples()
        x = np.concatenate(segment.inputs, axis=0)
        spectrum = fixed.front(x, segment.frames, segment.h, segment.cal, self.fmt)
        result = []
        for switch in range(first, first + window):
            frame_weights = [list(beams) for beams in segment.weights]
            for frame in range(first, min(switch, segment.frames)):
                for beam, value in refresh.before.items():
                    frame_weights[frame][beam] = value
            result.append(fixed.back(spectrum, frame_weights, segment.g, count, self.fmt))
        return result


def frame_clocks(mode):
    """Clocks of one input frame at full rate."""
    return mode.hop * max(mode.p, mode.columns)


def change_end_clocks(mode, after_traffic):
    """Most clocks from the end of frame 15 of a new mode to its first sample at egress: corner turn,
    beam weighting and synthesis bank. The extra wait of the corner turn and the synthesis bank
    applies where an earlier mode may still be draining."""
    corner_turn = 5 + (mode.columns - 1) * mode.k // 2
    synthesis = 182
    if after_traffic:
        corner_turn += 192
        synthesis += 840 if mode.p == 1 else 0
    return corner_turn + 25 + synthesis + CHANGE_END_MARGIN


def same_weights(one, other):
    return one.keys() == other.keys() and all(np.array_equal(one[beam], other[beam]) for beam in one)


def split(data):
    re = data & 0xFFFF
    im = (data >> 16) & 0xFFFF
    return (re - ((re & 0x8000) << 1), im - ((im & 0x8000) << 1))


def join(value):
    return (value[0] & 0xFFFF) | ((value[1] & 0xFFFF) << 16)


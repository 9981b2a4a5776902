#!/usr/bin/env python3

import argparse
import os
import random

# name, offset, access, reset, writable bits (RWT: trigger bits left out, BASE: aligned only)
REGISTERS = [
    ("ID", 0x000, "RO", 0x49424D56, 0),
    ("VERSION", 0x004, "RO", 0x00010000, 0),
    ("CTRL", 0x008, "CTRL", 0x00000000, 0x5),
    ("STATUS", 0x00C, "RO", 0x00000010, 0),
    ("MODE0", 0x010, "RW", 0x00010404, 0x010F071F),
    ("MODE1", 0x014, "RW", 0x00010001, 0x1FFF1FFF),
    ("MODE_CMD", 0x018, "WO", 0, 0),
    ("MODE_STATUS", 0x01C, "RO", 0, 0),
    ("ACTIVE0", 0x020, "RO", 0x00010404, 0),
    ("ACTIVE1", 0x024, "RO", 0x00010001, 0),
    ("WCOMMIT", 0x028, "WO", 0, 0),
    ("WSTATUS", 0x02C, "RO", 0, 0),
    ("FREEZE", 0x030, "RW", 0, 0xFF),
    ("OVERRIDE", 0x034, "RW", 0xFF, 0xFF),
    ("EFFECTIVE", 0x038, "RO", 0xFF00, 0),
    ("TBL_SEL", 0x040, "RW", 0, 0x7),
    ("TBL_ADDR", 0x044, "RW", 0, 0x1FFFF),
    ("TBL_DATA", 0x048, "TBL", 0, 0),
    ("IRQ_STATUS", 0x050, "W1C", 0, 0x7F3F),
    ("IRQ_ENABLE", 0x054, "RW", 0, 0x7F3F),
    ("SYNC_ERR_CNT", 0x060, "RC", 0, 0),
    ("IN_FRAME_CNT", 0x064, "RC", 0, 0),
    ("OUT_FRAME_CNT", 0x068, "RC", 0, 0),
] + [(f"DROP_CNT{e}", 0x070 + 4 * e, "RC", 0, 0) for e in range(4)] + [
    ("UPDATE_PERIOD", 0x080, "RW", 0, 0xFFFF),
    ("LAMBDA", 0x084, "RW", 0xFF00, 0xFFFF),
    ("EPS", 0x088, "RW", 0x0010, 0xFFFF),
    ("S_FLOOR", 0x08C, "RW", 0x0001, 0xFFFF),
    ("FC_FS", 0x090, "RW", 0, 0xFFFFFFFF),
    ("SCAN_CTRL", 0x094, "RWT", 0, 0x00FFFF02),
    ("SCAN_BASE", 0x098, "BASE", 0, 0xFFFFFFF0),
    ("DUMP_CTRL", 0x09C, "RWT", 0, 0x00000001),
    ("WDUMP_BASE", 0x0A0, "BASE", 0, 0xFFFFFFF0),
    ("JOB_STATUS", 0x0A4, "RO", 0, 0),
    ("REFRESH_SKIP_CNT", 0x0A8, "RC", 0, 0),
    ("TRAIN_SKIP_CNT", 0x0AC, "RC", 0, 0),
    ("TRAIN_ROW_CNT", 0x0B0, "RC", 0, 0),
    ("REFRESH_CNT", 0x0B4, "RC", 0, 0),
    ("REFRESH_CYCLES", 0x0B8, "RO", 0, 0),
    ("SDUMP_BASE", 0x0BC, "BASE", 0, 0xFFFFFFF0),
    ("SCAN_CNT", 0x0C0, "RC", 0, 0),
    ("SCAN_CYCLES", 0x0C4, "RO", 0, 0),
]

MODE0_FIELDS = 0x010F071F
MODE1_FIELDS = 0x1FFF1FFF
TBL_STATE = 5
TBL_ADDR_BITS = 17
TBL_FIELD_BITS = 14  # ELEMENT, BIN and BEAM of the older tables
COUNT_MAX = (1 << 32) - 1


def ceil_div(a, b):
    return -(-a // b)


def reason(n, k_log2, m, p, r, train):
    """Lowest failing legality code, 0 when the mode is legal."""
    k = 1 << k_log2
    rules = [
        2 <= n <= 16,
        4 <= k_log2 <= 7,
        1 <= m <= 8,
        1 <= p <= 4096,
        1 <= r <= 4096,
        p >= ceil_div(n, 4),
        2 * n * m <= 32 * p,
        k * n * m <= 4096,
        train == 0 or k * n * (n + 1) // 2 <= 8704,
        train == 0 or r * p >= 2 * ceil_div(n + 8, 2),
    ]
    for code, holds in enumerate(rules, 1):
        if not holds:
            return code
    return 0


def strobed(old, new, strb, fields):
    """Register value after a write with byte strobes, outside-field bits dropped."""
    lanes = sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)
    return ((old & ~lanes) | (new & lanes)) & fields


def next_table_address(sel, addr):
    """TBL_ADDR after a TBL_DATA access."""
    if sel == TBL_STATE:
        return (addr + 1) % (1 << TBL_ADDR_BITS)
    field = (1 << TBL_FIELD_BITS) - 1
    return (addr & ~field) | ((addr + 1) & field)


def saturating_count(preset, steps):
    """A counter after one clock per step, each step adding its pulse count."""
    count = preset
    for step in steps:
        count = min(count + bin(step).count("1"), COUNT_MAX)
    return count


def directed():
    cases = [
        (4, 4, 1, 1, 1, 0),
        (1, 4, 1, 1, 1, 0), (2, 4, 1, 1, 1, 0), (0, 4, 1, 1, 1, 0),
        (16, 4, 1, 4, 1, 0), (17, 4, 1, 5, 1, 0), (31, 7, 15, 0, 0, 1),
        (4, 3, 1, 1, 1, 0), (4, 0, 1, 1, 1, 0), (4, 7, 1, 1, 1, 0),
        (4, 4, 0, 1, 1, 0), (4, 4, 8, 1, 1, 0), (4, 4, 8, 2, 1, 0), (4, 4, 9, 4, 1, 0),
        (4, 4, 15, 4, 1, 0),
        (4, 4, 1, 0, 1, 0), (4, 4, 1, 4096, 1, 0), (4, 4, 1, 4097, 1, 0), (4, 4, 1, 8191, 1, 0),
        (4, 4, 1, 1, 0, 0), (4, 4, 1, 1, 4096, 0), (4, 4, 1, 1, 4097, 0), (4, 4, 1, 1, 8191, 0),
        # input ceilings
        (5, 4, 1, 2, 1, 0), (5, 4, 1, 1, 1, 0),
        (16, 4, 4, 4, 1, 0), (16, 4, 5, 4, 1, 0), (16, 4, 1, 3, 1, 0),
        (8, 4, 1, 2, 1, 0), (8, 4, 1, 1, 1, 0),
        (2, 4, 8, 1, 1, 0), (3, 4, 8, 1, 1, 0), (4, 4, 4, 1, 1, 0), (4, 4, 5, 1, 1, 0),
        (16, 7, 2, 2, 1, 0), (16, 7, 3, 3, 1, 0), (16, 7, 3, 2, 1, 0),
        (8, 7, 4, 4, 1, 0), (8, 7, 5, 4, 1, 0), (16, 6, 4, 4, 1, 0), (16, 6, 5, 5, 1, 0),
        # training
        (16, 6, 1, 4, 6, 1), (16, 7, 1, 4, 6, 1), (11, 7, 1, 3, 7, 1), (12, 7, 1, 3, 7, 1),
        (16, 6, 1, 4, 5, 1), (16, 6, 1, 24, 1, 1), (16, 6, 1, 23, 1, 1),
        (2, 4, 1, 1, 10, 1), (2, 4, 1, 1, 9, 1), (5, 4, 1, 2, 7, 1), (5, 4, 1, 2, 6, 1),
        (5, 4, 1, 7, 2, 1), (5, 4, 1, 13, 1, 1), (5, 4, 1, 14, 1, 1),
        (16, 4, 1, 4096, 4096, 1), (3, 5, 1, 1, 63, 1), (3, 5, 1, 63, 1, 1), (16, 5, 1, 64, 1, 1),
        (16, 7, 1, 4, 1, 0), (16, 4, 1, 4, 1, 0), (15, 7, 1, 4, 1, 1),
        # several failures at once
        (1, 3, 0, 0, 0, 1), (17, 4, 9, 1, 1, 0), (16, 7, 8, 1, 1, 1), (9, 7, 8, 2, 1, 1),
    ]
    return cases


def random_case(rng):
    n = rng.choice([rng.randint(0, 31), rng.randint(2, 16), rng.randint(2, 16)])
    k_log2 = rng.choice([rng.randint(0, 7), rng.randint(4, 7), rng.randint(4, 7)])
    m = rng.choice([rng.randint(0, 15), rng.randint(1, 8), rng.randint(1, 8)])
    p = rng.choice([rng.randint(0, 8191), rng.randint(1, 8), rng.randint(1, 64)])
    r = rng.choice([rng.randint(0, 8191), rng.randint(1, 8), rng.randint(1, 64)])
    return (n, k_log2, m, p, r, rng.randint(0, 1))


def address_cases(rng):
    starts = [0x00000, 0x0000F, 0x003FF, 0x00FFF, 0x03FFF, 0x07FFF, 0x0FFFF, 0x13FFF, 0x1BFFF,
              0x1FFFE, 0x1FFFF]
    cases = [(sel, addr) for sel in (0, 3, TBL_STATE) for addr in starts]
    cases += [(rng.choice([0, 1, 2, 3, TBL_STATE, TBL_STATE]), rng.getrandbits(TBL_ADDR_BITS))
              for _ in range(40)]
    return [(sel, addr, next_table_address(sel, addr)) for sel, addr in cases]


def count_cases(rng):
    """Counter presets and pulse patterns, one clock per step: 0 skip counter, 1 row counter."""
    cases = [
        (0, 0, [1, 0, 1, 1, 0, 0, 1]),
        (0, COUNT_MAX - 3, [1] * 6),
        (0, COUNT_MAX - 1, [1, 0, 1, 1]),
        (0, COUNT_MAX, [1]),
        (1, 0, [3, 3, 1, 2, 0, 3]),
        (1, COUNT_MAX - 1, [3]),
        (1, COUNT_MAX - 2, [3]),
        (1, COUNT_MAX - 2, [1, 2]),
        (1, COUNT_MAX - 3, [3, 3]),
        (1, COUNT_MAX, [3, 1, 2]),
        (1, COUNT_MAX - 5, [3, 0, 3, 3]),
    ]
    for _ in range(12):
        which = rng.randint(0, 1)
        preset = rng.choice([rng.getrandbits(32), COUNT_MAX - rng.randint(0, 40)])
        steps = [rng.randint(0, 1 if which == 0 else 3) for _ in range(rng.randint(1, 30))]
        cases.append((which, preset, steps))
    return [(which, preset, saturating_count(preset, steps), steps)
            for which, preset, steps in cases]


class ShadowModel:
    """MODE0 and MODE1 writes, mode commands and STATUS.PREPARED, with the ingress held."""

    def __init__(self):
        self.shadow = [0x00010404, 0x00010001]
        self.active = list(self.shadow)
        self.pending = None  # committed, not yet taken by the ingress
        self.prepared = False
        self.last_reason = 0

    def fields(self):
        mode0, mode1 = self.shadow
        return (mode0 & 0x1F, mode0 >> 8 & 0x7, mode0 >> 16 & 0xF, mode1 & 0x1FFF,
                mode1 >> 16 & 0x1FFF, mode0 >> 24 & 0x1)

    def write(self, index, data, strb):
        if self.prepared:
            return 1
        self.shadow[index] = strobed(self.shadow[index], data, strb,
                                     (MODE0_FIELDS, MODE1_FIELDS)[index])
        return 0

    def command(self, bits):
        prepare = bits & 1 and not bits & 2
        commit = bits & 2
        if not (prepare or commit):
            return self.last_reason
        code = reason(*self.fields())
        busy = self.pending is not None or (prepare and self.prepared)
        if code == 0 and busy:
            code = 11
        if code == 0:
            self.prepared = True
            if commit:
                self.pending = list(self.shadow)
        self.last_reason = code
        return code

    def take(self):
        self.active = self.pending
        self.pending = None
        self.prepared = False

    def soft_reset(self):
        self.pending = None
        self.prepared = False

    def newest(self):
        return self.pending if self.pending is not None else self.active


LEGAL_MODES = [(4, 4, 1, 1, 1, 0), (6, 6, 3, 2, 5, 0), (16, 4, 8, 4, 1, 0), (2, 7, 1, 1, 1, 0),
               (8, 5, 4, 2, 3, 1), (16, 6, 1, 4, 6, 1), (5, 4, 2, 2, 7, 1)]


def shadow_script(rng, steps):
    """Host steps and the answers the shadow rule gives."""
    model = ShadowModel()
    lines = []
    for _ in range(steps):
        pick = rng.random()
        if pick < 0.35:
            n, k_log2, m, p, r, train = rng.choice(LEGAL_MODES)
            pair = (n | k_log2 << 8 | m << 16 | train << 24, p | r << 16)
            if rng.random() < 0.6:
                writes = [(0, pair[0], 0xF), (1, pair[1], 0xF)]
            elif rng.random() < 0.5:
                index = rng.randint(0, 1)
                writes = [(index, pair[index], rng.randint(0, 15))]
            else:
                writes = [(rng.randint(0, 1), rng.getrandbits(32), rng.randint(0, 15))]
            for index, data, strb in writes:
                data |= rng.getrandbits(32) & ~(MODE0_FIELDS, MODE1_FIELDS)[index]
                err = model.write(index, data, strb)
                lines.append(f"w{index} {data:08x} {strb:x} {err}")
        elif pick < 0.45:
            lines.append(f"r0 {model.shadow[0]:08x}")
            lines.append(f"r1 {model.shadow[1]:08x}")
        elif pick < 0.70:
            bits = rng.choice([1, 1, 2, 2, 3, 0])
            code = model.command(bits)
            lines.append(f"cmd {bits:x} {code}")
        elif pick < 0.80:
            if model.pending is not None:
                model.take()
                lines.append("take")
        elif pick < 0.85:
            model.soft_reset()
            lines.append("srst")
        else:
            newest = model.newest()
            lines.append(f"st {int(model.prepared)} {newest[0]:08x} {newest[1]:08x}")
    if model.pending is not None:
        model.take()
        lines.append("take")
    if model.prepared:
        model.soft_reset()
        lines.append("srst")
    lines.append(f"st {int(model.prepared)} {model.newest()[0]:08x} {model.newest()[1]:08x}")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=400)
    parser.add_argument("--shadow-steps", type=int, default=300)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)

    with open(os.path.join(args.out, "regs.txt"), "w") as handle:
        for name, offset, access, reset, mask in REGISTERS:
            handle.write(f"{name} {offset:03x} {access} {reset:08x} {mask:08x}\n")

    cases = directed() + [random_case(rng) for _ in range(args.random)]
    with open(os.path.join(args.out, "legal.txt"), "w") as handle:
        for index, (n, k_log2, m, p, r, train) in enumerate(cases):
            mode0 = n | (k_log2 << 8) | (m << 16) | (train << 24)
            mode1 = p | (r << 16)
            # Bits outside the fields are written too, and must be ignored.
            if index % 3 == 2:
                mode0 |= rng.getrandbits(32) & ~0x010F071F
                mode1 |= rng.getrandbits(32) & ~0x1FFF1FFF
            handle.write(f"{mode0:08x} {mode1:08x} {reason(n, k_log2, m, p, r, train)}\n")

    with open(os.path.join(args.out, "addr.txt"), "w") as handle:
        for sel, addr, expected in address_cases(rng):
            handle.write(f"{sel} {addr:05x} {expected:05x}\n")

    with open(os.path.join(args.out, "counts.txt"), "w") as handle:
        for which, preset, expected, steps in count_cases(rng):
            pattern = "".join(f"{step:x}" for step in steps)
            handle.write(f"{which} {preset:08x} {expected:08x} {pattern}\n")

    with open(os.path.join(args.out, "shadow.txt"), "w") as handle:
        handle.write("\n".join(shadow_script(rng, args.shadow_steps)) + "\n")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3

import argparse
import os
import random

# name, offset, access, reset, writable bits
REGISTERS = [
    ("ID", 0x000, "RO", 0x49424D56, 0),
    ("VERSION", 0x004, "RO", 0x00010000, 0),
    ("CTRL", 0x008, "CTRL", 0x00000000, 0x1),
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
    ("TBL_ADDR", 0x044, "RW", 0, 0x3FFF),
    ("TBL_DATA", 0x048, "TBL", 0, 0),
    ("IRQ_STATUS", 0x050, "W1C", 0, 0x3F),
    ("IRQ_ENABLE", 0x054, "RW", 0, 0x3F),
    ("SYNC_ERR_CNT", 0x060, "RC", 0, 0),
    ("IN_FRAME_CNT", 0x064, "RC", 0, 0),
    ("OUT_FRAME_CNT", 0x068, "RC", 0, 0),
] + [(f"DROP_CNT{e}", 0x070 + 4 * e, "RC", 0, 0) for e in range(4)]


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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=400)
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


if __name__ == "__main__":
    main()

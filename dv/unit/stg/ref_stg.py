#!/usr/bin/env python3
"""Table port scripts and float64 steering values for the steering generator testbench."""

import argparse
import math
import os

import numpy as np

# Error bounds stated in doc/architecture.rst, section Steering generator
PHASE_BOUND = 1.27e-5
MAG_BOUND = 1.39e-5

ELEM_BITS = 4
ROW_BITS = 9
DELAY_ROWS = 264
BEAM_ROWS = 8
DELAY_W = 24
DELAY_FRAC = 16
FCFS_W = 32
FCFS_FRAC = 24
TURN_W = FCFS_FRAC + DELAY_FRAC
KLOG_MIN = 4
KLOG_MAX = 7
ONE_SAMPLE = 1 << DELAY_FRAC
TABLE_BITS = 9  # quarter-wave sine table index


def table_addr(row, elem, junk=0):
    return (junk << (ELEM_BITS + ROW_BITS)) | (row << ELEM_BITS) | elem


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def read_word(tau):
    return tau & 0xFFFFFFFF


def steering(fc_fs, k_log2, bin_index, tau):
    """exp(-j 2 pi (f_c/Fs + k_s/K) tau) for bins 2b and 2b + 1, from the exact phase."""
    values = []
    bins = 1 << k_log2
    for chain in range(2):
        k = (2 * bin_index + chain) % bins
        k_s = k if k < bins // 2 else k - bins
        freq = fc_fs + (k_s << (FCFS_FRAC - k_log2))
        turns = ((freq * tau) % (1 << TURN_W)) / float(1 << TURN_W)
        values.append((math.cos(2 * math.pi * turns), -math.sin(2 * math.pi * turns)))
    return values


def draw_fc(rng):
    pick = rng.integers(8)
    if pick < 2:
        return int(rng.integers(-(1 << (FCFS_W - 1)), 1 << (FCFS_W - 1)))
    if pick < 4:
        return int(rng.integers(-(1 << 28), 1 << 28))
    if pick < 6:
        return int(rng.integers(-(1 << FCFS_FRAC), 1 << FCFS_FRAC))
    if pick == 6:
        return 0
    return int(rng.choice([-(1 << (FCFS_W - 1)), (1 << (FCFS_W - 1)) - 1, 1 << 30, -(1 << 30),
                           (1 << FCFS_FRAC) - 1, -1]))


def draw_tau(rng):
    pick = rng.integers(8)
    if pick < 4:
        return int(rng.integers(-(1 << (DELAY_W - 1)), 1 << (DELAY_W - 1)))
    if pick < 6:
        return int(rng.integers(-4 * ONE_SAMPLE, 4 * ONE_SAMPLE))
    return int(rng.choice([-(1 << (DELAY_W - 1)), (1 << (DELAY_W - 1)) - 1, 0, 1, -1, ONE_SAMPLE,
                           -ONE_SAMPLE]))


# TABLE PORT MODEL
PACK = 8  # entries per RAM word
TBL_TRIES = 3  # read port clocks tried before a refusal
ANSWER_LAT = 3  # read port clock to ack
WRITE_LAT = 2  # read port clock to RAM write


class TableScript:
    """Table accesses with steering requests at clock offsets, and what each must return.

    Offset 0 is the clock in which the access is first seen. The rules are
    those of doc/architecture.rst, section Steering generator.
    """

    def __init__(self, rng):
        self.rng = rng
        self.table = {}
        self.copy = {}  # beam-set rows as the last refresh start took them
        self.lines = []

    def take(self):
        """A refresh start, between accesses: steering of beam-set rows uses this copy."""
        self.copy = {key: tau for key, tau in self.table.items() if key[0] < BEAM_ROWS}
        self.lines.append("T 0 0 0 0 0")

    def steer(self, offset, row, elem, fc_fs=None, k_log2=None, bin_index=None):
        if fc_fs is None:
            fc_fs = draw_fc(self.rng)
        if k_log2 is None:
            k_log2 = int(self.rng.integers(KLOG_MIN, KLOG_MAX + 1))
        if bin_index is None:
            bin_index = int(self.rng.integers(1 << (k_log2 - 1)))
        return (offset, fc_fs, k_log2, bin_index, row, elem)

    def access(self, op, row, elem, tau=0, junk=0, requests=()):
        inside = row < DELAY_ROWS
        if len({item[0] for item in requests}) != len(requests):
            raise ValueError("two steering requests in one clock")
        # Only steering of scan-direction rows uses the RAM read port, and the
        # beam-set shadow answers at once.
        held = {item[0] for item in requests if item[4] >= BEAM_ROWS}
        if row < BEAM_ROWS:
            grant = 1
        else:
            grant = next((offset for offset in range(1, TBL_TRIES + 1) if offset not in held), None)
        if not inside:
            refused, latency = True, 1 + ANSWER_LAT
        elif grant is None:
            refused, latency = True, TBL_TRIES + ANSWER_LAT
        else:
            refused, latency = False, grant + ANSWER_LAT
        write_clock = grant + WRITE_LAT if (op == "W" and not refused) else None

        old = dict(self.table)
        if op == "W":
            data = (tau & 0xFFFFFF) | (int(self.rng.integers(256)) << DELAY_W)
            if not refused:
                self.table[(row, elem)] = tau
            want = 0
        else:
            data = 0
            want = 0 if refused else read_word(self.table[(row, elem)])
        self.lines.append(f"{op} {table_addr(row, elem, junk):x} {data if op == 'W' else want:x} "
                          f"{1 if refused else 0} {latency} {len(requests)}")
        for offset, fc_fs, k_log2, bin_index, srow, selem in sorted(requests):
            seen = old if write_clock is None or offset <= write_clock else self.table
            if srow < BEAM_ROWS:
                seen = self.copy
            pair = steering(fc_fs, k_log2, bin_index, seen[(srow, selem)])
            parts = " ".join(f"{part:.17e}" for value in pair for part in value)
            self.lines.append(f"{offset} {fc_fs & 0xFFFFFFFF:x} {k_log2} {bin_index} {srow} {selem} "
                              f"{parts}")

    def write(self, row, elem, tau, **kwargs):
        self.access("W", row, elem, tau, **kwargs)

    def read(self, row, elem, **kwargs):
        self.access("R", row, elem, **kwargs)

    def save(self, out):
        with open(os.path.join(out, "table.txt"), "w") as handle:
            handle.write(f"{PHASE_BOUND:.6e} {MAG_BOUND:.6e}\n")
            handle.write(f"{sum(1 for line in self.lines if line[0] in 'RWT')}\n")
            handle.write("\n".join(self.lines) + "\n")


def word_of(row, elem):
    entry = (row << ELEM_BITS) | elem
    return [((entry & ~(PACK - 1)) + slot) for slot in range(PACK)]


def entry_of(index):
    return index >> ELEM_BITS, index & ((1 << ELEM_BITS) - 1)


# TABLE PORT CASE
def table_case(rng, out):
    """Writes and reads over beam rows, scan rows, the last row and rows outside the table."""
    script = TableScript(rng)

    scan_rows = [BEAM_ROWS, BEAM_ROWS + 1, 135, DELAY_ROWS - 2, DELAY_ROWS - 1]
    full_rows = list(range(BEAM_ROWS)) + scan_rows
    for row in full_rows:
        for elem in range(1 << ELEM_BITS):
            script.write(row, elem, draw_tau(rng))
    for _ in range(200):
        script.write(int(rng.integers(BEAM_ROWS, DELAY_ROWS)), int(rng.integers(1 << ELEM_BITS)),
                     draw_tau(rng))

    # every written entry back, in random order
    entries = list(script.table)
    for index in rng.permutation(len(entries)):
        script.read(*entries[index])

    # overwrite, then address bits above the row
    for row, elem in [(0, 0), (7, 15), (263, 15), (8, 0)]:
        script.write(row, elem, draw_tau(rng))
        script.read(row, elem)
        script.read(row, elem, junk=int(rng.integers(1, 16)))
    script.write(5, 3, draw_tau(rng), junk=9)
    script.read(5, 3)

    # rows outside the table
    for row in [DELAY_ROWS, 300, (1 << ROW_BITS) - 1]:
        script.write(row, int(rng.integers(1 << ELEM_BITS)), draw_tau(rng))
        script.read(row, int(rng.integers(1 << ELEM_BITS)))

    # steering requests next to table accesses, with refresh starts between
    script.take()
    for _ in range(60):
        if rng.integers(4) == 0:
            script.take()
        row, elem = entries[int(rng.integers(len(entries)))]
        offsets = [offset for offset in range(8) if rng.integers(3) == 0]
        requests = [script.steer(offset, *entries[int(rng.integers(len(entries)))])
                    for offset in offsets]
        if rng.integers(2):
            script.write(row, elem, draw_tau(rng), requests=requests)
        else:
            script.read(row, elem, requests=requests)

    script.save(out)


# READ-MODIFY-WRITE CASE
def rmw_case(rng, out):
    """Writes that share a RAM word, and writes that meet steering reads of their own word."""
    script = TableScript(rng)
    words = [(0, 0), (0, 8), (7, 8), (8, 0), (135, 8), (DELAY_ROWS - 1, 8)]

    # load every entry of the chosen words
    for row, elem in words:
        for index in word_of(row, elem):
            script.write(*entry_of(index), draw_tau(rng))

    script.take()

    # each entry of a word in turn, with the whole word read back after every write
    for row, elem in words:
        for index in word_of(row, elem):
            script.write(*entry_of(index), draw_tau(rng))
            for other in word_of(row, elem):
                script.read(*entry_of(other))

    # the two entries of one element pair, written back to back in both orders
    for row, elem in words:
        for first, second in [(0, 1), (1, 0), (6, 7), (7, 6)]:
            base = word_of(row, elem)
            script.write(*entry_of(base[first]), draw_tau(rng))
            script.write(*entry_of(base[second]), draw_tau(rng))
            script.read(*entry_of(base[first]))
            script.read(*entry_of(base[second]))

    # a write met by steering reads of every entry of its word, held 0 to 3 clocks
    for row, elem in words:
        base = word_of(row, elem)
        for held in range(TBL_TRIES + 1):
            for target in (base[0], base[PACK - 1], base[int(rng.integers(PACK))]):
                offsets = list(range(1, held + 1)) + [offset for offset in range(held + 2, 10)
                                                      if rng.integers(2)]
                requests = [script.steer(offset, *entry_of(base[int(rng.integers(PACK))]))
                            for offset in offsets]
                requests += [script.steer(offset, *entry_of(target))
                             for offset in range(held + 2, 10) if offset not in offsets]
                script.write(*entry_of(target), draw_tau(rng), requests=requests)
                for other in base:
                    script.read(*entry_of(other))

    # a steering read of the written entry in every clock around the write
    row, elem = entry_of(word_of(*words[3])[5])
    for held in range(TBL_TRIES):
        requests = [script.steer(offset, row, elem) for offset in range(0, held + 1)]
        requests += [script.steer(offset, row, elem) for offset in range(held + 2, 10)]
        script.write(row, elem, draw_tau(rng), requests=requests)
        script.read(row, elem)

    script.save(out)


# SHADOW CASE
def shadow_case(rng, out):
    """Beam-set writes under steering load, never refused, seen only after the next refresh start."""
    script = TableScript(rng)
    scan_rows = [BEAM_ROWS, 100, DELAY_ROWS - 1]
    for row in list(range(BEAM_ROWS)) + scan_rows:
        for elem in range(1 << ELEM_BITS):
            script.write(row, elem, draw_tau(rng))
    script.take()
    beam_entries = [(row, elem) for row in range(BEAM_ROWS) for elem in range(1 << ELEM_BITS)]
    scan_entries = [(row, elem) for row in scan_rows for elem in range(1 << ELEM_BITS)]

    for round_index in range(40):
        # steering in every clock, scan rows holding the RAM port and beam rows
        # reading the copy of the last start
        for _ in range(4):
            row, elem = beam_entries[int(rng.integers(len(beam_entries)))]
            requests = []
            for offset in range(10):
                pool = scan_entries if rng.integers(2) else beam_entries
                requests.append(script.steer(offset, *pool[int(rng.integers(len(pool)))]))
            script.write(row, elem, draw_tau(rng), requests=requests)
            requests = [script.steer(offset, *beam_entries[int(rng.integers(len(beam_entries)))])
                        for offset in range(10)]
            script.read(row, elem, requests=requests)
        # a scan-row write held off by steering of scan rows is refused
        row, elem = scan_entries[int(rng.integers(len(scan_entries)))]
        requests = [script.steer(offset, *scan_entries[int(rng.integers(len(scan_entries)))])
                    for offset in range(10)]
        script.write(row, elem, draw_tau(rng), requests=requests)
        if round_index % 3 == 2:
            script.take()
            requests = [script.steer(offset, *beam_entries[int(rng.integers(len(beam_entries)))])
                        for offset in range(10)]
            script.read(*beam_entries[int(rng.integers(len(beam_entries)))], requests=requests)

    script.save(out)


# ACCURACY CASE
def accuracy_case(rng, out, count, sweep=False):
    """Random requests over the whole FC_FS and delay range, plus a phase sweep at quadrant edges.

    With sweep, only the phase requests are made, one for every table entry in
    every quadrant.
    """
    entries = {}
    loads = []

    def load(row, elem, tau):
        if (row, elem) not in entries:
            loads.append(f"{table_addr(row, elem):x} {tau & 0xFFFFFF:x}")
            entries[(row, elem)] = tau

    one_entry = (BEAM_ROWS - 1, (1 << ELEM_BITS) - 1)
    load(*one_entry, ONE_SAMPLE)
    if not sweep:
        for _ in range(1500):
            load(int(rng.integers(DELAY_ROWS)), int(rng.integers(1 << ELEM_BITS)), draw_tau(rng))
    keys = [key for key in entries if key != one_entry]

    requests = []

    def request(fc_fs, k_log2, bin_index, row, elem):
        gap = int(rng.integers(1, 4)) if rng.integers(6) == 0 else 0
        pair = steering(fc_fs, k_log2, bin_index, entries[(row, elem)])
        parts = " ".join(f"{part:.17e}" for value in pair for part in value)
        requests.append(f"{fc_fs & 0xFFFFFFFF:x} {k_log2} {bin_index} {row} {elem} {gap} {parts}")

    for _ in range(count):
        k_log2 = int(rng.integers(KLOG_MIN, KLOG_MAX + 1))
        row, elem = keys[int(rng.integers(len(keys)))]
        request(draw_fc(rng), k_log2, int(rng.integers(1 << (k_log2 - 1))), row, elem)

    # With tau one sample and bin 0, the rounded phase of chain 0 is f_c/Fs mod 1.
    theta_w = 24
    targets = []
    if sweep:
        fraction_w = theta_w - 2 - TABLE_BITS
        for quadrant in range(4):
            for index in range(1 << TABLE_BITS):
                fraction = int(rng.integers(1 << fraction_w))
                targets.append((quadrant << (theta_w - 2)) | (index << fraction_w) | fraction)
    else:
        for quadrant in range(4):
            base = quadrant << (theta_w - 2)
            targets += [(base + offset) % (1 << theta_w) for offset in range(-64, 64)]
        targets += [int(value) for value in rng.integers(1 << theta_w, size=2000)]
    for theta in targets:
        k_log2 = int(rng.integers(KLOG_MIN, KLOG_MAX + 1))
        whole = int(rng.integers(-100, 100)) << FCFS_FRAC
        request(signed(theta + whole, FCFS_W), k_log2, 0, *one_entry)

    with open(os.path.join(out, "accuracy.txt"), "w") as handle:
        handle.write(f"{PHASE_BOUND:.6e} {MAG_BOUND:.6e}\n")
        handle.write(f"{len(loads)}\n")
        handle.write("\n".join(loads) + "\n")
        handle.write(f"{len(requests)}\n")
        handle.write("\n".join(requests) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", choices=["table", "rmw", "shadow", "accuracy", "sweep"],
                        required=True)
    parser.add_argument("--count", type=int, default=20000)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    if args.case == "table":
        table_case(rng, args.out)
    elif args.case == "rmw":
        rmw_case(rng, args.out)
    elif args.case == "shadow":
        shadow_case(rng, args.out)
    elif args.case == "sweep":
        accuracy_case(rng, args.out, 0, sweep=True)
    else:
        accuracy_case(rng, args.out, args.count)


if __name__ == "__main__":
    main()

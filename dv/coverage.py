#!/usr/bin/env python3
"""Merge Verilator coverage from a test run and report RTL line and branch coverage."""

import argparse
import glob
import os
import subprocess
import sys

TARGET = 90.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", help="folder holding the tests' coverage.dat files")
    args = parser.parse_args()
    data = sorted(glob.glob(os.path.join(args.build, "*", "coverage.dat")))
    if not data:
        print("no coverage data found")
        return 1
    info = os.path.join(args.build, "coverage.info")
    subprocess.run(["verilator_coverage", "--write-info", info] + data, check=True)
    totals = {}
    current = None
    with open(info) as handle:
        for line in handle:
            key, _, value = line.strip().partition(":")
            if key == "SF":
                current = None
                if "/rtl/" in value and "/rtl/chk/" not in value:
                    current = totals.setdefault(os.path.basename(value), [0, 0, 0, 0])
            elif current is not None and key == "DA":
                current[0] += 1
                current[1] += int(value.split(",")[1]) > 0
            elif current is not None and key in ("BRF", "BRH"):
                current[2 if key == "BRF" else 3] += int(value)
    if not totals:
        print("no RTL file in the coverage data")
        return 1
    print(f"{'file':28s} {'lines':>14s} {'branches':>14s}")
    sums = [0, 0, 0, 0]
    for name, (lf, lh, brf, brh) in sorted(totals.items()):
        sums = [a + b for a, b in zip(sums, (lf, lh, brf, brh))]
        print(f"{name:28s} {lh:6d}/{lf:<7d} {brh:6d}/{brf:<7d}")
    line_pct = 100.0 * sums[1] / max(sums[0], 1)
    branch_pct = 100.0 * sums[3] / max(sums[2], 1)
    print(f"line coverage {line_pct:.1f}%, branch coverage {branch_pct:.1f}%, target {TARGET:.0f}%")
    return 0 if line_pct >= TARGET and branch_pct >= TARGET else 1


if __name__ == "__main__":
    sys.exit(main())

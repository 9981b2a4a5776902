#!/usr/bin/env python3
"""Merge Verilator coverage of a test run, report RTL lines, branches and cover bins."""

import argparse
import collections
import fnmatch
import os
import subprocess
import sys
import tomllib

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TARGET = 90.0

sys.path.insert(0, os.path.join(ROOT, "dv"))
import run  # noqa: E402


def load_waivers(path):
    waivers = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 4 or fields[0] not in ("file", "line", "branch", "bin") \
                    or not fields[3].strip():
                raise SystemExit(f"{path}:{number}: want kind, target, lines and reason")
            kind, target, lines, reason = fields
            span = set()
            if lines != "-":
                for part in lines.split(","):
                    low, _, high = part.partition("-")
                    span.update(range(int(low), int(high or low) + 1))
            waivers.append({"kind": kind, "target": target, "lines": span, "reason": reason,
                            "used": 0})
    return waivers


def waived(waivers, kind, target, line):
    for waiver in waivers:
        if waiver["kind"] in (kind, "file") and waiver["target"] == target \
                and (waiver["kind"] == "file" or line in waiver["lines"]):
            waiver["used"] += 1
            return True
    return False


def spans(numbers):
    numbers = sorted(numbers)
    out = []
    for number in numbers:
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in out)


def code_coverage(data, info, waivers, report):
    subprocess.run(["verilator_coverage", "--write-info", info] + data, check=True)
    files = {}
    current = None
    with open(info) as handle:
        for line in handle:
            key, _, value = line.strip().partition(":")
            if key == "SF":
                current = None
                path = os.path.relpath(os.path.realpath(value), ROOT)
                if path.startswith("rtl/") and not path.startswith("rtl/chk/"):
                    current = files.setdefault(path, {"lines": {}, "branches": {}})
            elif current is not None and key == "DA":
                number, count = (int(x) for x in value.split(",")[:2])
                current["lines"][number] = current["lines"].get(number, 0) + count
            elif current is not None and key == "BRDA":
                number, block, branch, count = value.split(",")
                slot = (int(number), block, branch)
                hits = 0 if count == "-" else int(count)
                current["branches"][slot] = current["branches"].get(slot, 0) + hits
    if not files:
        raise SystemExit("no RTL file in the coverage data")

    # A module of the file list that no test reached counts as uncovered.
    absent = []
    with open(os.path.join(ROOT, "rtl", "ib_top.f")) as handle:
        for line in handle:
            path = line.split("//")[0].strip()
            if path and path not in files and not waived(waivers, "file", path, 0):
                with open(os.path.join(ROOT, path)) as source:
                    if "module " in source.read():
                        absent.append(path)

    sums = [0, 0, 0, 0]
    report.append(f"{'file':28s} {'lines':>14s} {'branches':>14s}")
    missed = []
    for path in sorted(files):
        lines = {n: c for n, c in files[path]["lines"].items()
                 if not waived(waivers, "line", path, n)}
        branches = {s: c for s, c in files[path]["branches"].items()
                    if not waived(waivers, "branch", path, s[0])}
        counts = (len(lines), sum(c > 0 for c in lines.values()),
                  len(branches), sum(c > 0 for c in branches.values()))
        if counts[0] == 0 and counts[2] == 0:
            continue
        sums = [a + b for a, b in zip(sums, counts)]
        report.append(f"{os.path.basename(path):28s} {counts[1]:6d}/{counts[0]:<7d} "
                      f"{counts[3]:6d}/{counts[2]:<7d}")
        dead_lines = [n for n, c in lines.items() if c == 0]
        dead_branches = [s[0] for s, c in branches.items() if c == 0]
        if dead_lines or dead_branches:
            missed.append(f"{path}: lines {spans(dead_lines) or '-'}; "
                          f"branches on lines {spans(set(dead_branches)) or '-'}")
    line_pct = 100.0 * sums[1] / max(sums[0], 1)
    branch_pct = 100.0 * sums[3] / max(sums[2], 1)
    report.append("")
    report.append("UNCOVERED LINES AND BRANCHES")
    report.extend(missed or ["none"])
    report.extend(f"{path}: no coverage data" for path in absent)
    return line_pct, branch_pct, sums, absent


def cover_bins(data):
    bins = collections.OrderedDict()
    for path in data:
        seen = set()
        with open(path, errors="replace") as handle:
            for line in handle:
                if not line.startswith("C '"):
                    continue
                key, _, count = line[3:].rstrip("\n").rpartition("' ")
                fields = dict(part.split("\x02", 1) for part in key.split("\x01") if "\x02" in part)
                if fields.get("t") != "covergroup":
                    continue
                name = fields["h"]
                hits = int(count)
                entry = bins.setdefault(name, [0, 0])
                entry[0] += hits
                if hits and name not in seen:
                    entry[1] += 1
                    seen.add(name)
    return bins


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", help="folder holding the tests' coverage.dat files")
    parser.add_argument("--waivers", default=os.path.join(ROOT, "dv", "coverage_waivers.tsv"))
    parser.add_argument("--sweep", action="store_true",
                        help="merge the runs of make sweep too and check every legal mode bin")
    args = parser.parse_args()
    entries = run.load_tests()
    if args.sweep:
        with open(os.path.join(ROOT, "dv", "top", "sweep.toml"), "rb") as handle:
            entries += tomllib.load(handle)["test"]
    names = [entry["name"] for entry in entries]
    data = [os.path.join(args.build, name, "coverage.dat") for name in names]
    # A known failing test may stop before it writes its data, which is listed
    # but is no reason to fail the gate.
    known = {entry["name"] for entry in entries if entry.get("known_issue")}
    missing = [name for name, path in zip(names, data) if not os.path.exists(path)]
    missing_known = [name for name in missing if name in known]
    missing = [name for name in missing if name not in known]
    data = [path for path in data if os.path.exists(path)]
    if not data:
        print("no coverage data found")
        return 1
    waivers = load_waivers(args.waivers)
    report = [f"coverage data of {len(data)} tests", ""]
    line_pct, branch_pct, sums, absent = code_coverage(
        data, os.path.join(args.build, "coverage.info"), waivers, report)

    # COVER BINS
    bins = cover_bins(data)
    unhit = []
    report += ["", "COVER BINS (hits, tests)"]
    for name, (hits, tests) in bins.items():
        report.append(f"{name:60s} {hits:12d} {tests:5d}")
        if hits == 0:
            reasons = [w for w in waivers if w["kind"] == "bin" and fnmatch.fnmatch(name, w["target"])]
            for waiver in reasons[:1]:
                waiver["used"] += 1
            unhit.append((name, reasons[0]["reason"] if reasons else None))
    report += ["", "BINS NO TEST HITS"]
    report += [f"{name:60s} {reason or 'NO REASON GIVEN'}" for name, reason in unhit] or ["none"]
    stale = [w for w in waivers if w["used"] == 0]
    report += ["", "WAIVERS THAT MATCH NOTHING"]
    report += [f"{w['kind']} {w['target']} {spans(w['lines']) or '-'}" for w in stale] or ["none"]

    # MODE BINS
    # A mode bin is legal unless its waiver calls the mode illegal.
    mode_missed = []
    if args.sweep:
        illegal = [w for w in waivers if w["kind"] == "bin" and w["reason"].startswith("Illegal mode")]
        legal = [name for name in bins if name.startswith("cg_mode.")
                 and not any(fnmatch.fnmatch(name, w["target"]) for w in illegal)]
        mode_missed = [name for name in legal if bins[name][0] == 0]
        report += ["", f"LEGAL MODE BINS NOT HIT ({len(mode_missed)} of {len(legal)})"]
        report += mode_missed or ["none"]

    path = os.path.join(args.build, "coverage_report.txt")
    with open(path, "w") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report))

    failures = []
    if missing_known:
        print("no coverage data from the known failing tests " + " ".join(missing_known))
    if missing:
        failures.append("no coverage data from " + " ".join(missing))
    if absent:
        failures.append("no coverage data for " + " ".join(absent))
    if not bins:
        failures.append("no cover bins in the data")
    if line_pct < TARGET or branch_pct < TARGET:
        failures.append(f"below the {TARGET:.0f}% target")
    if any(reason is None for _, reason in unhit):
        failures.append("a bin that no test hits has no reason")
    if mode_missed:
        failures.append(f"{len(mode_missed)} legal mode bins not hit with the sweep merged")
    print("")
    print(f"line coverage {line_pct:.1f}% ({sums[1]}/{sums[0]}), branch coverage "
          f"{branch_pct:.1f}% ({sums[3]}/{sums[2]}), target {TARGET:.0f}%")
    print(f"cover bins hit {len(bins) - len(unhit)} of {len(bins)}, report in {path}")
    for failure in failures:
        print("FAIL: " + failure)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

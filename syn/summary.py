#!/usr/bin/env python3
import re
import sys
from collections import Counter
from pathlib import Path

MACRO = re.compile(r"^\s*(fakeram\w+|fakeregfile\w+)\s+\S+\s*\(", re.M)
CELL = re.compile(r"^\s*(\w+_ASAP7_75t_\w+|fakeram\w+|fakeregfile\w+)\s+\S+\s*\(", re.M)
SECTION = re.compile(r"^== (.+)$", re.M)


def sections(log):
    parts = SECTION.split(log)
    return dict(zip(parts[1::2], parts[2::2]))


def path_slack(section):
    match = re.search(r"(-?[\d.]+)\s+slack \(", section)
    return match.group(1) if match else "-"


def slack(section, kind):
    match = re.search(rf"worst slack {kind} (-?[\d.]+|INF)", section)
    return match.group(1) if match else "-"


def failing_paths(section, limit):
    paths = []
    for block in section.split("Startpoint: ")[1:]:
        if "Path Type: max" not in block:
            continue
        start = block.split()[0]
        end = re.search(r"Endpoint: (\S+)", block).group(1)
        value = re.search(r"(-?[\d.]+)\s+slack \(VIOLATED\)", block)
        if value:
            paths.append((float(value.group(1)), start, end))
    paths.sort()
    return paths[:limit]


def main():
    build = Path(sys.argv[1])
    rows = []
    status = 0
    for unit in sys.argv[2:]:
        netlist = build / unit / "results/asap7" / unit / "base/1_2_yosys.v"
        sta_log = build / unit / "sta.log"
        if not netlist.exists() or not sta_log.exists():
            rows.append((unit, "not run") + ("-",) * 6 + ("",))
            status = 1
            continue
        text = netlist.read_text()
        cells = len(CELL.findall(text))
        macros = Counter(MACRO.findall(text))
        parts = sections(sta_log.read_text())
        logic = parts.get("high-fanout nets cut", "")
        wide_nets = parts.get("high-fanout nets", "").split("\n")[1:]
        wide_nets = [line for line in wide_nets if line.strip()]
        macro_list = ", ".join(f"{count} {name}" for name, count in sorted(macros.items()))
        setup = slack(logic, "max")
        rows.append((
            unit,
            str(cells),
            slack(parts.get("synthesis netlist", ""), "max"),
            slack(parts.get("after repair_design", ""), "max"),
            setup,
            path_slack(parts.get("register to register", "")),
            slack(logic, "min"),
            str(len(wide_nets)),
            macro_list or "none",
        ))
        if setup == "-" or setup.startswith("-"):
            status = 1
        for value, start, end in failing_paths(logic, 5):
            print(f"{unit}: {value:.0f} ps  {start} -> {end}")

    print()
    print("Slack in ps of the netlist as written, after repair_design, with high-fanout")
    print("register nets cut, of the worst register to register path, and hold.")
    print(f"{'unit':14} {'cells':>8} {'written':>8} {'repaired':>9} {'cut':>6} "
          f"{'internal':>9} {'hold':>6} {'wide':>5}  macros")
    for unit, cells, raw, repaired, setup, internal, hold, wide, macros in rows:
        print(f"{unit:14} {cells:>8} {raw:>8} {repaired:>9} {setup:>6} "
              f"{internal:>9} {hold:>6} {wide:>5}  {macros}")
    return status


if __name__ == "__main__":
    sys.exit(main())

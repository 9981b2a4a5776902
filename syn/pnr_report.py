#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

STAGES = {"cts": "4_1_cts", "finish": "6_report"}
CORNER = re.compile(r"^Corner: (\w+)$")
SLACK = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)$")


class ReportError(Exception):
    pass


def read_metrics(path):
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError) as error:
        raise ReportError(f"{path}: {error}") from error


def metric(metrics, name, path):
    if name not in metrics:
        raise ReportError(f"{path}: no {name}")
    value = metrics[name]
    if not isinstance(value, (int, float)):
        raise ReportError(f"{path}: {name} is {value!r}")
    return value


def worst_corner(path, title):
    """Corner of the worst path in one report_checks section."""
    try:
        lines = path.read_text().splitlines()
    except OSError as error:
        raise ReportError(f"{path}: {error}") from error
    start = [i for i, line in enumerate(lines) if line.endswith(title)]
    if len(start) != 1:
        raise ReportError(f"{path}: no section '{title}'")
    corner = None
    worst = None
    for line in lines[start[0] + 2:]:
        if line.startswith("====="):
            break
        match = CORNER.match(line)
        if match:
            corner = match.group(1)
            continue
        if "slack (" in line:
            match = SLACK.match(line)
            if not match or corner is None:
                raise ReportError(f"{path}: cannot read '{line.strip()}'")
            slack = float(match.group(1))
            if worst is None or slack < worst[0]:
                worst = (slack, corner)
    if worst is None:
        raise ReportError(f"{path}: no path in '{title}'")
    return worst[1]


def unit_figures(build, unit):
    logs = build / unit / "logs/asap7" / unit / "base"
    reports = build / unit / "reports/asap7" / unit / "base"
    figures = {}

    # TIMING
    for stage, log in STAGES.items():
        path = logs / f"{log}.json"
        metrics = read_metrics(path)
        for check in ("setup", "hold"):
            for kind in ("ws", "tns"):
                name = f"{stage}__timing__{check}__{kind}"
                figures[f"{stage} {check} {kind}"] = metric(metrics, name, path)
        report = reports / f"{'4_cts_final' if stage == 'cts' else '6_finish'}.rpt"
        for check, delay in (("setup", "max"), ("hold", "min")):
            title = f"report_checks -path_delay {delay}"
            figures[f"{stage} {check} corner"] = worst_corner(report, title)

    # AREA
    path = logs / "6_report.json"
    metrics = read_metrics(path)
    figures["cells"] = metric(metrics, "finish__design__instance__count__stdcell", path)
    figures["macros"] = metric(metrics, "finish__design__instance__count__macros", path)
    figures["area"] = metric(metrics, "finish__design__instance__area", path)
    figures["util"] = metric(metrics, "finish__design__instance__utilization", path)

    # ROUTING
    path = logs / "5_2_route.json"
    metrics = read_metrics(path)
    figures["drc"] = metric(metrics, "detailedroute__route__drc_errors", path)
    figures["antenna"] = metric(metrics, "detailedroute__antenna__violating__nets", path)
    return figures


def main():
    args = [arg for arg in sys.argv[1:] if not arg.startswith("--unlaid=")]
    unlaid = [arg.split("=", 1)[1] for arg in sys.argv[1:] if arg.startswith("--unlaid=")]
    if len(args) < 2:
        sys.exit("usage: pnr_report.py BUILD UNIT... [--unlaid=UNIT]...")
    build = Path(args[0])
    failed = False
    header = ("unit", "cells", "macros", "area um2", "util %",
              "cts setup ws/tns", "cts hold ws/tns",
              "route setup ws/tns", "route hold ws/tns", "drc", "antenna")
    print(" | ".join(header))
    for unit in args[1:]:
        try:
            f = unit_figures(build, unit)
        except ReportError as error:
            print(f"{unit} | FAIL {error}")
            failed = True
            continue
        row = [unit, f"{f['cells']:.0f}", f"{f['macros']:.0f}",
               f"{f['area']:.0f}", f"{100 * f['util']:.1f}"]
        for stage in STAGES:
            for check in ("setup", "hold"):
                row.append(f"{f[f'{stage} {check} ws']:.1f}/{f[f'{stage} {check} tns']:.0f}"
                           f" ({f[f'{stage} {check} corner']})")
        row += [f"{f['drc']:.0f}", f"{f['antenna']:.0f}"]
        problems = []
        if f["finish setup ws"] < 0 or f["finish hold ws"] < 0:
            problems.append("negative slack")
        if f["drc"] > 0:
            problems.append("DRC errors")
        if problems:
            row.append("FAIL " + ", ".join(problems))
            failed = True
        print(" | ".join(row))
    for unit in unlaid:
        print(f"{unit} | FAIL no layout run")
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

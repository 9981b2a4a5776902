#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants.tsv and run each against its test."""

import argparse
import os
import random
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
COLUMNS = ["id", "file", "line", "kind", "old", "new", "test", "status"]
SKIP = re.compile(r"ib_pkg|ib_ram_|ib_rst_sync|ib_fft_twiddle|ib_top\.sv")

# Fixed operator list, tried in this order on a drawn line.
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (">>>", ">>"),
    (" + ", " - "),
    (" - ", " + "),
    (" * ", " + "),
    ("if (", "if (!"),
]
CONTROL = re.compile(r"if \(|==|!=|&&|\|\||1'b[01]| < | > ")
DATA = re.compile(r" \+ | - | \* |>>>")


def read_table():
    if not os.path.exists(TABLE):
        return []
    rows = []
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith("#") or line.startswith("id\t") or not line.strip():
                continue
            rows.append(dict(zip(COLUMNS, line.rstrip("\n").split("\t"))))
    return rows


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: each row is a one-line fault applied to a copy of\n")
        handle.write("# the RTL and run against the named test; the product never carries them.\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")


def candidates(kind, only=None):
    out = []
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        if not name.endswith(".sv") or SKIP.search(name):
            continue
        if only and not re.match(only, name):
            continue
        with open(os.path.join(ROOT, "rtl", name)) as handle:
            for number, text in enumerate(handle, 1):
                code = text.split("//")[0]
                if not code.strip() or re.search(r"assert|localparam|genvar|parameter", code):
                    continue
                is_control = bool(CONTROL.search(code))
                is_data = bool(DATA.search(code)) and not is_control
                if (kind == "control" and is_control) or (kind == "data" and is_data):
                    out.append(f"rtl/{name}:{number}")
    return out


def mutate(text):
    code, sep, comment = text.partition("//")
    for old, new in OPERATORS:
        if old in code:
            return code.replace(old, new, 1) + sep + comment
    return None


def draw(count, tests, only=None):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    for kind in ("control", "data"):
        pool = "\n".join(c for c in candidates(kind, only) if tuple(c.split(":")) not in taken)
        with tempfile.NamedTemporaryFile() as source:
            source.write(random.Random(f"ibarra-{kind}-{len(rows)}").randbytes(1 << 16))
            source.flush()
            picked = subprocess.run(["shuf", f"--random-source={source.name}", "-n", str(count)],
                                    input=pool, capture_output=True, text=True, check=True)
        for place in picked.stdout.split():
            path, number = place.split(":")
            with open(os.path.join(ROOT, path)) as handle:
                old = handle.readlines()[int(number) - 1].rstrip("\n")
            new = mutate(old)
            if new is None:
                continue
            unit = re.match(r"rtl/ib_([a-z]+)", path).group(1)
            next_id = max((int(r["id"][1:]) for r in rows), default=0) + 1
            rows.append({"id": f"M{next_id:02d}", "file": path, "line": number,
                         "kind": kind, "old": old.strip(), "new": new.strip(),
                         "test": tests.get(unit, "none"), "status": "drawn"})
    write_table(rows)


def locate(lines, number, old):
    """The drawn line, or the same text nearest to it when edits above have moved it."""
    places = [index for index, text in enumerate(lines) if text.strip() == old]
    if not places:
        return None
    return min(places, key=lambda index: abs(index - number))


def run_one(row, python, build):
    copy = os.path.join(build, row["id"], "tree")
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".venv", ".git"))
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = locate(lines, int(row["line"]) - 1, row["old"])
    if number is None:
        return "line gone"
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    result = subprocess.run([python, os.path.join(copy, "dv", "run.py"), "--root", copy,
                             "--python", python, "--build", os.path.join(build, row["id"]),
                             "-j", "1"] + row["test"].split("+"), capture_output=True, text=True)
    if "FAIL (build)" in result.stdout:
        return "no build"
    if "FAIL (wall-clock" in result.stdout:
        return "time-out"
    return "killed" if re.search(r"^FAIL\s", result.stdout, re.M) else "survived"


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    drawing = sub.add_parser("draw")
    drawing.add_argument("--per-kind", type=int, default=15)
    drawing.add_argument("--test", action="append", default=[], help="unit=test")
    drawing.add_argument("--only", help="draw only from rtl files whose names match this pattern")
    running = sub.add_parser("run")
    running.add_argument("--python", default=sys.executable)
    running.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    running.add_argument("-j", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.per_kind, dict(item.split("=", 1) for item in args.test), args.only)
        return 0
    rows = [r for r in read_table() if not r["status"].startswith(("pending", "waived", "equivalent"))]
    from concurrent.futures import ThreadPoolExecutor
    with ThreadPoolExecutor(max_workers=args.j) as pool:
        verdicts = list(pool.map(lambda r: run_one(r, args.python, args.build), rows))
    killed = survived = 0
    for row, verdict in zip(rows, verdicts):
        print(f"{row['id']} {verdict:9s} {row['file']}:{row['line']} {row['test']}")
        killed += verdict == "killed"
        survived += verdict != "killed"
    print(f"{killed} passed, {survived} failed")
    return 1 if survived else 0


if __name__ == "__main__":
    sys.exit(main())

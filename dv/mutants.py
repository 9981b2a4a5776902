#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants.tsv and run each against its test."""

import argparse
import glob
import os
import random
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
COLUMNS = ["id", "file", "line", "kind", "old", "new", "test", "status", "set"]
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
            row = dict(zip(COLUMNS, line.rstrip("\n").split("\t")))
            row.setdefault("set", "ci")
            rows.append(row)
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
                         "test": tests.get(unit, "none"), "status": "drawn", "set": "ci"})
    write_table(rows)


# SECOND CAMPAIGN
# Every RTL file gets one fault per 100 lines or part of it. A drawn line takes
# the first kind in KINDS, rotated by its place, that applies to it.
CAMPAIGN_SKIP = re.compile(r"ib_stg_table|ib_fft_twiddle")  # generated constant tables
CI_SHARE = 10  # every tenth new row runs in CI, the rest under mutants-all
TOP_TESTS = "top_smoke_n4_k16+top_n16_k64_m4_p4+top_commit+top_soft_reset+top_refresh_target"
UNIT_DIRS = {"cal": "ctn", "rcp": "sgr"}
OPERATOR_SWAPS = [("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"), (" & ", " | "),
                  (" | ", " & "), (" ^ ", " | "), (" + ", " - "), (" - ", " + "),
                  (" << ", " >> "), (" >> ", " << "), (" < ", " <= "), (" > ", " >= ")]
LITERAL = re.compile(r"(\d+)'([dhb])([0-9a-fA-F_]+)")
DECLARATION = re.compile(r"^\s*(input|output|logic|wire|reg)\b")
WIDTH = re.compile(r"\[([^\[\]:]+?)\s*-\s*1\s*:\s*0\]")
CAST = re.compile(r"(?<![\w'])([A-Z][A-Z0-9_]*)'\(")
RESET_VALUE = re.compile(r"(<=\s*)('0|'1|1'b[01])(\s*;)")
DIFFERENCE = re.compile(r"([\w.]+(?:\[[^\[\]]*\])?) - ([\w.]+(?:\[[^\[\]]*\])?)")
CHOICE = re.compile(r"\?\s*([\w.']+(?:\[[^\[\]]*\])?)\s*:\s*([\w.']+(?:\[[^\[\]]*\])?)\s*;")


def fault_operator(code, context):
    for old, new in OPERATOR_SWAPS:
        if old in code and not (old == " < " and "<=" in code):
            return code.replace(old, new, 1)
    return None


def fault_constant(code, context):
    match = LITERAL.search(code)
    if match:
        width, base, digits = match.groups()
        value = int(digits.replace("_", ""), {"d": 10, "h": 16, "b": 2}[base]) ^ 1
        text = {"d": str(value), "h": format(value, "x"), "b": format(value, "b")}[base]
        return code[: match.start()] + f"{width}'{base}{text}" + code[match.end():]
    for old, new in (("'0", "'1"), ("'1", "'0")):
        if old in code and not re.search(r"\d" + old, code):
            return code.replace(old, new, 1)
    return None


def fault_condition(code, context):
    start = code.find("if (")
    if start < 0:
        return None
    depth = 0
    for index in range(start + 3, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            inner = code[start + 4: index]
            return code[:start] + "if (!(" + inner + "))" + code[index + 1:]
    return None


def fault_width(code, context):
    if DECLARATION.match(code) and WIDTH.search(code):
        return WIDTH.sub(lambda m: f"[{m.group(1).strip()} - 2:0]", code, count=1)
    if CAST.search(code):
        return CAST.sub(lambda m: f"({m.group(1)} - 1)'(", code, count=1)
    return None


def fault_reset(code, context):
    if not context.get("in_reset") or not RESET_VALUE.search(code):
        return None
    flip = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}
    return RESET_VALUE.sub(lambda m: m.group(1) + flip[m.group(2)] + m.group(3), code, count=1)


def fault_swap(code, context):
    match = CHOICE.search(code)
    if match and match.group(1) != match.group(2):
        return code[: match.start()] + f"? {match.group(2)} : {match.group(1)};" + code[match.end():]
    match = DIFFERENCE.search(code)
    if match and match.group(1) != match.group(2) and not code.lstrip().startswith(("input", "output")):
        return code[: match.start()] + f"{match.group(2)} - {match.group(1)}" + code[match.end():]
    return None


KINDS = [("operator", fault_operator), ("constant", fault_constant),
         ("condition", fault_condition), ("width", fault_width),
         ("reset", fault_reset), ("swap", fault_swap)]


def campaign_lines(path):
    """Each line of a file that some kind can change, with the kinds in rotated order."""
    with open(os.path.join(ROOT, path)) as handle:
        lines = handle.readlines()
    in_reset = False
    out = []
    for number, text in enumerate(lines, 1):
        code, sep, comment = text.rstrip("\n").partition("//")
        if "if (!rst_n)" in code:
            in_reset = True
        elif re.search(r"\belse\b|always_ff|always_comb|\bassign\b", code):
            in_reset = False
        if not code.strip() or re.search(r"assert|cover|property|localparam|parameter|genvar|"
                                          r"import|module|\$error|\$fatal", code):
            continue
        context = {"in_reset": in_reset and "if (!rst_n)" not in code}
        start = number % len(KINDS)
        for kind, fault in KINDS[start:] + KINDS[:start]:
            new = fault(code, context)
            if new is not None and new != code:
                out.append((number, kind, text.strip(), (new + sep + comment).strip()))
                break
    return lines, out


def unit_tests(path):
    unit = re.match(r"rtl/ib_([a-z]+)", path).group(1)
    manifest = os.path.join(ROOT, "dv", "unit", UNIT_DIRS.get(unit, unit), "manifest.toml")
    if not os.path.exists(manifest):
        return TOP_TESTS
    with open(manifest) as handle:
        names = re.findall(r'^name\s*=\s*"([^"]+)"', handle.read(), re.M)
    if unit == "sgr" or unit == "rcp":
        names += ["rcp_vectors"]
    return "+".join(dict.fromkeys(names))


def draw_campaign():
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    first = max(int(r["id"][1:]) for r in rows) + 1
    count = 0
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        if not name.endswith(".sv") or CAMPAIGN_SKIP.search(name):
            continue
        path = f"rtl/{name}"
        lines, pool = campaign_lines(path)
        pool = [item for item in pool if (path, str(item[0])) not in taken]
        want = min(len(pool), -(-len(lines) // 100))
        if want == 0:
            continue
        with tempfile.NamedTemporaryFile() as source:
            source.write(random.Random(f"ibarra-campaign-{name}").randbytes(1 << 16))
            source.flush()
            picked = subprocess.run(["shuf", f"--random-source={source.name}", "-n", str(want)],
                                    input="\n".join(str(item[0]) for item in pool),
                                    capture_output=True, text=True, check=True)
        chosen = {int(value) for value in picked.stdout.split()}
        for number, kind, old, new in pool:
            if number not in chosen:
                continue
            ident = first + count
            rows.append({"id": f"M{ident:03d}", "file": path, "line": str(number), "kind": kind,
                         "old": old, "new": new, "test": unit_tests(path), "status": "drawn",
                         "set": "ci" if count % CI_SHARE == 0 else "all"})
            count += 1
    write_table(rows)
    print(f"drew {count} rows")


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
                             "-j", "1", "--stop-on-fail"] + row["test"].split("+"),
                            capture_output=True, text=True)
    # A row leaves only its test logs, because the copies and models of every
    # row together outgrow the disk.
    shutil.rmtree(copy, ignore_errors=True)
    for model in glob.glob(os.path.join(build, row["id"], "obj-*")):
        shutil.rmtree(model, ignore_errors=True)
    if "FAIL (build)" in result.stdout:
        return "no build"
    # The generators and the runner are not under test, so their failure is no kill.
    if "FAIL (generator)" in result.stdout or "FAIL (runner" in result.stdout:
        return "no run"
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
    sub.add_parser("draw-campaign")
    running = sub.add_parser("run")
    running.add_argument("--all", action="store_true", help="every row, not only the CI share")
    running.add_argument("--ids", help="only these comma-separated ids")
    running.add_argument("--python", default=sys.executable)
    running.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    running.add_argument("-j", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()
    if args.command == "run" and os.sep in args.python:
        args.python = os.path.abspath(args.python)
    if args.command == "draw":
        draw(args.per_kind, dict(item.split("=", 1) for item in args.test), args.only)
        return 0
    if args.command == "draw-campaign":
        draw_campaign()
        return 0
    rows = [r for r in read_table() if not r["status"].startswith(("pending", "waived", "equivalent"))]
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids.split(",")]
    elif not args.all:
        rows = [r for r in rows if r["set"] == "ci"]
    from concurrent.futures import ThreadPoolExecutor
    with ThreadPoolExecutor(max_workers=args.j) as pool:
        verdicts = list(pool.map(lambda r: run_one(r, args.python, args.build), rows))
    killed = survived = listed = 0
    for row, verdict in zip(rows, verdicts):
        note = ""
        if verdict != "killed" and row["status"].startswith("listed"):
            note = " (listed survivor, not counted)"
            listed += 1
        else:
            killed += verdict == "killed"
            survived += verdict != "killed"
        print(f"{row['id']} {verdict:9s} {row['file']}:{row['line']} {row['test']}{note}")
    print(f"listed survivors: {listed}")
    print(f"{killed} passed, {survived} failed")
    return 1 if survived else 0


if __name__ == "__main__":
    sys.exit(main())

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
import time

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
            row = dict(zip(COLUMNS, line.rstrip("\n").split("\t")))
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
                         "test": tests.get(unit, "none"), "status": "drawn"})
    write_table(rows)


# SECOND CAMPAIGN
# Every RTL file gets one fault per 100 lines or part of it. A drawn line takes
# the first kind in KINDS, rotated by its place, that applies to it.
CAMPAIGN_SKIP = re.compile(r"ib_stg_table|ib_fft_twiddle")  # generated constant tables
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
                         "old": old, "new": new, "test": unit_tests(path), "status": "drawn"})
            count += 1
    write_table(rows)
    print(f"drew {count} rows")


def locate(lines, number, old):
    """The drawn line, or the same text nearest to it when edits above have moved it."""
    places = [index for index, text in enumerate(lines) if text.strip() == old]
    if not places:
        return None
    return min(places, key=lambda index: abs(index - number))


def apply(row, copy):
    """Copy the tree and put the row's fault in the copy; False when its line is gone."""
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".venv", ".git"))
    if row is None:
        return True
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = locate(lines, int(row["line"]) - 1, row["old"])
    if number is None:
        return False
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def cache_env(build):
    env = dict(os.environ)
    if shutil.which("ccache"):
        env.update(OBJCACHE="ccache", CCACHE_DIR=os.path.join(build, "ccache"),
                   CCACHE_BASEDIR=build, CCACHE_NOHASHDIR="1", CCACHE_MAXSIZE="20G")
    return env


# Small output files, so that a mutant's change reaches few of them and the
# cache serves the rest.
SPLIT = ["--vflag=--output-split", "--vflag=3000", "--vflag=--output-split-cfuncs", "--vflag=3000",
         "--vflag=--output-groups", "--vflag=0"]
ROW_LIMIT = 3600  # seconds for the builds and runs of one row
RESULT = re.compile(r"^(PASS|FAIL(?: \([^)]*\))?)\s+(\S+)\s+(\d+) s", re.M)


def run_one(row, python, build):
    started = time.monotonic()
    copy = os.path.join(build, row["id"], "tree")
    if not apply(row, copy):
        return "line gone", "", 0
    command = [python, os.path.join(copy, "dv", "run.py"), "--root", copy, "--python", python,
               "--build", os.path.join(build, row["id"]), "-j", "1", "--stop-on-fail",
               "--in-order", "--relative"] + SPLIT + row["test"].split("+")
    # A runner that stops answering fails its row instead of holding the table.
    try:
        result = subprocess.run(command, capture_output=True, text=True, env=cache_env(build),
                                timeout=ROW_LIMIT)
    except subprocess.TimeoutExpired:
        shutil.rmtree(copy, ignore_errors=True)
        return "time-out", "runner", time.monotonic() - started
    # A row leaves only its test logs, because the copies and models of every
    # row together outgrow the disk.
    shutil.rmtree(copy, ignore_errors=True)
    for model in glob.glob(os.path.join(build, row["id"], "obj-*")):
        shutil.rmtree(model, ignore_errors=True)
    seconds = time.monotonic() - started
    failed = [(verdict, name) for verdict, name, _ in RESULT.findall(result.stdout)
              if verdict != "PASS"]
    if not failed:
        ran = RESULT.findall(result.stdout)
        return ("survived" if ran and result.returncode == 0 else "no run"), "", seconds
    verdict, name = failed[0]
    if verdict == "FAIL":
        return "killed", name, seconds
    if verdict == "FAIL (build)":
        return "no build", name, seconds
    if "wall-clock" in verdict:
        return "time-out", name, seconds
    # The generators and the runner are not under test, so their failure is no kill.
    return "no run", name, seconds


def warm(rows, python, build, jobs):
    """Build the unchanged model of each row's first test, so that the cache holds it."""
    copy = os.path.join(build, "unchanged", "tree")
    apply(None, copy)
    first = list(dict.fromkeys(row["test"].split("+")[0] for row in rows))
    subprocess.run([python, os.path.join(copy, "dv", "run.py"), "--root", copy, "--python", python,
                    "--build", os.path.join(build, "unchanged"), "-j", str(jobs), "--relative",
                    "--build-only"] + SPLIT + first, capture_output=True, text=True, env=cache_env(build))
    shutil.rmtree(os.path.join(build, "unchanged"), ignore_errors=True)


# EQUIVALENCE CHECK
# Both versions of the row's module are elaborated and flattened by Yosys,
# every register becomes an input for its output and an output for its next
# value, and a miter of the two must hold for every input and register value
# (combinational equivalence on the registers of the same name). Undefined
# constants and the unused words of a mapped memory are taken as zero in both
# versions, so they cannot differ on their own. A fault whose
# effect rests on which states the rest of the block can reach fails this
# check and needs a proof of its own.
EQUIV = re.compile(r"proved by the equivalence check of (\w+)((?: (?:with|and with) [\w=]+(?: [\w=]+)*)*)")
EQUIV_READ = """read_slang --top {top} {params} {files}
prep -flatten -top {top}
memory_map
setundef -undriven -zero
opt_clean
async2sync
dffunmap
splitnets -driver
write_rtlil {out}
"""
EQUIV_PROOF = """read_rtlil {gold}
read_rtlil {gate}
expose -evert-dff -shared gold gate
miter -equiv -flatten gold gate miter
hierarchy -top miter
opt_clean
select -assert-none t:$dff t:$mem_v2
setundef -undriven -anyseq
setundef -zero
techmap
opt -fast
aigmap
write_aiger -zinit {aig}
"""
# Registers that the frontend splits by bit get private names, which the
# miter would not pair, so they are made public in both versions alike.
PRIVATE_REGISTER = re.compile(r"(?<![\w\\$])\$driver\$")


def public_registers(text):
    text = PRIVATE_REGISTER.sub(lambda _: "\\driver$", text)
    # Memory words become registers with a numbered private name each.
    text = re.sub(r"^(  cell \$dff )\$memory\\(\S+)\$\d+$", lambda m: m.group(1) + "\\memory$" + m.group(2),
                  text, flags=re.M)
    # The reset mux that async2sync puts after a register leaves its output
    # with a private name, so it is named after the register.
    for cell, wire in re.findall(r"^  cell \$dff (\\\S+)\n(?:    .*\n)*?    connect \\Q (\$\S+)\n",
                                 text, re.M):
        text = re.sub(re.escape(wire) + r"(?=[\s\[])", lambda _: cell + "$q", text)
    return text


def rtl_files(tree):
    with open(os.path.join(tree, "rtl", "ib_top.f")) as handle:
        names = [line.split("//")[0].strip() for line in handle]
    return [os.path.join(tree, name) for name in names if name.endswith(".sv")]


def yosys(script, log):
    with open(log + ".ys", "w") as handle:
        handle.write(script)
    return subprocess.run(["yosys", "-q", "-l", log, log + ".ys"], capture_output=True,
                          text=True, env=dict(os.environ, TMPDIR="/tmp")).returncode


def equiv_one(row, build):
    started = time.monotonic()
    match = EQUIV.search(row["status"])
    top = match.group(1)
    # Each parameter set that the block instantiates the module with is checked.
    sets = [item.split() for item in re.split(r" (?:and )?with ", match.group(2))[1:]] or [[]]
    verdicts = [equiv_set(row, build, top, params) for params in sets]
    failed = [item for item in verdicts if item[0] != "proved"]
    verdict, gates = failed[0] if failed else verdicts[-1]
    return verdict, gates, time.monotonic() - started


def equiv_set(row, build, top, params):
    work = os.path.join(build, row["id"], "_".join(params) or "default")
    copy = os.path.join(work, "tree")
    if not apply(row, copy):
        return "line gone", ""
    for name, tree in (("gold", ROOT), ("gate", copy)):
        out = os.path.join(work, name + ".il")
        code = yosys(EQUIV_READ.format(top=top, files=" ".join(rtl_files(tree)), out=out,
                                       params=" ".join("-G " + item for item in params)),
                     os.path.join(work, name + ".log"))
        if code != 0:
            shutil.rmtree(copy, ignore_errors=True)
            return "not proved", f"{name} did not elaborate"
        with open(out) as handle:
            text = handle.read()
        text = re.sub(r"^module \\" + top + "$", lambda _: "module \\" + name, text, flags=re.M)
        with open(out, "w") as handle:
            handle.write(public_registers(text))
    shutil.rmtree(copy, ignore_errors=True)
    aig = os.path.join(work, "miter.aig")
    code = yosys(EQUIV_PROOF.format(gold=os.path.join(work, "gold.il"),
                                    gate=os.path.join(work, "gate.il"), aig=aig),
                 os.path.join(work, "equiv.log"))
    for name in ():
        os.remove(os.path.join(work, name))
    if code != 0:
        return "not proved", "no miter"
    # The miter has one output and no register left; ABC must show that the
    # output can never be 1.
    result = subprocess.run(["yosys-abc", "-c", f"read_aiger {aig}; print_stats; iprove"],
                            capture_output=True, text=True)
    with open(os.path.join(work, "abc.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    shape = re.search(r"i/o =\s*(\d+)/\s*(\d+)\s+lat =\s*(\d+)\s+and =\s*(\d+)", result.stdout)
    proved = (result.returncode == 0 and shape and shape.group(2) == "1"
              and shape.group(3) == "0" and "UNSATISFIABLE" in result.stdout)
    gates = f"{shape.group(4)} AND gates left after merging" if shape else "no AIG"
    return ("proved" if proved else "not proved"), gates


def ci_proofs():
    with open(os.path.join(ROOT, "Makefile")) as handle:
        text = handle.read().replace("\\\n", " ")
    match = re.search(r"^PROOFS_CI :=(.*)$", text, re.M)
    return set(match.group(1).split()) if match else set()


def run_table(args):
    table = read_table()
    rows = [r for r in table if not r["status"].startswith(("waived", "equivalent"))]
    checks = [r for r in table if r["status"].startswith("equivalent") and EQUIV.search(r["status"])]
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids.split(",")]
        checks = [r for r in checks if r["id"] in args.ids.split(",")]
    # Top-level models take longest, so their rows start first.
    rows.sort(key=lambda r: not r["test"].startswith("top_"))
    if not rows and not checks:
        print("no row selected")
        return 1
    from concurrent.futures import ThreadPoolExecutor
    if not shutil.which("ccache"):
        print("ccache not found: every model is built from scratch")
    if rows:
        warm(rows, args.python, args.build, args.j)
    with ThreadPoolExecutor(max_workers=args.j) as pool:
        proofs_run = pool.map(lambda r: equiv_one(r, args.build), checks)
        results = list(pool.map(lambda r: run_one(r, args.python, args.build), rows))
        proofs_run = list(proofs_run)
    counts = {"killed": 0, "survived": 0, "listed": 0, "other": 0}
    for row, (verdict, test, seconds) in zip(rows, results):
        note = ""
        if verdict == "killed":
            counts["killed"] += 1
            note = f" by {test}"
        elif verdict == "survived" and row["status"].startswith("listed"):
            counts["listed"] += 1
            note = " (listed survivor, known issue)"
        elif verdict == "survived":
            counts["survived"] += 1
        else:
            counts["other"] += 1
            note = f" ({test})" if test else ""
        print(f"{row['id']:5s} {verdict:9s} {seconds:5.0f} s {row['file']}:{row['line']}{note}")
    checked = unproved = 0
    for row, (verdict, nets, seconds) in zip(checks, proofs_run):
        checked += verdict == "proved"
        unproved += verdict != "proved"
        print(f"{row['id']:5s} {verdict:9s} {seconds:5.0f} s {row['file']}:{row['line']} "
              f"equivalence check {nets}")
    # The other equivalent rows are settled by their proofs, which formal-ci runs.
    proofs = ci_proofs()
    equivalent = waived = missing = 0
    for row in table:
        if row["status"].startswith("waived"):
            waived += 1
        elif row["status"].startswith("equivalent") and EQUIV.search(row["status"]):
            continue
        elif row["status"].startswith("equivalent"):
            names = re.findall(r"formal/(\w+)\.(?:sby|eqy)", row["status"])
            absent = [name for name in names if name not in proofs]
            if not names or absent:
                missing += 1
                print(f"{row['id']:5s} equivalent, but no proof of it runs in formal-ci")
            else:
                equivalent += 1
    whole = not args.ids
    print(f"table: {len(table)} rows, {len(rows)} run")
    print(f"killed: {counts['killed']}")
    print(f"survived: {counts['survived']}")
    print(f"listed survivors (known issues): {counts['listed']}")
    print(f"no build, no run or time-out: {counts['other']}")
    print(f"equivalent, proved by the equivalence check: {checked}")
    print(f"equivalent, equivalence check failed: {unproved}")
    print(f"equivalent, proved in formal-ci: {equivalent}")
    print(f"equivalent without a CI proof: {missing}")
    print(f"waived: {waived} (at most 2)")
    failed = counts["survived"] + counts["other"] + unproved
    failed += missing + (waived > 2) if whole else 0
    print(f"{counts['killed'] + counts['listed'] + checked} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    drawing = sub.add_parser("draw")
    drawing.add_argument("--per-kind", type=int, default=15)
    drawing.add_argument("--test", action="append", default=[], help="unit=test")
    drawing.add_argument("--only", help="draw only from rtl files whose names match this pattern")
    sub.add_parser("draw-campaign")
    running = sub.add_parser("run")
    running.add_argument("--ids", help="only these comma-separated ids")
    running.add_argument("--python", default=sys.executable)
    running.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    running.add_argument("-j", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.per_kind, dict(item.split("=", 1) for item in args.test), args.only)
        return 0
    if args.command == "draw-campaign":
        draw_campaign()
        return 0
    if os.sep in args.python:
        args.python = os.path.abspath(args.python)
    args.build = os.path.abspath(args.build)
    return run_table(args)


if __name__ == "__main__":
    sys.exit(main())

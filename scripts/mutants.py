#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants.tsv and run them on copies.

The catching test of a row is written as DIR:TEST, a test named in DIR's
tests.txt. In the copy we run `make -C DIR build`, where a failure means the
mutant does not build, and then `make -C DIR test TESTS=TEST`, whose closing
"N passed, M failed" line decides. The testbench's own cycle limit is the
watchdog, and its wall-clock limit is raised above ours so that a hang ends as
a timeout, which is no kill.
"""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
CI_UNITS = ROOT / "dv" / "mutants_ci.txt"
WORK = ROOT / "build" / "mutants"
COPIED = ["rtl", "dv", "include", "Makefile"]
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "waived"]
HEADER = (
    "# Deliberate test bugs. Each row is a one-line RTL fault that "
    "scripts/mutants.py applies to a copy of the repository under "
    "build/mutants/<id>, never to the design itself.\n"
    "# The test column is DIR:TEST for a test in DIR/tests.txt, or - while no "
    "test is named.\n"
    + "\t".join(COLUMNS)
    + "\n"
)
MAX_WAIVED = 2
DEFAULT_SEED = "narmada-dbf mutants"

# Fault list, in order: name, pattern, replacement
OPERATORS = [
    ("== to !=", r"(?<![=!<>])==(?!=)", "!="),
    ("!= to ==", r"!=(?!=)", "=="),
    ("< to <=", r"(?<![<=!>])<(?![<=>-])", "<="),
    ("> to >=", r"(?<![>=<|-])>(?![>=])", ">="),
    (">= to >", r"(?<![>])>=", ">"),
    ("+ to -", r"(?<![+])\+(?![+:=])", "-"),
    ("- to +", r"(?<![-<|])-(?![-:>=])", "+"),
    ("&& to ||", r"&&", "||"),
    ("|| to &&", r"\|\|", "&&"),
    ("& to |", r"(?<![&~])&(?![&=])", "|"),
    ("| to &", r"(?<![|~])\|(?![|=>-])", "&"),
    (">>> to >>", r">>>", ">>"),
    ("~ removed", r"~(?![&|^])", ""),
    ("! removed", r"!(?!=)", ""),
    ("1'b1 to 1'b0", r"1'b1", "1'b0"),
    ("1'b0 to 1'b1", r"1'b0", "1'b1"),
    ("'0 to '1", r"(?<![\w'])'0(?![\w])", "'1"),
    ("'1 to '0", r"(?<![\w'])'1(?![\w])", "'0"),
    ("$signed to $unsigned", r"\$signed\(", "$unsigned("),
    ("index +1", r"\[([A-Za-z_]\w*)\]", r"[\1 + 1]"),
]

CONDITION_RE = re.compile(r"\b(if|case[zx]?)\s*\(")
ALWAYS_RE = re.compile(r"\balways(_ff|_comb|_latch)?\b")
ASSIGN_RE = re.compile(r"^\s*assign\b")
SKIP_RE = re.compile(r"\b(assert|assume|cover|property|\$error|\$fatal|\$display|\$info|\$warning)\b")
LHS_RE = re.compile(
    r"^\s*(?:assign\s+)?(?:end\s+else\s+)?([A-Za-z_][\w.]*)(?:\[[^\]]*\])*\s*(<=|=)(?!=)")
LOOP_RE = re.compile(r"^\s*for\s*\(")
CONTROL_NAME_RE = re.compile(
    r"state|valid|vld|enable|(^|_)en(_|$)|count|cnt|fsm|busy|pending|ready|rdy|ptr|level|"
    r"full|empty|armed|phase|(^|_)req(_|$)|(^|_)ack(_|$)|done|start|active|run|freeze|sticky"
)


def fail(message):
    print(f"mutants: {message}", file=sys.stderr)
    sys.exit(2)


# Table

def read_table():
    if not TABLE.exists():
        fail(f"{TABLE.relative_to(ROOT)} is missing")
    rows = []
    for number, text in enumerate(TABLE.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#") or text.startswith("id\t"):
            continue
        fields = text.split("\t")
        if len(fields) == 7:
            fields.append("")
        if len(fields) != len(COLUMNS):
            fail(f"{TABLE.name}:{number}: expected {len(COLUMNS)} columns, found {len(fields)}")
        row = dict(zip(COLUMNS, fields))
        if not row["line"].isdigit():
            fail(f"{TABLE.name}:{number}: line column is not a number")
        if row["waived"] and not row["waived"].startswith("waived:"):
            fail(f"{TABLE.name}:{number}: column 8 must be empty or 'waived: reason'")
        rows.append(row)
    ids = [row["id"] for row in rows]
    if len(ids) != len(set(ids)):
        fail(f"{TABLE.name}: duplicate ids")
    waived = [row["id"] for row in rows if row["waived"]]
    if len(waived) > MAX_WAIVED:
        fail(f"{TABLE.name}: {len(waived)} waived rows ({', '.join(waived)}), at most {MAX_WAIVED}")
    return rows


def append_rows(rows):
    new_table = not TABLE.exists()
    with TABLE.open("a") as handle:
        if new_table:
            handle.write(HEADER)
        for row in rows:
            for column in COLUMNS:
                if "\t" in row[column] or "\n" in row[column]:
                    fail(f"{row['id']}: tab or newline in column {column}")
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


def read_ci_units():
    if not CI_UNITS.exists():
        fail(f"{CI_UNITS.relative_to(ROOT)} is missing")
    units = []
    for text in CI_UNITS.read_text().splitlines():
        text = text.split("#", 1)[0].strip()
        if text:
            units.append(text)
    return units


# Draw

def code_lines(path):
    """Yield (number, text, code) with comments removed from code."""
    in_block = False
    for number, text in enumerate(path.read_text().splitlines(), 1):
        code = ""
        rest = text
        while rest:
            if in_block:
                end = rest.find("*/")
                if end < 0:
                    rest = ""
                else:
                    in_block = False
                    rest = rest[end + 2:]
            else:
                line_comment = rest.find("//")
                block = rest.find("/*")
                if block >= 0 and (line_comment < 0 or block < line_comment):
                    code += rest[:block]
                    in_block = True
                    rest = rest[block + 2:]
                elif line_comment >= 0:
                    code += rest[:line_comment]
                    rest = ""
                else:
                    code += rest
                    rest = ""
        yield number, text, code


def count_words(code, word):
    return len(re.findall(rf"\b{word}\b", code))


def candidates(path):
    """Lines inside always blocks and assign statements, with their kind."""
    found = []
    in_always = False
    opened = False
    depth = 0
    in_assign = False
    for number, text, code in code_lines(path):
        if not code.strip():
            continue
        kind = None
        if not in_always and ALWAYS_RE.search(code):
            in_always = True
            opened = False
            depth = 0
        if in_always:
            kind = "data"
            if CONDITION_RE.search(code):
                kind = "control"
            else:
                match = LHS_RE.match(code)
                if match and CONTROL_NAME_RE.search(match.group(1).split(".")[-1].lower()):
                    kind = "control"
            depth += count_words(code, "begin") - count_words(code, "end")
            if count_words(code, "begin"):
                opened = True
            if (opened and depth <= 0) or (not opened and ";" in code):
                in_always = False
        elif in_assign or ASSIGN_RE.match(code):
            kind = "data"
            in_assign = ";" not in code
        if kind is None or ALWAYS_RE.search(code) or SKIP_RE.search(code) or LOOP_RE.match(code):
            continue
        options = faults(code, text)
        if options:
            found.append((number, text, kind, options))
    return found


def faults(code, text):
    """Every (operator, new line) for the code part of a line."""
    # Edit the full line where the code is its prefix, so a trailing comment stays
    base = text if text.startswith(code) else code
    # Right-hand side only, as a changed target is mostly a build error
    target = LHS_RE.match(code)
    first = target.end() if target else 0
    # Part-select bounds are left alone, as a changed width is mostly a build error
    ranges = [match.span() for match in re.finditer(r"\[[^\[\]]*:[^\[\]]*\]", code)]
    options = []
    for name, pattern, replacement in OPERATORS:
        for match in re.compile(pattern).finditer(code, first):
            if any(start <= match.start() < end for start, end in ranges):
                continue
            new = base[:match.start()] + match.expand(replacement) + base[match.end():]
            options.append((name, new))
    condition = re.search(r"\b(if)\s*\(", code)
    if condition:
        start = condition.end() - 1
        depth = 0
        for index in range(start, len(code)):
            depth += {"(": 1, ")": -1}.get(code[index], 0)
            if depth == 0:
                inner = base[start + 1:index]
                new = base[:start] + "(!(" + inner + "))" + base[index + 1:]
                options.append(("condition inverted", new))
                break
    return [(name, new.strip()) for name, new in options if new.strip() != base.strip()]


def random_source(seed, label):
    WORK.mkdir(parents=True, exist_ok=True)
    path = WORK / f"random-{hashlib.sha256((seed + label).encode()).hexdigest()[:16]}.bin"
    blocks = []
    for counter in range(1 << 15):
        blocks.append(hashlib.sha256(f"{seed}/{label}/{counter}".encode()).digest())
    path.write_bytes(b"".join(blocks))
    return path


def shuf(lines, count, source):
    if count <= 0 or not lines:
        return []
    if shutil.which("shuf") is None:
        fail("shuf not found")
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="".join(line + "\n" for line in lines),
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


def draw(args):
    rows = read_table() if TABLE.exists() else []
    taken = {(row["file"], row["old"]) for row in rows}
    pool = {"control": [], "data": []}
    details = {}
    for unit in args.units:
        files = sorted((ROOT / "rtl" / unit).glob("*.sv"))
        if not files:
            fail(f"unit {unit}: no rtl/{unit}/*.sv")
        for path in files:
            relative = str(path.relative_to(ROOT))
            for number, text, kind, options in candidates(path):
                if (relative, text.strip()) in taken:
                    continue
                key = f"{relative}:{number}"
                pool[kind].append(key)
                details[key] = (unit, relative, number, text.strip(), options)

    control_count = (args.count + 1) // 2
    chosen_control = shuf(pool["control"], control_count, random_source(args.seed, "control"))
    data_count = args.count - len(chosen_control)
    chosen_data = shuf(pool["data"], data_count, random_source(args.seed, "data"))
    if len(chosen_control) < control_count:
        print(f"mutants: only {len(chosen_control)} control lines available, "
              f"{control_count} wanted")
    if len(chosen_data) < data_count:
        print(f"mutants: only {len(chosen_data)} other lines available, {data_count} wanted")

    numbers = [int(row["id"][1:]) for row in rows if re.fullmatch(r"M\d+", row["id"])]
    next_id = max(numbers, default=0) + 1
    new_rows = []
    for key in chosen_control + chosen_data:
        unit, relative, number, old, options = details[key]
        digest = hashlib.sha256(f"{args.seed}/{relative}/{number}/{old}".encode()).hexdigest()
        names = sorted({name for name, _ in options}, key=[op[0] for op in OPERATORS + [
            ("condition inverted", "", "")]].index)
        name = names[int(digest[:16], 16) % len(names)]
        occurrences = [new for option, new in options if option == name]
        new = occurrences[int(digest[16:32], 16) % len(occurrences)]
        new_rows.append({
            "id": f"M{next_id:03d}",
            "unit": unit,
            "file": relative,
            "line": str(number),
            "old": old,
            "new": new,
            "test": "-",
            "waived": "",
        })
        kind = "control" if key in chosen_control else "data"
        print(f"M{next_id:03d} {relative}:{number} {kind}, {name}")
        next_id += 1
    append_rows(new_rows)
    print(f"mutants: {len(new_rows)} rows appended to {TABLE.relative_to(ROOT)}")
    return 0


# Run

def make_copy(destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    ignore = shutil.ignore_patterns("build", "obj_dir", "__pycache__")
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, destination / name, ignore=ignore)
        elif source.exists():
            shutil.copy2(source, destination / name)


def apply_mutant(copy, row):
    """Returns (status, note); status is None when the fault was applied."""
    path = copy / row["file"]
    if not path.exists():
        return "line gone", f"{row['file']} does not exist"
    lines = path.read_text().splitlines(keepends=True)
    wanted = int(row["line"])
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return "line gone", f"'{row['old']}' not in {row['file']}"
    number = min(matches, key=lambda candidate: abs(candidate - wanted))
    note = "" if number == wanted else f"found at line {number}"
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    ending = "\n" if text.endswith("\n") else ""
    lines[number - 1] = indent + row["new"] + ending
    path.write_text("".join(lines))
    return None, note


def run_step(command, cwd, log, timeout):
    """Returns 'ok', 'failed' or 'timeout'."""
    environment = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL"):
        environment.pop(name, None)
    with open(log, "a") as handle:
        handle.write(f"$ {' '.join(command)}\n")
        handle.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, env=environment,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout"
    return "ok" if code == 0 else "failed"


def compile_error(log):
    text = Path(log).read_text(errors="replace")
    return bool(re.search(r"%Error: Exiting due to|^\S+:\d+:\d+: error:|Cannot find file",
                          text, re.MULTILINE))


def run_test(copy, test, args, log):
    """Returns 'passed', 'failed', 'no-build', 'timeout' or 'no result'."""
    directory, name = test.split(":", 1)
    step = run_step(["make", "-C", directory, "build"], copy, log, args.timeout)
    if step != "ok":
        return "timeout" if step == "timeout" else "no-build"
    offset = Path(log).stat().st_size
    step = run_step(["make", "-C", directory, "test", f"TESTS={name}",
                     f"TIMEOUT={args.timeout + 60}"], copy, log, args.timeout)
    if step == "timeout":
        return "timeout"
    with open(log, errors="replace") as handle:
        handle.seek(offset)
        output = handle.read()
    totals = re.findall(r"^(\d+) passed, (\d+) failed$", output, re.MULTILINE)
    if not totals:
        return "no-build" if compile_error(log) else "no result"
    passed, failed = (int(value) for value in totals[-1])
    if failed > 0:
        return "failed"
    return "passed" if passed == 1 else "no result"


def run_baseline(test, args):
    name = re.sub(r"[^\w.-]", "_", test)
    copy = WORK / "base" / name
    make_copy(copy)
    log = copy / "mutant.log"
    return test, run_test(copy, test, args, log)


def run_mutant(row, args):
    copy = WORK / row["id"]
    start = time.monotonic()
    make_copy(copy)
    status, note = apply_mutant(copy, row)
    if status is None:
        outcome = run_test(copy, row["test"], args, copy / "mutant.log")
        status = {"failed": "killed", "passed": "survived"}.get(outcome, outcome)
    if status == "survived" and row["waived"]:
        status = "survived (waived)"
    return row, status, note, time.monotonic() - start


def run(args):
    rows = read_table()
    ci_units = read_ci_units() if CI_UNITS.exists() else None
    if args.ci:
        if ci_units is None:
            fail(f"{CI_UNITS.relative_to(ROOT)} is missing")
        units = ci_units
        if not units:
            print(f"mutants: no unit is listed in {CI_UNITS.relative_to(ROOT)}, no mutant was run")
            return 0
    else:
        units = args.unit or sorted({row["unit"] for row in rows})
    selected = [row for row in rows if row["unit"] in units]
    ci_set = set(ci_units or [])
    problems = []
    for unit in units:
        if not any(row["unit"] == unit for row in rows):
            message = f"unit {unit} has no mutants in {TABLE.name}"
            print(f"mutants: {message}")
            if unit in ci_set or args.unit:
                problems.append(message)
    if not selected:
        print("mutants: no rows selected")
        return 1 if problems else 0

    for row in selected:
        if row["test"] != "-" and not re.fullmatch(r"[\w./-]+:[\w.+-]+", row["test"]):
            fail(f"{row['id']}: test '{row['test']}' is not DIR:TEST")

    ready = [row for row in selected if row["test"] != "-"]
    results = []
    for row in selected:
        if row["test"] == "-":
            results.append((row, "no test yet", "", 0.0))

    # Each test must pass unchanged before its mutants mean anything
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        baselines = {}
        tests = sorted({row["test"] for row in ready})
        for test, outcome in pool.map(lambda test: run_baseline(test, args), tests):
            baselines[test] = outcome
            print(f"baseline {test}: {outcome}", flush=True)
        runnable = [row for row in ready if baselines[row["test"]] == "passed"]
        for row in ready:
            if baselines[row["test"]] != "passed":
                results.append((row, "baseline fails", baselines[row["test"]], 0.0))
        futures = [pool.submit(run_mutant, row, args) for row in runnable]
        for future in concurrent.futures.as_completed(futures):
            row, status, note, seconds = future.result()
            print(f"{row['id']}: {status} [{seconds:.0f} s]", flush=True)
            results.append((row, status, note, seconds))

    results.sort(key=lambda item: item[0]["id"])
    counts = {}
    for row, status, note, seconds in results:
        counts[status] = counts.get(status, 0) + 1
        where = f"{row['file']}:{row['line']}"
        extra = f" ({note})" if note else ""
        print(f"{row['id']} {row['unit']} {where} {row['test']}: {status}{extra}")
        if status in ("survived", "no-build", "timeout", "no result", "line gone",
                      "baseline fails"):
            problems.append(f"{row['id']} {status}")
        elif status == "no test yet" and row["unit"] in ci_set:
            problems.append(f"{row['id']} no test yet, unit {row['unit']} is in CI")

    order = ["killed", "survived", "survived (waived)", "no-build", "timeout", "no result",
             "line gone", "baseline fails", "no test yet"]
    print("mutants: " + ", ".join(f"{counts.get(name, 0)} {name}" for name in order))
    for problem in problems:
        print(f"mutants: FAIL {problem}")
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="append N drawn mutants of the units")
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("units", nargs="+")
    draw_parser.add_argument("--seed", default=DEFAULT_SEED)

    run_parser = commands.add_parser("run", help="run the mutants on copies")
    run_parser.add_argument("--unit", action="append")
    run_parser.add_argument("--ci", action="store_true",
                            help="only the units listed in dv/mutants_ci.txt")
    run_parser.add_argument("--jobs", type=int, default=1)
    run_parser.add_argument("--timeout", type=int, default=900,
                            help="wall-clock limit of each make step, in seconds")

    args = parser.parse_args()
    if args.command == "draw":
        if args.count < 1:
            fail("count must be at least 1")
        return draw(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())

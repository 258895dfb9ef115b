#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants.tsv and run them on copies.

The catching test of a row is written as DIR:TEST, a test named in DIR's
tests.txt. Each row also names its build. A reduced row runs on the NumElem=4
NumBeam=1 build, which a row may use only if its test passes unmutated at that
size and kills the mutant there (the builds command finds these rows), and a
full row runs on the full-size build. In the copy we run `make -C DIR build`,
where a failure means the mutant does not build, and then `make -C DIR test
TESTS=TEST`, whose PASS or FAIL line for the test decides. The testbench's own
cycle limit is the watchdog, and its wall-clock limit is raised above ours so
that a hang ends as a timeout, which is no kill.
"""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shlex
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
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "waived", "build"]
BUILDS = ("reduced", "full")
HEADER = (
    "# Deliberate test bugs. Each row is a one-line RTL fault that "
    "scripts/mutants.py applies to a copy of the repository under "
    "build/mutants/<id>, never to the design itself.\n"
    "# The test column is DIR:TEST for a test in DIR/tests.txt, or - while no "
    "test is named.\n"
    "# The waived column is empty, 'waived: reason', or 'equivalent: "
    "formal/FILE' for a mutant proved equivalent by that proof in make formal.\n"
    "# The build column is reduced (NumElem=4 NumBeam=1) where the test passes "
    "unmutated on the reduced build and the mutant is killed there, as found by "
    "scripts/mutants.py builds, and full otherwise.\n"
    + "\t".join(COLUMNS)
    + "\n"
)
MAX_WAIVED = 2
DEFAULT_SEED = "narmada-dbf mutants"
DEFAULT_REDUCED = "NumElem=4 NumBeam=1"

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

def parse_row(text, number):
    fields = text.split("\t")
    # Rows written before the build column have 7 or 8 fields
    while len(fields) < len(COLUMNS) and len(fields) >= 7:
        fields.append("")
    if len(fields) != len(COLUMNS):
        fail(f"{TABLE.name}:{number}: expected {len(COLUMNS)} columns, found {len(fields)}")
    row = dict(zip(COLUMNS, fields))
    if not row["line"].isdigit():
        fail(f"{TABLE.name}:{number}: line column is not a number")
    if row["waived"] and not re.match(r"(waived|equivalent): \S", row["waived"]):
        fail(f"{TABLE.name}:{number}: waived column must be empty, 'waived: reason' "
             "or 'equivalent: formal/FILE'")
    if row["build"] not in BUILDS + ("-", ""):
        fail(f"{TABLE.name}:{number}: build column must be reduced, full or -")
    return row


def read_table():
    if not TABLE.exists():
        fail(f"{TABLE.relative_to(ROOT)} is missing")
    rows = []
    for number, text in enumerate(TABLE.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#") or text.startswith("id\t"):
            continue
        rows.append(parse_row(text, number))
    ids = [row["id"] for row in rows]
    if len(ids) != len(set(ids)):
        fail(f"{TABLE.name}: duplicate ids")
    waived = [row["id"] for row in rows if row["waived"].startswith("waived:")]
    if len(waived) > MAX_WAIVED:
        fail(f"{TABLE.name}: {len(waived)} waived rows ({', '.join(waived)}), at most {MAX_WAIVED}")
    return rows


def format_row(row):
    for column in COLUMNS:
        if "\t" in row[column] or "\n" in row[column]:
            fail(f"{row['id']}: tab or newline in column {column}")
    return "\t".join(row[column] for column in COLUMNS)


def append_rows(rows):
    new_table = not TABLE.exists()
    with TABLE.open("a") as handle:
        if new_table:
            handle.write(HEADER)
        for row in rows:
            handle.write(format_row(row) + "\n")


def rewrite_rows(changes):
    """Rewrite the rows whose ids are in changes, leaving every other line alone."""
    lines = TABLE.read_text().splitlines(keepends=True)
    for index, text in enumerate(lines):
        if not text.strip() or text.startswith("#") or text.startswith("id\t"):
            continue
        row = parse_row(text.rstrip("\n"), index + 1)
        if row["id"] in changes:
            row.update(changes[row["id"]])
            lines[index] = format_row(row) + "\n"
    TABLE.write_text("".join(lines))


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
            "build": "-",
        })
        kind = "control" if key in chosen_control else "data"
        print(f"M{next_id:03d} {relative}:{number} {kind}, {name}")
        next_id += 1
    append_rows(new_rows)
    print(f"mutants: {len(new_rows)} rows appended to {TABLE.relative_to(ROOT)}")
    return 0


# Run

# Sources taken from the repository rather than the copy, by make variable.
# Verilator writes their absolute paths into the generated C++, so keeping
# one path lets ccache reuse those objects in every copy.
SHARED_SOURCES = {"dv/tb": {"TB_DIR": "dv/tb", "MODEL_DIR": "dv/model"}}

FAILING = ("survived", "build error", "timeout", "line not found", "baseline fails",
           "no result", "no such test", "proof missing")


def takes_params(directory):
    makefile = ROOT / directory / "Makefile"
    return makefile.exists() and re.search(r"^PARAMS\s*\?=", makefile.read_text(), re.MULTILINE)


def listed_tests(directory):
    path = ROOT / directory / "tests.txt"
    if not path.exists():
        return set()
    names = set()
    for text in path.read_text().splitlines():
        fields = text.split("#", 1)[0].split()
        if fields:
            names.add(fields[0])
    return names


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


def locate(row, root):
    """Returns (line number or None, note)."""
    path = root / row["file"]
    if not path.exists():
        return None, f"{row['file']} does not exist"
    lines = path.read_text().splitlines()
    wanted = int(row["line"])
    if 1 <= wanted <= len(lines) and lines[wanted - 1].strip() == row["old"]:
        return wanted, ""
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    if len(matches) == 1:
        return matches[0], f"moved from line {wanted} to {matches[0]}"
    if matches:
        return None, f"not at line {wanted}, {len(matches)} matches elsewhere"
    return None, f"not at line {wanted} nor elsewhere in {row['file']}"


def apply_mutant(copy, row):
    """Returns (applied, note)."""
    number, note = locate(row, copy)
    if number is None:
        return False, note
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    ending = "\n" if text.endswith("\n") else ""
    lines[number - 1] = indent + row["new"] + ending
    path.write_text("".join(lines))
    return True, note


def run_step(command, cwd, log, timeout):
    """Returns 'ok', 'failed' or 'timeout'."""
    environment = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL"):
        environment.pop(name, None)
    with open(log, "a") as handle:
        handle.write(f"$ {shlex.join(command)}\n")
        handle.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, env=environment,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            handle.write(f"mutants: stopped after {timeout} s\n")
            return "timeout"
    return "ok" if code == 0 else "failed"


def make_variables(directory, build, jobs, args):
    variables = [f"JOBS={jobs}", f"TIMEOUT={args.timeout + 60}"]
    # A mutant's test runs for seconds, so its C++ is compiled without optimization,
    # which takes under half the compile time of Verilator's -Os. The variable
    # reaches the make that Verilator starts through MAKEFLAGS.
    variables.append("OPT_FAST=-O0")
    # Coverage counters only slow a mutant's build and run down
    variables.append("COVERAGE=")
    if takes_params(directory):
        # One object per generated file, so a mutant recompiles only what it changed
        params = ["--output-groups", "0"]
        if build == "reduced":
            params = ["-G" + value for value in args.reduced.split()] + params
        variables.append("PARAMS=" + " ".join(params))
    elif build == "reduced":
        fail(f"{directory}/Makefile takes no PARAMS, so it has no reduced build")
    for name, path in SHARED_SOURCES.get(directory, {}).items():
        variables.append(f"{name}={ROOT / path}")
    return variables


def build_and_test(copy, directory, build, tests, jobs, args, build_timeout):
    """Returns {test: outcome} with 'passed', 'failed', 'build error', 'timeout'
    or 'no result', and the log."""
    log = copy / "mutant.log"
    variables = make_variables(directory, build, jobs, args)
    step = run_step(["make", "-C", directory, "build"] + variables, copy, log, build_timeout)
    if step != "ok":
        outcome = "timeout" if step == "timeout" else "build error"
        return {test: outcome for test in tests}, log
    offset = log.stat().st_size
    step = run_step(["make", "-C", directory, "test", "TESTS=" + " ".join(tests)] + variables,
                    copy, log, build_timeout if len(tests) > 1 else args.timeout)
    if step == "timeout":
        return {test: "timeout" for test in tests}, log
    with open(log, errors="replace") as handle:
        handle.seek(offset)
        output = handle.read()
    closed = re.search(r"^\d+ passed, \d+ failed$", output, re.MULTILINE)
    outcomes = {}
    for test in tests:
        if not closed:
            outcomes[test] = "no result"
        elif re.search(rf"^PASS {re.escape(test)}$", output, re.MULTILINE):
            outcomes[test] = "passed"
        elif re.search(rf"^FAIL {re.escape(test)}\b", output, re.MULTILINE):
            outcomes[test] = "failed"
        else:
            outcomes[test] = "no result"
    return outcomes, log


def clean(copy, args):
    if not args.keep:
        shutil.rmtree(copy / "build", ignore_errors=True)


def run_baseline(group, tests, jobs, args):
    directory, build = group
    copy = WORK / "base" / f"{directory.replace('/', '_')}-{build}"
    make_copy(copy)
    outcomes, _ = build_and_test(copy, directory, build, tests, jobs, args, args.build_timeout)
    return outcomes


def run_mutant(row, build, args):
    copy = WORK / row["id"]
    start = time.monotonic()
    make_copy(copy)
    applied, note = apply_mutant(copy, row)
    if not applied:
        return "line not found", note, time.monotonic() - start
    directory, name = row["test"].split(":", 1)
    # Two compile jobs, for the mutants whose change reaches the model's header and so
    # recompiles most files
    jobs = min(2, args.jobs)
    outcomes, _ = build_and_test(copy, directory, build, [name], jobs, args, args.timeout)
    clean(copy, args)
    status = {"failed": "killed", "passed": "survived"}[outcomes[name]] \
        if outcomes[name] in ("failed", "passed") else outcomes[name]
    if status == "survived" and row["waived"].startswith("waived:"):
        status = "survived, waived"
    return status, note, time.monotonic() - start


def use_ccache():
    if os.environ.get("OBJCACHE"):
        return
    if shutil.which("ccache"):
        os.environ["OBJCACHE"] = "ccache"
    else:
        print("mutants: ccache not found, so every mutant compiles its testbench in full")


def check_tests(rows):
    for row in rows:
        if row["test"] != "-" and not re.fullmatch(r"[\w./-]+:[\w.+-]+", row["test"]):
            fail(f"{row['id']}: test '{row['test']}' is not DIR:TEST")


def run(args):
    rows = read_table()
    check_tests(rows)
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
    if args.id:
        selected = [row for row in selected if row["id"] in args.id]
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
    use_ccache()

    # Rows that need no simulation
    results = {}
    groups = {}
    for row in selected:
        number, note = locate(row, ROOT)
        build = row["build"] if row["build"] in BUILDS else "full"
        row["run_build"] = build if row["test"] != "-" else "-"
        if number is None:
            results[row["id"]] = ("line not found", note, 0.0)
        elif row["test"] == "-":
            results[row["id"]] = ("no test yet", note, 0.0)
        elif row["waived"].startswith("equivalent:"):
            proof = row["waived"].split(":", 1)[1].strip()
            if proof.startswith("formal/") and (ROOT / proof).is_file():
                results[row["id"]] = ("proved equivalent", proof, 0.0)
            else:
                results[row["id"]] = ("proof missing", f"{proof} not found under formal/", 0.0)
        elif row["test"].split(":", 1)[1] not in listed_tests(row["test"].split(":", 1)[0]):
            results[row["id"]] = ("no such test", f"not in {row['test'].split(':')[0]}/tests.txt",
                                  0.0)
        else:
            if row["build"] not in BUILDS:
                note = "no build chosen, run at full size"
            row["run_note"] = note
            groups.setdefault((row["test"].split(":", 1)[0], build), []).append(row)

    # Each test must pass unchanged on its build before its mutants mean anything
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        pending = {}
        for group, members in groups.items():
            tests = sorted({row["test"].split(":", 1)[1] for row in members})
            # Every unmutated build may use all jobs, as the cold full-size one is the long pole
            pending[pool.submit(run_baseline, group, tests, args.jobs, args)] = group
        while pending:
            done, _ = concurrent.futures.wait(pending,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                item = pending.pop(future)
                if isinstance(item, tuple):
                    directory, build = item
                    outcomes = future.result()
                    for test, outcome in sorted(outcomes.items()):
                        print(f"baseline {directory}:{test} ({build}): {outcome}", flush=True)
                    for row in groups[item]:
                        outcome = outcomes[row["test"].split(":", 1)[1]]
                        if outcome == "passed":
                            pending[pool.submit(run_mutant, row, build, args)] = row
                        else:
                            results[row["id"]] = ("baseline fails", f"test {outcome} unmutated",
                                                  0.0)
                else:
                    status, note, seconds = future.result()
                    note = ", ".join(dict.fromkeys(text for text in (item["run_note"], note) if text))
                    results[item["id"]] = (status, note, seconds)
                    print(f"{item['id']}: {status} [{seconds:.0f} s]", flush=True)

    # Table and score
    print()
    widths = [5, 12, 28, 8, 18, 6]
    heading = ["id", "unit", "test", "build", "result", "time"]
    print("  ".join(text.ljust(width) for text, width in zip(heading, widths)) + "  note")
    counts = {}
    for row in selected:
        status, note, seconds = results[row["id"]]
        counts[status] = counts.get(status, 0) + 1
        cells = [row["id"], row["unit"], row["test"], row["run_build"], status,
                 f"{seconds:.0f} s" if seconds else "-"]
        print("  ".join(text.ljust(width) for text, width in zip(cells, widths)) + "  " + note)
        if status in FAILING:
            problems.append(f"{row['id']} {status}" + (f" ({note})" if note else ""))
        elif status == "no test yet" and row["unit"] in ci_set:
            problems.append(f"{row['id']} no test yet, unit {row['unit']} is in CI")
    print()
    print(f"mutants: {len(selected)} rows in {time.monotonic() - start:.0f} s, "
          + ", ".join(f"{counts[name]} {name}" for name in sorted(counts)))
    print(f"mutants: score {counts.get('killed', 0)} killed, "
          f"{counts.get('proved equivalent', 0)} proved equivalent, "
          f"{counts.get('survived, waived', 0)} waived, of {len(selected)}")
    for problem in problems:
        print(f"mutants: FAIL {problem}")
    return 1 if problems else 0


def choose_builds(args):
    """Marks a row reduced where its test passes unmutated on the reduced build
    and the mutant is killed there, and full otherwise."""
    rows = read_table()
    check_tests(rows)
    use_ccache()
    by_directory = {}
    for row in rows:
        if row["test"] != "-":
            directory, name = row["test"].split(":", 1)
            if takes_params(directory):
                by_directory.setdefault(directory, set()).add(name)
    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_baseline, (directory, "reduced"), sorted(names), args.jobs,
                               args): directory
                   for directory, names in by_directory.items()}
        for future in concurrent.futures.as_completed(futures):
            directory = futures[future]
            for name, outcome in sorted(future.result().items()):
                outcomes[f"{directory}:{name}"] = outcome
                print(f"{directory}:{name} unmutated on the reduced build: {outcome}", flush=True)

        # The reduced build exercises less, so a row is kept there only if it is killed there
        candidates = [row for row in rows if outcomes.get(row["test"]) == "passed"]
        futures = {pool.submit(run_mutant, row, "reduced", args): row for row in candidates}
        killed = set()
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            status, note, seconds = future.result()
            print(f"{row['id']} on the reduced build: {status} [{seconds:.0f} s]", flush=True)
            if status == "killed":
                killed.add(row["id"])

    changes = {}
    for row in rows:
        if row["test"] == "-":
            build = "-"
        else:
            build = "reduced" if row["id"] in killed else "full"
        if build != row["build"]:
            changes[row["id"]] = {"build": build}
            print(f"{row['id']} {row['test']}: {row['build'] or 'none'} to {build}")
    rewrite_rows(changes)
    print(f"mutants: {len(changes)} build entries changed in {TABLE.relative_to(ROOT)}")
    return 0


def relocate(args):
    """Moves the line column of rows whose text is found once elsewhere in its file."""
    rows = read_table()
    changes = {}
    missing = 0
    for row in rows:
        number, note = locate(row, ROOT)
        if number is None:
            missing += 1
            print(f"{row['id']}: line not found, {note}")
        elif note:
            changes[row["id"]] = {"line": str(number)}
            print(f"{row['id']}: {note}")
    rewrite_rows(changes)
    print(f"mutants: {len(changes)} rows relocated, {missing} not found")
    return 1 if missing else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="append N drawn mutants of the units")
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("units", nargs="+")
    draw_parser.add_argument("--seed", default=DEFAULT_SEED)

    run_parser = commands.add_parser("run", help="run the mutants on copies")
    run_parser.add_argument("--unit", action="append")
    run_parser.add_argument("--id", action="append", help="only these rows, for example M003")
    run_parser.add_argument("--ci", action="store_true",
                            help="only the units listed in dv/mutants_ci.txt")
    builds_parser = commands.add_parser(
        "builds", help="set each row's build from its test on the unmutated reduced build")
    for sub in (run_parser, builds_parser):
        sub.add_argument("--jobs", type=int, default=1)
        sub.add_argument("--timeout", type=int, default=900,
                         help="wall-clock limit of a mutant's build and of its test, in seconds")
        sub.add_argument("--build-timeout", type=int, default=3600,
                         help="wall-clock limit of each unmutated build and its tests, in seconds")
        sub.add_argument("--reduced", default=DEFAULT_REDUCED,
                         help="parameters of the reduced build, as NAME=VALUE words")
        sub.add_argument("--keep", action="store_true", help="keep each copy's build directory")

    commands.add_parser("relocate", help="update the line column of rows whose text moved")

    args = parser.parse_args()
    if args.command == "draw":
        if args.count < 1:
            fail("count must be at least 1")
        return draw(args)
    if args.command == "builds":
        return choose_builds(args)
    if args.command == "relocate":
        return relocate(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Draws one-line RTL mutants into dv/mutants.tsv and runs them on copies of the repository."""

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
HEADER = (
    "# Deliberate test bugs. Each row is a one-line RTL fault that scripts/mutants.py applies "
    "to a copy of the repository under build/mutants/<id>, never to the design itself.\n"
    "# The test column is DIR:TEST for a test in DIR/tests.txt, or - while no test is named.\n"
    "# The waived column is empty, 'waived: reason', or 'equivalent: formal/FILE' for a mutant "
    "proved equivalent by that proof in make formal.\n"
    "# The build column is reduced (NumElem=4 NumBeam=1) where the test passes unmutated on the "
    "reduced build and the mutant is killed there, as found by scripts/mutants.py builds, and "
    "full otherwise.\n"
    + "\t".join(COLUMNS) + "\n"
)
MAX_WAIVED = 2
BUILD_TIMEOUT = 3600

# Outcomes that pass the check
GOOD = ("killed", "survived, waived", "proved equivalent")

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
    ("condition inverted", None, None),
]
OPERATOR_NAMES = [name for name, _, _ in OPERATORS]

CONDITION_RE = re.compile(r"\b(if|case[zx]?)\s*\(")
ALWAYS_RE = re.compile(r"\balways(_ff|_comb|_latch)?\b")
ASSIGN_RE = re.compile(r"^\s*assign\b")
SKIP_RE = re.compile(
    r"\b(assert|assume|cover|property|\$error|\$fatal|\$display|\$info|\$warning)\b")
LHS_RE = re.compile(
    r"^\s*(?:assign\s+)?(?:end\s+else\s+)?([A-Za-z_][\w.]*)(?:\[[^\]]*\])*\s*(<=|=)(?!=)")
LOOP_RE = re.compile(r"^\s*for\s*\(")
CONTROL_NAME_RE = re.compile(
    r"state|valid|vld|enable|(^|_)en(_|$)|count|cnt|fsm|busy|pending|ready|rdy|ptr|level|"
    r"full|empty|armed|phase|(^|_)req(_|$)|(^|_)ack(_|$)|done|start|active|run|freeze|sticky"
)

# Testbench sources taken from the repository rather than the copy. Verilator writes
# their absolute paths into the generated C++, so one path lets ccache reuse those
# objects in every copy.
SHARED_SOURCES = {"dv/tb": {"TB_DIR": "dv/tb", "MODEL_DIR": "dv/model"}}


def fail(message):
    print(f"mutants: {message}", file=sys.stderr)
    sys.exit(2)


# Table

def is_row(text):
    return text.strip() and not text.startswith("#") and not text.startswith("id\t")


def parse_row(text, number):
    fields = text.split("\t")
    if len(fields) != len(COLUMNS):
        fail(f"{TABLE.name}:{number}: expected {len(COLUMNS)} columns, found {len(fields)}")
    row = dict(zip(COLUMNS, fields))
    if not row["line"].isdigit():
        fail(f"{TABLE.name}:{number}: line column is not a number")
    if row["test"] != "-" and not re.fullmatch(r"[\w./-]+:[\w.+-]+", row["test"]):
        fail(f"{TABLE.name}:{number}: test column is not DIR:TEST or -")
    if row["waived"] and not re.match(r"(waived|equivalent): \S", row["waived"]):
        fail(f"{TABLE.name}:{number}: waived column must be empty, 'waived: reason' "
             "or 'equivalent: formal/FILE'")
    if row["build"] not in ("reduced", "full", "-"):
        fail(f"{TABLE.name}:{number}: build column must be reduced, full or -")
    return row


def read_table():
    if not TABLE.exists():
        fail(f"{TABLE.relative_to(ROOT)} is missing")
    rows = [parse_row(text, number)
            for number, text in enumerate(TABLE.read_text().splitlines(), 1) if is_row(text)]
    if len({row["id"] for row in rows}) != len(rows):
        fail(f"{TABLE.name}: duplicate ids")
    waived = [row["id"] for row in rows if row["waived"].startswith("waived:")]
    if len(waived) > MAX_WAIVED:
        fail(f"{TABLE.name}: {len(waived)} waived rows ({', '.join(waived)}), "
             f"at most {MAX_WAIVED}")
    return rows


def format_row(row):
    if any("\t" in row[column] or "\n" in row[column] for column in COLUMNS):
        fail(f"{row['id']}: tab or newline in a column")
    return "\t".join(row[column] for column in COLUMNS) + "\n"


def rewrite_rows(changes):
    """Rewrites the rows whose ids are in changes and leaves every other line alone."""
    lines = TABLE.read_text().splitlines(keepends=True)
    for index, text in enumerate(lines):
        if is_row(text):
            row = parse_row(text.rstrip("\n"), index + 1)
            if row["id"] in changes:
                lines[index] = format_row({**row, **changes[row["id"]]})
    TABLE.write_text("".join(lines))


def read_ci_units():
    if not CI_UNITS.exists():
        fail(f"{CI_UNITS.relative_to(ROOT)} is missing")
    lines = (text.split("#", 1)[0].strip() for text in CI_UNITS.read_text().splitlines())
    return [text for text in lines if text]


# Draw

def code_lines(path):
    """Yields (number, text, code) with comments removed from code."""
    # Each comment gives way to the line breaks it spans, so code keeps its line numbers
    source = path.read_text()
    code = re.sub(r"//[^\n]*|/\*.*?\*/", lambda match: "\n" * match.group().count("\n"),
                  source, flags=re.DOTALL)
    yield from zip(range(1, source.count("\n") + 2), source.splitlines(), code.splitlines())


def count_words(code, word):
    return len(re.findall(rf"\b{word}\b", code))


def candidates(path):
    """Lines inside always blocks and assign statements, with their kind and faults."""
    found = []
    in_always = opened = in_assign = False
    depth = 0
    for number, text, code in code_lines(path):
        if not code.strip():
            continue
        kind = None
        if not in_always and ALWAYS_RE.search(code):
            in_always = True
            opened = False
            depth = 0
        if in_always:
            target = LHS_RE.match(code)
            control = CONDITION_RE.search(code) or (
                target and CONTROL_NAME_RE.search(target.group(1).split(".")[-1].lower()))
            kind = "control" if control else "data"
            depth += count_words(code, "begin") - count_words(code, "end")
            opened = opened or count_words(code, "begin") > 0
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

    # Right-hand side only and no part-select bounds, as both mostly give build errors
    target = LHS_RE.match(code)
    first = target.end() if target else 0
    ranges = [match.span() for match in re.finditer(r"\[[^\[\]]*:[^\[\]]*\]", code)]

    options = []
    for name, pattern, replacement in OPERATORS[:-1]:
        for match in re.compile(pattern).finditer(code, first):
            start, end = match.span()
            if not any(low <= start < high for low, high in ranges):
                options.append((name, base[:start] + match.expand(replacement) + base[end:]))

    condition = re.search(r"\bif\s*\(", code)
    if condition:
        start = condition.end() - 1
        depth = 0
        for index in range(start, len(code)):
            depth += {"(": 1, ")": -1}.get(code[index], 0)
            if depth == 0:
                inverted = "(!(" + base[start + 1:index] + "))"
                options.append(("condition inverted", base[:start] + inverted + base[index + 1:]))
                break
    return [(name, new.strip()) for name, new in options if new.strip() != base.strip()]


def shuf(lines, count, seed, label):
    """Draws count lines with shuf, from a random source made from the seed."""
    if count <= 0 or not lines:
        return []
    if shutil.which("shuf") is None:
        fail("shuf not found")
    WORK.mkdir(parents=True, exist_ok=True)
    source = WORK / f"random-{hashlib.sha256((seed + label).encode()).hexdigest()[:16]}.bin"
    source.write_bytes(b"".join(hashlib.sha256(f"{seed}/{label}/{counter}".encode()).digest()
                                for counter in range(1 << 15)))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="".join(line + "\n" for line in lines),
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def draw(args):
    new_table = not TABLE.exists()
    rows = [] if new_table else read_table()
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
                if (relative, text.strip()) not in taken:
                    key = f"{relative}:{number}"
                    pool[kind].append(key)
                    details[key] = (unit, relative, number, text.strip(), options)

    # Half the rows on control lines
    wanted = {"control": (args.count + 1) // 2}
    chosen = {"control": shuf(pool["control"], wanted["control"], args.seed, "control")}
    wanted["data"] = args.count - len(chosen["control"])
    chosen["data"] = shuf(pool["data"], wanted["data"], args.seed, "data")
    for kind in chosen:
        if len(chosen[kind]) < wanted[kind]:
            print(f"mutants: only {len(chosen[kind])} {kind} lines available, "
                  f"{wanted[kind]} wanted")

    numbers = [int(row["id"][1:]) for row in rows if re.fullmatch(r"M\d+", row["id"])]
    next_id = max(numbers, default=0) + 1
    with TABLE.open("a") as handle:
        if new_table:
            handle.write(HEADER)
        for kind in ("control", "data"):
            for key in chosen[kind]:
                unit, relative, number, old, options = details[key]

                # One operator, then one of its places on the line, both from the seed
                digest = hashlib.sha256(
                    f"{args.seed}/{relative}/{number}/{old}".encode()).hexdigest()
                names = sorted({name for name, _ in options}, key=OPERATOR_NAMES.index)
                name = names[int(digest[:16], 16) % len(names)]
                places = [new for option, new in options if option == name]
                new = places[int(digest[16:32], 16) % len(places)]

                row = {"id": f"M{next_id:03d}", "unit": unit, "file": relative,
                       "line": str(number), "old": old, "new": new, "test": "-", "waived": "",
                       "build": "-"}
                handle.write(format_row(row))
                print(f"{row['id']} {relative}:{number} {kind}, {name}")
                next_id += 1
    print(f"mutants: {next_id - 1 - max(numbers, default=0)} rows appended to "
          f"{TABLE.relative_to(ROOT)}")
    return 0


# Copies

def locate(row, root):
    """Returns (line number or None, note)."""
    path = root / row["file"]
    if not path.exists():
        return None, f"{row['file']} does not exist"
    lines = [text.strip() for text in path.read_text().splitlines()]
    wanted = int(row["line"])
    if 1 <= wanted <= len(lines) and lines[wanted - 1] == row["old"]:
        return wanted, ""
    matches = [index + 1 for index, text in enumerate(lines) if text == row["old"]]
    if len(matches) == 1:
        return matches[0], f"moved from line {wanted} to {matches[0]}"
    return None, f"not at line {wanted}, {len(matches)} matches elsewhere in {row['file']}"


def make_copy(destination):
    shutil.rmtree(destination, ignore_errors=True)
    destination.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, destination / name,
                            ignore=shutil.ignore_patterns("build", "obj_dir", "__pycache__"))
        else:
            shutil.copy2(source, destination / name)


def apply_mutant(copy, row):
    number, note = locate(row, copy)
    if number is not None:
        path = copy / row["file"]
        lines = path.read_text().splitlines(keepends=True)
        text = lines[number - 1]
        indent = text[:len(text) - len(text.lstrip())]
        lines[number - 1] = indent + row["new"] + ("\n" if text.endswith("\n") else "")
        path.write_text("".join(lines))
    return number is not None, note


# Builds and tests

def takes_params(directory):
    makefile = ROOT / directory / "Makefile"
    return makefile.exists() and re.search(r"^PARAMS\s*\?=", makefile.read_text(), re.MULTILINE)


def listed_tests(directory):
    path = ROOT / directory / "tests.txt"
    if not path.exists():
        return set()
    lines = (text.split("#", 1)[0].split() for text in path.read_text().splitlines())
    return {fields[0] for fields in lines if fields}


def run_step(command, cwd, log, timeout):
    """Returns 'ok', 'failed' or 'timeout'."""
    # The make of make mutants-ci must not hand its job server to the copies
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    with open(log, "a") as handle:
        handle.write(f"$ {shlex.join(command)}\n")
        handle.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, env=environment,
                                   start_new_session=True)
        try:
            return "ok" if process.wait(timeout=timeout) == 0 else "failed"
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            handle.write(f"mutants: stopped after {timeout} s\n")
            return "timeout"


def make_variables(directory, build, jobs, args):
    # The testbench's own wall-clock limit sits above ours, so a hang ends here as a
    # time-out and never as a FAIL line. A mutant's test runs for seconds, so its C++
    # is compiled without optimization and without coverage counters.
    variables = [f"JOBS={jobs}", f"TIMEOUT={args.timeout + 60}", "OPT_FAST=-O0", "COVERAGE="]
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


def build_and_test(copy, directory, build, tests, jobs, args, timeout):
    """Returns {test: 'passed', 'failed', 'build error', 'timeout' or 'no result'}."""
    log = copy / "mutant.log"
    variables = make_variables(directory, build, jobs, args)
    step = run_step(["make", "-C", directory, "build"] + variables, copy, log, timeout)
    if step != "ok":
        return {test: "timeout" if step == "timeout" else "build error" for test in tests}
    offset = log.stat().st_size
    step = run_step(["make", "-C", directory, "test", "TESTS=" + " ".join(tests)] + variables,
                    copy, log, timeout)
    if step == "timeout":
        return {test: "timeout" for test in tests}
    with open(log, errors="replace") as handle:
        handle.seek(offset)
        output = handle.read()

    # Only a test run that got to its closing count has a result
    outcomes = {}
    closed = re.search(r"^\d+ passed, \d+ failed$", output, re.MULTILINE)
    for test in tests:
        if closed and re.search(rf"^FAIL {re.escape(test)}\b", output, re.MULTILINE):
            outcomes[test] = "failed"
        elif closed and re.search(rf"^PASS {re.escape(test)}$", output, re.MULTILINE):
            outcomes[test] = "passed"
        else:
            outcomes[test] = "no result"
    return outcomes


def run_baseline(directory, build, tests, args):
    copy = WORK / "base" / f"{directory.replace('/', '_')}-{build}"
    make_copy(copy)
    return build_and_test(copy, directory, build, tests, args.jobs, args, BUILD_TIMEOUT)


def run_mutant(row, build, args):
    """Returns (status, note, seconds)."""
    start = time.monotonic()
    copy = WORK / row["id"]
    make_copy(copy)
    applied, note = apply_mutant(copy, row)
    if not applied:
        return "line not found", note, time.monotonic() - start

    # At most two compile jobs, for the mutants that reach the model's header and so
    # recompile most files
    directory, test = row["test"].split(":", 1)
    outcome = build_and_test(copy, directory, build, [test], min(2, args.jobs), args,
                             args.timeout)[test]
    shutil.rmtree(copy / "build", ignore_errors=True)
    status = {"failed": "killed", "passed": "survived"}.get(outcome, outcome)
    if status == "survived" and row["waived"].startswith("waived:"):
        status = "survived, waived"
    return status, note, time.monotonic() - start


def use_ccache():
    if not os.environ.get("OBJCACHE"):
        if shutil.which("ccache"):
            os.environ["OBJCACHE"] = "ccache"
        else:
            print("mutants: ccache not found, so every mutant compiles its testbench in full")


def run_rows(groups, args, report):
    """Runs each group's baseline, then the mutants of the tests that passed it.
    groups maps (directory, build) to rows, and report(row, status, note, seconds)
    takes each result."""
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        # Every baseline may use all jobs, as the cold full-size build is the long pole
        pending = {}
        for (directory, build), members in groups.items():
            tests = sorted({row["test"].split(":", 1)[1] for row in members})
            future = pool.submit(run_baseline, directory, build, tests, args)
            pending[future] = (directory, build)
        while pending:
            done, _ = concurrent.futures.wait(pending,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                item = pending.pop(future)
                if isinstance(item, dict):
                    report(item, *future.result())
                    continue
                directory, build = item
                outcomes = future.result()
                for test, outcome in sorted(outcomes.items()):
                    print(f"baseline {directory}:{test} ({build}): {outcome}", flush=True)
                for row in groups[item]:
                    outcome = outcomes[row["test"].split(":", 1)[1]]
                    if outcome == "passed":
                        pending[pool.submit(run_mutant, row, build, args)] = row
                    else:
                        report(row, "baseline fails", f"test {outcome} unmutated", 0.0)


def run(args):
    rows = read_table()
    ci_units = read_ci_units()
    units = ci_units if args.ci else sorted({row["unit"] for row in rows})
    selected = [row for row in rows
                if row["unit"] in units and (not args.id or row["id"] in args.id)]
    problems = [f"unit {unit} has no rows in {TABLE.name}"
                for unit in units if not any(row["unit"] == unit for row in rows)]
    if not selected:
        fail("no rows selected")
    use_ccache()

    # Rows that need no simulation
    results = {}
    groups = {}
    for row in selected:
        number, note = locate(row, ROOT)
        row["run_build"] = "-" if row["test"] == "-" else (
            "reduced" if row["build"] == "reduced" else "full")
        if number is None:
            results[row["id"]] = ("line not found", note, 0.0)
            continue
        if row["test"] == "-":
            results[row["id"]] = ("no test yet", note, 0.0)
            continue
        directory, test = row["test"].split(":", 1)
        if row["waived"].startswith("equivalent:"):
            proof = row["waived"].split(":", 1)[1].strip()
            if proof.startswith("formal/") and (ROOT / proof).is_file():
                results[row["id"]] = ("proved equivalent", proof, 0.0)
            else:
                results[row["id"]] = ("proof missing", f"{proof} not found under formal/", 0.0)
        elif test not in listed_tests(directory):
            results[row["id"]] = ("no such test", f"not in {directory}/tests.txt", 0.0)
        else:
            if row["build"] == "-":
                note = ", ".join(text for text in (note, "no build chosen, run at full size")
                                 if text)
            row["note"] = note
            groups.setdefault((directory, row["run_build"]), []).append(row)

    def report(row, status, note, seconds):
        note = ", ".join(dict.fromkeys(text for text in (row["note"], note) if text))
        results[row["id"]] = (status, note, seconds)
        print(f"{row['id']}: {status} [{seconds:.0f} s]", flush=True)

    start = time.monotonic()
    run_rows(groups, args, report)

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

        # A row without a test only fails the check in a unit listed for CI
        if status == "no test yet":
            if row["unit"] in ci_units:
                problems.append(f"{row['id']} no test yet, unit {row['unit']} is in CI")
        elif status not in GOOD:
            problems.append(f"{row['id']} {status}" + (f" ({note})" if note else ""))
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
    """Marks a row reduced where its test passes unmutated on the reduced build and
    the mutant is killed there, and full otherwise."""
    rows = read_table()
    use_ccache()
    groups = {}
    for row in rows:
        if row["test"] != "-" and takes_params(row["test"].split(":", 1)[0]):
            row["note"] = ""
            groups.setdefault((row["test"].split(":", 1)[0], "reduced"), []).append(row)

    # The reduced build exercises less, so a row stays there only if it is killed there
    killed = set()

    def report(row, status, note, seconds):
        print(f"{row['id']} on the reduced build: {status} [{seconds:.0f} s]", flush=True)
        if status == "killed":
            killed.add(row["id"])

    run_rows(groups, args, report)
    changes = {}
    for row in rows:
        build = "-" if row["test"] == "-" else "reduced" if row["id"] in killed else "full"
        if build != row["build"]:
            changes[row["id"]] = {"build": build}
            print(f"{row['id']} {row['test']}: {row['build']} to {build}")
    rewrite_rows(changes)
    print(f"mutants: {len(changes)} build entries changed in {TABLE.relative_to(ROOT)}")
    return 0


def relocate(args):
    """Moves the line column of rows whose text is found once elsewhere in its file."""
    changes = {}
    missing = 0
    for row in read_table():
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
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="append COUNT drawn mutants of the units")
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("units", nargs="+")
    draw_parser.add_argument("--seed", default="narmada-dbf mutants")

    run_parser = commands.add_parser("run", help="run the mutants on copies")
    run_parser.add_argument("--id", action="append", help="only this row, for example M003")
    run_parser.add_argument("--ci", action="store_true",
                            help="only the units listed in dv/mutants_ci.txt")
    builds_parser = commands.add_parser(
        "builds", help="set each row's build from its test on the reduced build")
    for sub in (run_parser, builds_parser):
        sub.add_argument("--jobs", type=int, default=1)
        sub.add_argument("--timeout", type=int, default=900,
                         help="wall-clock limit of a mutant's build and of its test, in seconds")
        sub.add_argument("--reduced", default="NumElem=4 NumBeam=1",
                         help="parameters of the reduced build, as NAME=VALUE words")

    commands.add_parser("relocate", help="update the line column of rows whose text moved")

    args = parser.parse_args()
    if args.command == "draw":
        if args.count < 1:
            fail("count must be at least 1")
        return draw(args)
    return {"run": run, "builds": choose_builds, "relocate": relocate}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())

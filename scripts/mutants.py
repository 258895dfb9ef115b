#!/usr/bin/env python3
"""Draws one-line RTL mutants into dv/mutants.tsv and runs them on copies of the repository."""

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
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "waived", "build"]
MAX_WAIVED = 2
SEED = "narmada-dbf mutants"

# Units drawn from named files rather than from a folder of rtl/
FILE_SETS = {
    "records": ["rtl/cascade/ndb_cascade_records.sv", "rtl/cascade/ndb_cascade_rec_rx.sv",
                "rtl/cascade/ndb_cascade_rec_tx.sv", "rtl/cascade/ndb_cascade_rec_fifo.sv",
                "rtl/cascade/ndb_cascade_merge.sv", "rtl/cascade/ndb_cascade_ret.sv"],
    "adapt_cascade": ["rtl/adapt/ndb_adapt_contrib.sv", "rtl/adapt/ndb_adapt_hold.sv",
                      "rtl/adapt/ndb_adapt_decide.sv", "rtl/adapt/ndb_commit_hold.sv"],
}

# Test is DIR:TEST or -, waived is empty, 'waived: reason' or 'equivalent: formal/FILE'
ROW_RE = re.compile(r"\w+\t\w+\t[\w./-]+\t\d+\t[^\t]+\t[^\t]+\t([\w./-]+:[\w.+-]+|-)"
                    r"\t((waived|equivalent): [^\t]+)?\t(reduced|full|-)")

# Wall-clock limits in seconds, of a mutant's build or test and of an unmutated build or tests
TIMEOUT = 900
BASELINE_TIMEOUT = 3600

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


def fail(message):
    print(f"mutants: {message}", file=sys.stderr)
    sys.exit(2)


def lines(path):
    if not path.is_file():
        fail(f"{path.relative_to(ROOT)} is missing")
    return path.read_text().splitlines()


def first_words(path):
    fields = (text.split("#", 1)[0].split() for text in lines(path))
    return [words[0] for words in fields if words]


def read_table():
    rows = []
    for number, text in enumerate(lines(TABLE), 1):
        if text.strip() and not text.startswith("#") and not text.startswith("id\t"):
            if not ROW_RE.fullmatch(text):
                fail(f"{TABLE.name}:{number}: row does not follow the header")
            rows.append(dict(zip(COLUMNS, text.split("\t"))))
    if len({row["id"] for row in rows}) != len(rows):
        fail(f"{TABLE.name}: duplicate ids")
    waived = [row["id"] for row in rows if row["waived"].startswith("waived:")]
    if len(waived) > MAX_WAIVED:
        fail(f"{TABLE.name}: {len(waived)} waived rows ({', '.join(waived)}), "
             f"at most {MAX_WAIVED}")
    return rows


# Draw

def candidates(path):
    """Lines inside always blocks and assign statements, with their kind and faults."""
    # Each comment gives way to the line breaks it spans, so code keeps its line numbers
    source = path.read_text()
    code_text = re.sub(r"//[^\n]*|/\*.*?\*/", lambda match: "\n" * match.group().count("\n"),
                       source, flags=re.DOTALL)

    found = []
    in_always = opened = in_assign = False
    depth = 0
    for number, (text, code) in enumerate(zip(source.splitlines(), code_text.splitlines()), 1):
        if not code.strip():
            continue
        kind = None
        if not in_always and ALWAYS_RE.search(code):
            in_always, opened, depth = True, False, 0
        if in_always:
            target = LHS_RE.match(code)
            control = CONDITION_RE.search(code) or (
                target and CONTROL_NAME_RE.search(target.group(1).split(".")[-1].lower()))
            kind = "control" if control else "data"
            begins = len(re.findall(r"\bbegin\b", code))
            depth += begins - len(re.findall(r"\bend\b", code))
            opened = opened or begins > 0
            if (opened and depth <= 0) or (not opened and ";" in code):
                in_always = False
        elif in_assign or ASSIGN_RE.match(code):
            kind = "data"
            in_assign = ";" not in code
        if kind is None or ALWAYS_RE.search(code) or SKIP_RE.search(code) or LOOP_RE.match(code):
            continue
        options = faults(code, text)
        if options:
            found.append((number, text.strip(), kind, options))
    return found


def faults(code, text):
    """Every (operator, new line) for the code part of a line."""
    # Edit the full line where the code is its prefix, so a trailing comment stays
    base = text if text.startswith(code) else code

    # Right-hand side only and no part-select bounds, as both mostly give build errors
    target = LHS_RE.match(code)
    ranges = [match.span() for match in re.finditer(r"\[[^\[\]]*:[^\[\]]*\]", code)]
    options = []
    for name, pattern, replacement in OPERATORS[:-1]:
        for match in re.compile(pattern).finditer(code, target.end() if target else 0):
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


def shuf(lines, count, label):
    """Draws count lines with shuf, from a random source made from the seed."""
    if count <= 0 or not lines:
        return []
    WORK.mkdir(parents=True, exist_ok=True)
    source = WORK / f"random-{hashlib.sha256((SEED + label).encode()).hexdigest()[:16]}.bin"
    source.write_bytes(b"".join(hashlib.sha256(f"{SEED}/{label}/{counter}".encode()).digest()
                                for counter in range(1 << 15)))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="".join(line + "\n" for line in lines),
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def draw(count, units):
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    pool = {"control": {}, "data": {}}
    for unit in units:
        if unit in FILE_SETS:
            files = sorted(ROOT / name for name in FILE_SETS[unit])
            missing = [str(path.relative_to(ROOT)) for path in files if not path.is_file()]
            if missing:
                fail(f"unit {unit}: {', '.join(missing)} missing")
        else:
            files = sorted((ROOT / "rtl" / unit).glob("*.sv"))
            if not files:
                fail(f"unit {unit}: no rtl/{unit}/*.sv")
        for path in files:
            relative = str(path.relative_to(ROOT))
            for number, old, kind, options in candidates(path):
                if (relative, old) not in taken:
                    pool[kind][f"{relative}:{number}"] = (unit, relative, number, old, options)

    # Half the rows on control lines
    control = shuf(list(pool["control"]), (count + 1) // 2, "control")
    data = shuf(list(pool["data"]), count - len(control), "data")
    drawn = [("control", key) for key in control] + [("data", key) for key in data]

    first = max((int(row["id"][1:]) for row in rows if re.fullmatch(r"M\d+", row["id"])),
                default=0) + 1
    order = [operator[0] for operator in OPERATORS]
    with TABLE.open("a") as handle:
        for number, (kind, key) in enumerate(drawn, first):
            unit, relative, line, old, options = pool[kind][key]

            # One operator, then one of its places on the line, both from the seed
            digest = hashlib.sha256(f"{SEED}/{relative}/{line}/{old}".encode()).hexdigest()
            names = sorted({name for name, _ in options}, key=order.index)
            name = names[int(digest[:16], 16) % len(names)]
            places = [new for option, new in options if option == name]
            new = places[int(digest[16:32], 16) % len(places)]

            row = [f"M{number:03d}", unit, relative, str(line), old, new, "-", "", "-"]
            if any("\t" in cell for cell in row):
                fail(f"{relative}:{line}: tab in the line")
            handle.write("\t".join(row) + "\n")
            print(f"{row[0]} {relative}:{line} {kind}, {name}")
    print(f"mutants: {len(drawn)} of {count} rows appended to {TABLE.name}")
    return 0


# Copies, builds and tests

def locate(row):
    """Returns (line number or None, note)."""
    path = ROOT / row["file"]
    if not path.is_file():
        return None, f"{row['file']} does not exist"
    text = [line.strip() for line in path.read_text().splitlines()]
    wanted = int(row["line"])
    if 1 <= wanted <= len(text) and text[wanted - 1] == row["old"]:
        return wanted, ""
    matches = [index + 1 for index, line in enumerate(text) if line == row["old"]]
    if len(matches) == 1:
        return matches[0], f"moved from line {wanted} to {matches[0]}"
    return None, f"not at line {wanted}, {len(matches)} matches elsewhere in {row['file']}"


def run_step(command, cwd, log, timeout):
    """Returns 'ok', 'failed' or 'timeout'."""
    # The make of make mutants-ci must not hand its job server to the copies
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    with open(log, "a") as handle:
        handle.write("$ " + " ".join(command) + "\n")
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


def run_copy(copy, directory, build, tests, jobs, reduced, timeout, row=None):
    """Returns {test: 'passed', 'failed', 'build error', 'timeout' or 'no result'}."""
    # The testbench's own wall-clock limit sits above ours, so a hang ends here as a
    # time-out and never as a FAIL line. A mutant's test runs for seconds, so its C++
    # is compiled without optimization and without coverage counters.
    variables = [f"JOBS={jobs}", f"TIMEOUT={TIMEOUT + 60}", "OPT_FAST=-O0", "COVERAGE="]
    names = {test: test for test in tests}
    if directory == "dv/tb_cascade":
        # Its tests.txt gives each test's build, small being the chips of the reduced build
        size = "small" if build == "reduced" else "full"
        names = {test: f"{test}.{size}" for test in tests}
        variables.append("PARAMS=--output-groups 0")
    elif re.search(r"^PARAMS\s*\?=", (ROOT / directory / "Makefile").read_text(), re.MULTILINE):
        # One object per generated file, so a mutant recompiles only what it changed
        params = ["-G" + value for value in reduced.split()] if build == "reduced" else []
        variables.append("PARAMS=" + " ".join(params + ["--output-groups", "0"]))
    elif build == "reduced":
        return {test: "no reduced build" for test in tests}
    selection = "TESTS=" + " ".join(names.values())

    # Testbench sources are taken from the repository rather than the copy. Verilator
    # writes their absolute paths into the generated C++, so one path lets ccache reuse
    # those objects in every copy.
    if directory == "dv/tb":
        variables += [f"TB_DIR={ROOT}/dv/tb", f"MODEL_DIR={ROOT}/dv/model"]

    # Copy, then apply the row
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=lambda folder, entries: [
        name for name in entries if name in ("build", "obj_dir", "__pycache__")
        or (Path(folder) == ROOT and name not in COPIED)])
    if row:
        path = copy / row["file"]
        text = path.read_text().splitlines(keepends=True)
        index = row["number"] - 1
        indent = text[index][:len(text[index]) - len(text[index].lstrip())]
        text[index] = indent + row["new"] + ("\n" if text[index].endswith("\n") else "")
        path.write_text("".join(text))

    # Build, then test
    log = copy / "mutant.log"
    build_variables = variables + ([selection] if directory == "dv/tb_cascade" else [])
    step = run_step(["make", "-C", directory, "build"] + build_variables, copy, log, timeout)
    if step != "ok":
        return {test: "timeout" if step == "timeout" else "build error" for test in tests}
    offset = log.stat().st_size
    step = run_step(["make", "-C", directory, "test", selection] + variables, copy, log, timeout)
    if step == "timeout":
        return {test: "timeout" for test in tests}
    output = log.read_bytes()[offset:].decode(errors="replace")

    # Only a test run that got to its closing count has a result
    outcomes = {test: "no result" for test in tests}
    if re.search(r"^\d+ passed, \d+ failed$", output, re.MULTILINE):
        for test in tests:
            if re.search(rf"^FAIL {re.escape(names[test])}\b", output, re.MULTILINE):
                outcomes[test] = "failed"
            elif re.search(rf"^PASS {re.escape(names[test])}$", output, re.MULTILINE):
                outcomes[test] = "passed"
    return outcomes


def run_mutant(row, build, args):
    """Returns (status, seconds)."""
    start = time.monotonic()

    # At most two compile jobs, for the mutants that reach the model's header and so
    # recompile most files
    directory, test = row["test"].split(":", 1)
    outcome = run_copy(WORK / row["id"], directory, build, [test], min(2, args.jobs),
                       args.reduced, TIMEOUT, row)[test]
    shutil.rmtree(WORK / row["id"] / "build", ignore_errors=True)
    status = {"failed": "killed", "passed": "survived"}.get(outcome, outcome)
    if status == "survived" and row["waived"].startswith("waived:"):
        status = "survived, waived"
    return status, time.monotonic() - start


# Run

def run(args):
    rows = read_table()
    ci_units = first_words(CI_UNITS)
    units = ci_units if args.ci else sorted({row["unit"] for row in rows})
    selected = [row for row in rows
                if row["unit"] in units and (not args.id or row["id"] in args.id)]
    if not selected:
        fail("no rows selected")
    problems = [f"unit {unit} has no rows in {TABLE.name}"
                for unit in units if unit not in {row["unit"] for row in rows}]
    if not os.environ.get("OBJCACHE") and shutil.which("ccache"):
        os.environ["OBJCACHE"] = "ccache"

    # Rows that need no simulation
    groups = {}
    for row in selected:
        row["number"], row["note"] = locate(row)
        row["run_build"] = "-" if row["test"] == "-" else (
            "reduced" if row["build"] == "reduced" else "full")
        directory, _, test = row["test"].partition(":")
        proof = row["waived"].partition(":")[2].strip()
        if row["number"] is None:
            row["result"] = "line not found", 0.0
        elif row["test"] == "-":
            row["result"] = "no test yet", 0.0
        elif row["waived"].startswith("equivalent:"):
            found = proof.startswith("formal/") and (ROOT / proof).is_file()
            row["result"] = "proved equivalent" if found else "proof missing", 0.0
            row["note"] = proof if found else f"{proof} not found under formal/"
        elif test not in first_words(ROOT / directory / "tests.txt"):
            row["result"] = "no such test", 0.0
            row["note"] = f"not in {directory}/tests.txt"
        else:
            groups.setdefault((directory, row["run_build"]), []).append(row)

    # Each group's baseline may use every job, as the cold full-size build is the long pole
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        baselines = {}
        for (directory, build), members in groups.items():
            tests = sorted({row["test"].split(":", 1)[1] for row in members})
            copy = WORK / "base" / f"{directory.replace('/', '_')}-{build}"
            baselines[directory, build] = pool.submit(run_copy, copy, directory, build, tests,
                                                      args.jobs, args.reduced, BASELINE_TIMEOUT)
        mutants = []
        for (directory, build), future in baselines.items():
            outcomes = future.result()
            for test, outcome in sorted(outcomes.items()):
                print(f"baseline {directory}:{test} ({build}): {outcome}", flush=True)
            for row in groups[directory, build]:
                outcome = outcomes[row["test"].split(":", 1)[1]]
                if outcome == "passed":
                    mutants.append((row, pool.submit(run_mutant, row, build, args)))
                else:
                    row["result"] = "baseline fails", 0.0
                    row["note"] = f"test {outcome} unmutated"
        for row, future in mutants:
            row["result"] = future.result()
            print(f"{row['id']}: {row['result'][0]}", flush=True)

    # Table and verdict
    print(f"\n{'id':5}  {'unit':12}  {'test':28}  {'build':8}  {'result':18}  time    note")
    counts = {}
    for row in selected:
        status, seconds = row["result"]
        counts[status] = counts.get(status, 0) + 1
        spent = f"{seconds:.0f} s" if seconds else "-"
        print(f"{row['id']:5}  {row['unit']:12}  {row['test']:28}  {row['run_build']:8}  "
              f"{status:18}  {spent:6}  {row['note']}".rstrip())

        # A row without a test only fails the check in a unit listed for CI
        if status not in GOOD and (status != "no test yet" or row["unit"] in ci_units):
            problems.append(f"{row['id']} {status}" + (f" ({row['note']})" if row["note"] else ""))
    print(f"\nmutants: {len(selected)} rows in {time.monotonic() - start:.0f} s, "
          + ", ".join(f"{counts[name]} {name}" for name in sorted(counts)))
    for problem in problems:
        print(f"mutants: FAIL {problem}")
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw", help="append COUNT drawn mutants of the units")
    drawing.add_argument("count", type=int)
    drawing.add_argument("units", nargs="+",
                         help="folders of rtl/, or " + " and ".join(sorted(FILE_SETS)))
    running = commands.add_parser("run", help="run the mutants on copies")
    running.add_argument("--ci", action="store_true", help="only the units of dv/mutants_ci.txt")
    running.add_argument("--id", action="append", help="only this row, for example M003")
    running.add_argument("--jobs", type=int, default=1)
    running.add_argument("--reduced", default="NumElem=4 NumBeam=1",
                         help="parameters of the reduced build, as NAME=VALUE words")
    args = parser.parse_args()
    return draw(args.count, args.units) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())

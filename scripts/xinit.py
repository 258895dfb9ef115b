#!/usr/bin/env python3
"""Runs top-level tests with several X-initialization seeds and one stimulus
seed each, and fails unless every run of a test prints the same digests."""

import argparse
import concurrent.futures
import itertools
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TB = ROOT / "dv" / "tb"

# X seeds are the stimulus seed plus these offsets. Offset 0 is the seed of
# the ordinary test run.
X_OFFSETS = (0, 1000, 2000)
TIMEOUT = 300

DIGEST = re.compile(r"^DIGEST (outputs|stimulus|power_up) ([0-9a-f]{16})(.*)$")
COUNTS = re.compile(r"(\w+) (\d+)")


def fail(text):
    print(f"xinit: {text}", file=sys.stderr)
    sys.exit(1)


def read_list(path, fields):
    """Lines of a list file without comments, split into at most fields words"""
    if not path.is_file():
        fail(f"{path} is missing")
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if line:
            rows.append((number, line.split(None, fields - 1)))
    return rows


def stimulus_seeds():
    seeds = {}
    for number, words in read_list(TB / "tests.txt", 2):
        if len(words) != 2 or not words[1].isdigit():
            fail(f"tests.txt:{number}: expected a name and a seed")
        seeds[words[0]] = int(words[1])
    return seeds


def run(sim, logs, test, seed, x_seed, timeout, trace=False):
    """One simulation; returns its log path, exit status and seconds"""
    name = f"{test}.s{seed}.x{x_seed}"
    log = logs / f"{name}.log"
    command = [str(sim), f"+TEST={test}", f"+SEED={seed}", "+verilator+rand+reset+2",
               f"+verilator+seed+{x_seed}", "+DIGEST"]
    if trace:
        command.append(f"+DIGEST_TRACE={logs / name}")
    start = time.monotonic()
    with open(log, "w") as out:
        try:
            status = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, cwd=logs,
                                    timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            status = "time-out"
    return log, status, time.monotonic() - start


def parse(test, log, status):
    """Digests and counts of one run, or the reason it cannot be compared"""
    if status != 0:
        return None, f"simulator exit {status}"
    text = log.read_text(errors="replace").splitlines()
    if f"TEST {test} PASSED" not in text:
        verdict = next((line for line in text if line.startswith("TEST ")), "no TEST line")
        return None, verdict
    digests = {}
    for line in text:
        match = DIGEST.match(line)
        if match:
            kind, value, rest = match.groups()
            digests[kind] = value
            if kind == "outputs":
                digests["counts"] = {key: int(count) for key, count in COUNTS.findall(rest)}
    missing = {"outputs", "stimulus", "power_up"} - digests.keys()
    if missing:
        return None, "no DIGEST " + " or ".join(sorted(missing)) + " line"
    if digests["counts"].get("lines", 0) == 0:
        return None, "no output was digested"
    return digests, None


def first_difference(first, second):
    traces = [path.read_text().splitlines() if path.is_file() else [] for path in (first, second)]
    for a, b in itertools.zip_longest(*traces, fillvalue="(end)"):
        if a != b:
            return a[:160], b[:160]
    return None


# Reruns two runs with traces and prints the first line of each digest that differs
def explain(args, logs, test, seed, x_base, x_other):
    runs = [run(args.sim, logs, test, seed, x, TIMEOUT, trace=True) for x in (x_base, x_other)]
    for (log, status, _), x in zip(runs, (x_base, x_other)):
        if status != 0:
            print(f"  traced rerun with X seed {x} ended with status {status}")
            return
    for kind, suffix in (("output", ".out"), ("stimulus", ".stim")):
        difference = first_difference(*(logs / f"{test}.s{seed}.x{x}{suffix}"
                                        for x in (x_base, x_other)))
        if difference:
            print(f"  first {kind} difference (clock first):")
            print(f"    X seed {x_base}: {difference[0]}")
            print(f"    X seed {x_other}: {difference[1]}")
        else:
            print(f"  {kind} traces are the same")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", type=Path, required=True, help="testbench binary")
    parser.add_argument("--logs", type=Path, required=True, help="log folder")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    if not args.sim.is_file():
        fail(f"{args.sim} is missing, build the testbench first")
    args.sim = args.sim.resolve()
    logs = args.logs.resolve()
    logs.mkdir(parents=True, exist_ok=True)
    for old in logs.glob("*"):
        old.unlink()

    seeds = stimulus_seeds()
    tests = []
    for number, words in read_list(TB / "xinit_tests.txt", 1):
        if words[0] not in seeds:
            fail(f"xinit_tests.txt:{number}: {words[0]} is not in tests.txt")
        tests.append(words[0])
    if not tests:
        fail(f"{TB / 'xinit_tests.txt'} names no test")
    known = {}
    for number, words in read_list(TB / "xinit_known.txt", 2):
        if len(words) != 2:
            fail(f"xinit_known.txt:{number}: {words[0]} has no reason")
        known[words[0]] = words[1]

    # Every test with each X seed, and the first test once more with the next
    # stimulus seed, whose outputs must differ so that the digest is known to see them
    probe = tests[0]
    jobs = [(test, seeds[test], seeds[test] + offset) for test in tests for offset in X_OFFSETS]
    jobs.append((probe, seeds[probe] + 1, seeds[probe]))
    started = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {job: pool.submit(run, args.sim, logs, *job, TIMEOUT) for job in jobs}
        results = {job: future.result() for job, future in futures.items()}

    passed = failed = blocking = 0
    totals = {"beats": 0, "reads": 0, "axi_writes": 0}
    base_outputs = None
    for test in tests:
        seed = seeds[test]
        problems = []
        digests = {}
        for offset in X_OFFSETS:
            x_seed = seed + offset
            log, status, seconds = results[(test, seed, x_seed)]
            parsed, reason = parse(test, log, status)
            if parsed is None:
                problems.append(f"X seed {x_seed} cannot be compared: {reason} ({log.name})")
            else:
                digests[x_seed] = parsed

        differing = None
        if len(digests) == len(X_OFFSETS):
            base = digests[seed]
            for x_seed, parsed in digests.items():
                for kind in ("outputs", "stimulus"):
                    if parsed[kind] != base[kind]:
                        problems.append(f"{kind} digest with X seed {x_seed} differs from X seed {seed}")
                        differing = differing or x_seed
            power_ups = {parsed["power_up"] for parsed in digests.values()}
            if len(power_ups) != len(digests):
                problems.append("outputs at power-up are the same for two X seeds, "
                                "so the X seed did not take effect")
            for key in totals:
                totals[key] += base["counts"].get(key, 0)
            if test == probe:
                base_outputs = base["outputs"]

        counts = digests[seed]["counts"] if seed in digests else {}
        summary = ", ".join(f"{key} {counts.get(key, 0)}" for key in ("beats", "reads", "axi_writes"))
        if not problems:
            passed += 1
            print(f"PASS {test} (stimulus seed {seed}, X seeds "
                  f"{', '.join(str(seed + offset) for offset in X_OFFSETS)}; {summary})")
            if test in known:
                print("  note: listed in xinit_known.txt but passed")
            continue
        failed += 1
        if test in known:
            print(f"FAIL {test} (known failure: {known[test]})")
        else:
            print(f"FAIL {test}")
            blocking += 1
        for problem in problems:
            print(f"  {problem}")
        if differing:
            explain(args, logs, test, seed, seed, differing)

    # The digest must change with the stimulus
    log, status, _ = results[(probe, seeds[probe] + 1, seeds[probe])]
    parsed, reason = parse(probe, log, status)
    if parsed is None:
        print(f"FAIL probe: {probe} with stimulus seed {seeds[probe] + 1} cannot be compared: {reason}")
        blocking += 1
    elif base_outputs is None:
        print(f"FAIL probe: {probe} has no output digest to compare with")
        blocking += 1
    elif parsed["outputs"] == base_outputs:
        print(f"FAIL probe: {probe} gives the same output digest with stimulus seeds "
              f"{seeds[probe]} and {seeds[probe] + 1}")
        blocking += 1
    else:
        print(f"probe: {probe} output digest changes with the stimulus seed")

    for key, total in totals.items():
        if total == 0:
            print(f"FAIL the compared runs digested no {key.replace('_', ' ')}")
            blocking += 1
    print(f"{len(jobs)} runs in {time.monotonic() - started:.0f} s, "
          f"{totals['beats']} beats, {totals['reads']} APB reads and "
          f"{totals['axi_writes']} AXI write beats digested per X seed")
    print(f"{passed} passed, {failed} failed")
    return 1 if blocking else 0


if __name__ == "__main__":
    sys.exit(main())

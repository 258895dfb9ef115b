#!/usr/bin/env python3
"""Line, branch and cover-point figures of the shipped RTL from Verilator data files."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

TARGET_PERCENT = 90.0
COVER_PAGE = "v_user/ndb_cover"
COVER_PREFIX = "c_"
HEADER = "# SystemC::Coverage-3"
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
KINDS = ("line", "branch")


class CoverageError(Exception):
    pass


def listed(path):
    """(number, text) of the lines of a list file that hold more than a comment."""
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.split("#", 1)[0].strip():
            yield number, line.split("#", 1)[0].strip()


def read_tests(path, build=None):
    """Test names of a tests.txt, first word of every line, or of the lines
    'name seed build' of one build."""
    if not path.is_file():
        raise CoverageError(f"{path}: test list not found")
    names = []
    for number, text in listed(path):
        words = text.split()
        if build is not None and len(words) != 3:
            raise CoverageError(f"{path}:{number}: expected 'name seed build'")
        if build is None or words[2] == build:
            names.append(words[0])
    if not names:
        raise CoverageError(f"{path}: no tests listed" + (f" for build {build}" if build else ""))
    return names


def read_reasons(path, what):
    """Lines of 'key reason', the reason required."""
    reasons = {}
    for number, text in listed(path) if path.is_file() else []:
        words = text.split(None, 1)
        if len(words) < 2:
            raise CoverageError(f"{path}:{number}: {what} {words[0]} has no reason")
        reasons[words[0]] = words[1]
    return reasons


def plan_cover_points(path):
    """Cover point names from the first column of the test plan's cover point table."""
    if not path.is_file():
        raise CoverageError(f"{path}: test plan not found")
    lines = path.read_text().splitlines()
    if "Cover points" not in lines:
        raise CoverageError(f"{path}: no 'Cover points' section")
    names = []
    column = None
    table = False
    for line in lines[lines.index("Cover points") + 2:]:
        if line.startswith(".. list-table::"):
            table = True
        elif table and line and not line.startswith(" "):
            break
        elif table:
            if line.startswith("   * - "):
                column = 1
            elif line.startswith("     - "):
                column = 2
            if column == 1:
                names += re.findall(r"``([a-z0-9_]+)``", line)
    if not names:
        raise CoverageError(f"{path}: cover point table not understood")
    if len(set(names)) != len(names):
        raise CoverageError(f"{path}: a cover point is listed twice")
    return names


def parse_point(key, path, number):
    fields = {}
    for item in filter(None, key.split("\x01")):
        if "\x02" not in item:
            raise CoverageError(f"{path}:{number}: field without a value: {item!r}")
        name, value = item.split("\x02", 1)
        fields[name] = value
    for name in ("f", "l", "t", "page", "o"):
        if name not in fields:
            raise CoverageError(f"{path}:{number}: point without field '{name}'")
    if not fields["l"].isdigit():
        raise CoverageError(f"{path}:{number}: line number {fields['l']!r}")
    return fields


def span_lines(fields, path, number):
    """Source lines of a point, from its S field ('12', '12-14,20')."""
    span = fields.get("S", fields["l"])
    result = []
    for part in span.split(","):
        bounds = part.split("-")
        if not all(b.isdigit() for b in bounds) or len(bounds) > 2:
            raise CoverageError(f"{path}:{number}: line span {span!r}")
        result += range(int(bounds[0]), int(bounds[-1]) + 1)
    return result


def read_data(path, root):
    """Points of a data file, merged over instances: key -> (fields, lines, count)."""
    if not path.is_file():
        raise CoverageError(f"{path}: data file not found")
    points = {}
    text = path.read_text(encoding="latin-1").splitlines()
    if not text or text[0] != HEADER:
        raise CoverageError(f"{path}:1: expected '{HEADER}'")
    for number, line in enumerate(text[1:], 2):
        match = POINT_LINE.match(line)
        if not match:
            raise CoverageError(f"{path}:{number}: line not understood: {line[:80]!r}")
        fields = parse_point(match.group(1), path, number)
        count = int(match.group(2))

        # Source paths relative to the repository root, as the RTL file lists give them
        source = fields["f"]
        if Path(source).is_absolute() and Path(source).is_relative_to(root):
            source = str(Path(source).relative_to(root))
        key = (source, int(fields["l"]), fields.get("n", ""), fields["t"], fields["o"],
               fields["page"] if fields["t"] == "user" else "")
        if key in points:
            points[key][2] += count
        else:
            points[key] = [fields, span_lines(fields, path, number), count]
    if not points:
        raise CoverageError(f"{path}: no coverage points")
    return points


def shipped(file_name):
    """RTL that ships: under rtl/, without checkers, interfaces and packages."""
    return (file_name.startswith("rtl/") and not file_name.endswith("_pkg.sv")
            and not file_name.startswith(("rtl/assert/", "rtl/if/", "rtl/pkg/")))


def find_line(source, fragment, where):
    """Line of a fragment, 'anchor >> fragment' meaning the first one after the anchor."""
    lines = source.read_text().splitlines()
    if " >> " in fragment:
        anchor, fragment = fragment.split(" >> ", 1)
        anchors = [n for n, text in enumerate(lines, 1) if anchor in text]
        if len(anchors) != 1:
            raise CoverageError(f"{where}: anchor {anchor!r} is on {len(anchors)} lines, "
                                f"expected exactly one")
        after = [n for n, text in enumerate(lines[anchors[0]:], anchors[0] + 1) if fragment in text]
        if not after:
            raise CoverageError(f"{where}: fragment {fragment!r} not found after the anchor")
        return after[0]
    hits = [n for n, text in enumerate(lines, 1) if fragment in text]
    if len(hits) != 1:
        raise CoverageError(f"{where}: fragment {fragment!r} is on {len(hits)} lines, "
                            f"expected exactly one")
    return hits[0]


def read_exclusions(path, root):
    """Entries 'file | kind[:comment] | fragment | reason', each matched to one source line."""
    excluded = []
    if not path.is_file():
        raise CoverageError(f"{path}: exclusion list not found")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        where = f"{path}:{number}"
        parts = [p.strip() for p in line.split(" | ")]
        if len(parts) != 4 or not all(parts):
            raise CoverageError(f"{where}: expected 'file | kind | fragment | reason'")
        file_name, kind, fragment, reason = parts
        kind, _, comment = kind.partition(":")
        if kind not in KINDS:
            raise CoverageError(f"{where}: kind {kind!r} is not line or branch")
        if not (root / file_name).is_file():
            raise CoverageError(f"{where}: {file_name} not found")
        excluded.append({"file": file_name, "kind": kind, "comment": comment,
                         "line": find_line(root / file_name, fragment, where),
                         "fragment": fragment, "reason": reason, "points": 0, "hit": 0})
    return excluded


def verilator_coverage(*arguments, cwd=None):
    result = subprocess.run(["verilator_coverage", *map(str, arguments)], capture_output=True,
                            text=True, check=False, cwd=cwd)
    if result.returncode != 0:
        raise CoverageError(f"verilator_coverage {arguments[0]} exited {result.returncode}: "
                            f"{result.stderr.strip()[:400]}")


def figures(points, excluded):
    """Per file: line figures over source lines, branch figures over branch points."""
    by_line = defaultdict(list)
    for entry in excluded:
        by_line[(entry["file"], entry["kind"], entry["line"])].append(entry)
    line_state = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    missed = defaultdict(list)
    for (file_name, line, _, kind, comment, _), (_, lines, count) in sorted(points.items()):
        if kind not in KINDS or not shipped(file_name):
            continue
        entry = next((e for e in by_line.get((file_name, kind, line), [])
                      if e["comment"] in ("", comment)), None)
        if entry:
            entry["points"] += 1
            entry["hit"] += count > 0
            continue
        if kind == "line":
            for number in lines:
                line_state[file_name][number] = line_state[file_name].get(number, True) and count > 0
        else:
            branches[file_name][1] += 1
            branches[file_name][0] += count > 0
        if count == 0:
            missed[file_name].append(f"{line} {kind} ({comment})")
    table = {}
    for file_name in sorted(set(line_state) | set(branches)):
        states = line_state[file_name].values()
        table[file_name] = (sum(states), len(states), branches[file_name][0], branches[file_name][1])
    return table, missed


def cover_points(points, names):
    counts = {}
    for (_, _, _, kind, comment, page), (_, _, count) in points.items():
        if kind == "user" and page.startswith(COVER_PAGE) and comment.startswith(COVER_PREFIX):
            name = comment[len(COVER_PREFIX):]
            counts[name] = counts.get(name, 0) + count
    missing = [n for n in names if n not in counts]
    if missing:
        raise CoverageError(f"no cover property for plan cover points: {', '.join(missing)}")
    return counts, sorted(set(counts) - set(names))
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=Path, default=Path("."))
    parser.add_argument("--suite", action="append", required=True,
                        help="testbench directory and its log directory, dir=logs, or "
                             "dir:build=logs for the tests of one build")
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    root = args.root.resolve()
    args.out = args.out.resolve()
    coverage_dir = root / "dv" / "coverage"
    status = 0
    report = []

    def say(text=""):
        print(text)
        report.append(text)

    try:
        data_files = []
        for suite in args.suite:
            if "=" not in suite:
                raise CoverageError(f"--suite {suite}: expected dir=logs")
            bench, logs = suite.split("=", 1)

            # dir:build takes the tests of one build, known failures then being name.build
            bench, _, build = bench.partition(":")
            known = read_reasons(root / bench / "known_fail.txt", "known failure")
            for test in read_tests(root / bench / "tests.txt", build or None):
                data = Path(logs) / f"{test}.dat"
                key = f"{test}.{build}" if build else test
                if data.is_file():
                    data_files.append(data)
                elif key in known:
                    say(f"NO DATA {bench} {key} (known failure: {known[key]})")
                else:
                    raise CoverageError(f"{data}: data file not found, run make test first "
                                        f"with a testbench built with coverage")
        args.out.mkdir(parents=True, exist_ok=True)
        merged = args.out / "merged.dat"
        verilator_coverage("--write", merged, *data_files)
        points = read_data(merged, root)
        excluded = read_exclusions(coverage_dir / "exclusions.txt", root)
        known_issues = read_reasons(coverage_dir / "known_issues.txt", "known issue")
        names = plan_cover_points(root / "doc" / "verification.rst")

        table, missed = figures(points, excluded)
        for entry in excluded:
            if entry["points"] == 0:
                raise CoverageError(f"exclusion {entry['file']} '{entry['fragment']}' matches no "
                                    f"{entry['kind']} point (line {entry['line']})")
            if entry["hit"] > 0:
                raise CoverageError(f"exclusion {entry['file']} '{entry['fragment']}' was "
                                    f"reached ({entry['hit']} of {entry['points']} points), "
                                    f"so it is not unreachable")
        counts, extra = cover_points(points, names)
        verilator_coverage("--annotate", args.out / "annotate", "--annotate-min", "1", merged,
                           cwd=root)

        say(f"{len(data_files)} data files merged into {merged}")
        say()
        say(f"{'File':44} {'Lines':>13} {'Branches':>13}")
        totals = [0, 0, 0, 0]
        for file_name, row in table.items():
            totals = [t + r for t, r in zip(totals, row)]
            say(f"{file_name:44} {row[0]:5}/{row[1]:<5} {row[2]:5}/{row[3]:<5}")
        say()
        for entry in excluded:
            say(f"EXCLUDED {entry['file']}:{entry['line']} {entry['kind']}{entry['comment'] and ':'}"
                f"{entry['comment']} "
                f"({entry['points']} points, {entry['hit']} hit): {entry['reason']}")
        say()

        results = [("lines", totals[0], totals[1]), ("branches", totals[2], totals[3])]
        for what, hit, total in results:
            value = 100.0 * hit / total if total else 0.0
            if total == 0:
                say(f"FAIL {what}: no points found")
                status = 1
            elif value >= TARGET_PERCENT:
                say(f"PASS {what} {value:.1f}% ({hit}/{total}), target {TARGET_PERCENT:.0f}%")
                if what in known_issues:
                    say(f"  note: listed in known_issues.txt but met")
            elif what in known_issues:
                say(f"UNMET {what} {value:.1f}% ({hit}/{total}), target {TARGET_PERCENT:.0f}% "
                    f"(known issue: {known_issues[what]})")
            else:
                say(f"FAIL {what} {value:.1f}% ({hit}/{total}), target {TARGET_PERCENT:.0f}%")
                status = 1

        say()
        hit_count = 0
        for name in names:
            key = f"cover:{name}"
            if counts[name] > 0:
                hit_count += 1
                say(f"HIT    {name} {counts[name]}")
                if key in known_issues:
                    say(f"  note: listed in known_issues.txt but hit")
            elif key in known_issues:
                say(f"MISSED {name} (known issue: {known_issues[key]})")
            else:
                say(f"MISSED {name}")
                status = 1
        for name in extra:
            say(f"EXTRA  {name} {counts[name]} (not in the test plan)")
        say()
        say(f"cover points {hit_count}/{len(names)} hit")

        details = ["Points not reached, by file", ""]
        for file_name, items in missed.items():
            details.append(file_name)
            details += [f"  {item}" for item in items]
        (args.out / "missed.txt").write_text("\n".join(details) + "\n")
        say(f"unreached points in {args.out / 'missed.txt'}, annotated sources in "
            f"{args.out / 'annotate'}")
    except CoverageError as err:
        say(f"FAIL coverage: {err}")
        status = 1

    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / "report.txt").write_text("\n".join(report) + "\n")
    return status


if __name__ == "__main__":
    sys.exit(main())

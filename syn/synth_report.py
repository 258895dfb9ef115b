#!/usr/bin/env python3
"""Writes syn/results.rst or syn/results_reduced.rst from a make synth build."""
import json
import os
import sys
import textwrap

PATH_COUNT = 10

# Composed figures may differ from the whole by this much
CELL_TOLERANCE = 0.02
SLACK_TOLERANCE_PS = 20.0

INTRO = """\
This file is written by ``{target}`` (syn/run_synth.sh, syn/synth_report.py)
and is not edited by hand. It was produced from revision ``{revision}``.

Every unit of Narmada-DBF is synthesized on its own at {size} with Yosys
for the ASAP7 RVT cells, and timed with OpenSTA on the slow-corner (SS)
Liberty against the 2,712 ps clock and the clock uncertainty of
syn/ndb.sdc. We do not map the whole
block as one netlist. Yosys gives every instance a module of its own, so at
full size the whole would be one netlist of several million cells, which
does not fit the build machine.

The units are taken from one elaboration of ndb_top (syn/split.tcl), so each
is built with exactly the parameters and port widths of its instance. The
top level's own glue (reset synchronizer, capture soft-reset hold, AXI4
handshake gating) is mapped with every unit as a black box. It is then timed
in one run together with the netlists of all units, so every path of the
block is timed once, whether it stays inside a unit, runs between units or
goes through the glue.

Inside a unit, the complex multiplier (ndb_cmac) and the adder tree
(ndb_adder_tree) are mapped once, at the widths the unit uses. Their
instances are then timed as timing models extracted from that netlist, and
their register-to-register paths are taken from the block's own timing run.
A unit's cell count is therefore composed. It is the unit's own cells plus,
for each block, the number of instances times the block's cells.

In the unit tables, unit ports get the port budgets of syn/ndb.sdc (30% of
the cycle on each side). The top-level table replaces these budgets with the
real paths between units, and keeps them only at the ports of the block.
Reset ports and the paths from the reset stages are timed like any other port
or register path. Clocks are ideal and there is no wire load."""

NOT_RUN = """\
* The whole block mapped as one netlist, for the reason given above. The
  top level is timed with the netlists of all units instead.
* Hold and the fast corner. They are checked after clock tree synthesis in
  the layout flow.
"""


class Missing(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise Missing(f"missing {path}")
    try:
        with open(path) as handle:
            return handle.read()
    except (OSError, UnicodeDecodeError) as error:
        raise Missing(f"cannot read {path}: {error}") from None


def run_cost(directory):
    """Seconds and peak kB over the tool steps of a folder, from their /usr/bin/time files."""
    seconds, peak_kb = 0.0, 0
    for folder, _, files in os.walk(directory):
        for path in [os.path.join(folder, name) for name in files if name.endswith(".time")]:
            try:
                step_seconds, step_kb = read(path).splitlines()[-1].split()
                seconds += float(step_seconds)
                peak_kb = max(peak_kb, int(step_kb))
            except (IndexError, ValueError):
                raise Missing(f"no time and memory figures in {path}") from None
    return seconds, peak_kb


def cell_count(directory, blocks):
    """Cells, flops, RAM macros, area and black-box instances of a mapped netlist. The
    cells of each black box in blocks are added as its instances times its own."""
    path = os.path.join(directory, "stat.json")
    try:
        stat = json.loads(read(path))
        modules = {name.lstrip("\\") for name in stat["modules"]}
        area, by_type = stat["design"]["area"], stat["design"]["num_cells_by_type"]
    except (ValueError, KeyError, TypeError):
        raise Missing(f"{path} is not a Yosys stat report") from None
    cells = flops = macros = 0
    instances = {}
    for cell_type, count in by_type.items():
        name = cell_type.lstrip("\\")
        if name in blocks:
            cells += count * blocks[name][0]
            flops += count * blocks[name][1]
            area += count * blocks[name][2]
            instances[name] = count
        elif name not in modules:
            cells += count
            flops += count if name.startswith("DFF") else 0
            macros += count if name.startswith("fakeram") else 0
    return cells, flops, macros, area, instances


def timing(directory, need_paths=True):
    """Design figures and worst paths of a timing run."""
    path = os.path.join(directory, "sta", "summary.txt")
    figures, paths = {}, []
    for line in read(path).splitlines():
        fields = line.split()
        if len(fields) == 4 and fields[0] == "path":
            paths.append((float(fields[1]), fields[2], fields[3]))
        elif len(fields) == 2:
            figures[fields[0]] = float(fields[1])
        else:
            raise Missing(f"{path}: line not understood: {line!r}")
    if need_paths and not paths:
        raise Missing(f"no paths in {path}")
    return figures, paths


def measure(build, name):
    directory = os.path.join(build, name)
    blocks = {}
    paths = []
    for block in [line.split()[0] for line in
                  read(os.path.join(directory, "blackboxes.txt")).splitlines() if line.strip()]:
        cells, flops, _, area, _ = cell_count(os.path.join(directory, block), {})
        blocks[block] = (cells, flops, area)

        # A block without registers has no paths of its own
        paths += [(slack, f"{block}: {start}", f"{block}: {end}") for slack, start, end
                  in timing(os.path.join(directory, block), need_paths=False)[1]]
    cells, flops, macros, area, instances = cell_count(directory, blocks)
    paths = sorted(paths + timing(directory)[1], key=lambda path: path[0])
    notes = [f"{instances[block]} × {block} ({blocks[block][0]:,} cells)"
             for block in blocks if block in instances]
    return {"cells": cells, "flops": flops, "macros": macros, "area": area,
            "worst": paths[0][0], "paths": paths[:PATH_COUNT], "notes": notes}


def prose(text):
    return [line for paragraph in text.split("\n\n")
            for line in textwrap.fill(paragraph, 76).split("\n") + [""]]


def table(header, body, widths):
    lines = [".. list-table::", "   :header-rows: 1", f"   :widths: {widths}", ""]
    for row in [header] + body:
        lines += [f"   * - {row[0]}"] + [f"     - {cell}" for cell in row[1:]]
    return lines + [""]


def path_table(paths):
    return table(["Slack (ps)", "Start", "End"],
                 [[f"{slack:.0f}", f"``{start}``", f"``{end}``"] for slack, start, end in paths],
                 "12 44 44")


def main():
    build, report, units, skipped, failed, revision, top_params = sys.argv[1:8]
    units, skipped, failed = units.split(), skipped.split(), failed.split()

    # Figures
    steps = units + ["fir_whole", "fir_composed"]
    results = {name: measure(build, name) for name in steps
               if name not in skipped and name not in failed}
    costs = {name: run_cost(os.path.join(build, name))
             for name in steps + ["split", "top"] if name not in skipped}
    measured = [unit for unit in units if unit in results]
    late = [unit for unit in measured if results[unit]["worst"] < 0]

    # The glue of ndb_top, with every unit a black box of no cells
    top = None
    if "top" not in failed:
        directory = os.path.join(build, "top")
        cells, flops, _, area, instances = cell_count(
            directory, {f"ndb_{unit}": (0, 0, 0) for unit in units})
        figures, paths = timing(directory)
        if sum(instances.values()) != len(measured):
            print(f"synth: the top has {sum(instances.values())} unit instances, expected "
                  f"{len(measured)}", file=sys.stderr)
            failed.append("top")
        else:
            top = {"cells": cells, "flops": flops, "area": area, "worst": figures["worst_slack"],
                   "tns": figures["tns"], "hold": figures["worst_hold_slack"],
                   "paths": paths[:PATH_COUNT]}
            late += ["top"] if top["worst"] < 0 else []

    names = os.environ.get("SYNTH_BACKGROUND_UNITS", "engine").split()
    background = "The " + (names[0] if len(names) == 1 else
                           ", ".join(names[:-1]) + " and " + names[-1])

    # Introduction
    title = "Synthesis results, reduced build" if top_params else "Synthesis results"
    out = [title, "=" * len(title), ""]
    size = f"the reduced size ({top_params})" if top_params else "full size (16 elements, 4 beams)"
    out += prose(INTRO.format(target="make synth-reduced" if top_params else "make synth",
                              revision=revision, size=size))

    # Units
    out += ["Results", "-------", ""]
    body = []
    for unit in [unit for unit in units if unit not in skipped]:
        seconds, peak_kb = costs[unit]
        result = results.get(unit)
        figures = ["failed", "", "", "", ""] if result is None else [
            f"{result['cells']:,}", f"{result['flops']:,}", str(result["macros"]),
            f"{result['area']:,.0f}", f"{result['worst']:.0f}"]
        body.append([unit] + figures + [f"{seconds / 60:.1f}", f"{peak_kb * 1024 / 1e9:.1f}"])
    out += table(["Unit", "Cells", "Flops", "RAM macros", "Area (µm²)", "Worst setup slack (ps)",
                  "Wall time (min)", "Peak memory (GB)"], body, "16 14 12 10 12 14 11 11")
    out += prose(
        f"The units add up to {sum(results[unit]['cells'] for unit in measured):,} cells "
        f"and {sum(results[unit]['area'] for unit in measured):,.0f} µm². The top level's own "
        "glue is given below. The tool steps"
        f"{' of this run and the kept units' if os.environ.get('SYNTH_KEPT_UNITS') else ''} took "
        f"{sum(seconds for seconds, _ in costs.values()) / 60:.0f} minutes in all, and no step "
        f"needed more than {max(kb for _, kb in costs.values()) * 1024 / 1e9:.1f} GB. "
        f"{background} ran beside the other units, which ran one at a time.")
    kept = os.environ.get("SYNTH_KEPT_UNITS", "").split()
    if kept:
        out += prose(
            f"The figures of {', '.join(kept)} come from an earlier run in the same build "
            "folder (SYNTH_RESUME=1), whose revision the RTL of these units must share. "
            "Only the other units were synthesized again, and the top level was timed again "
            "with all of them.")
    composed = [unit for unit in measured if results[unit]["notes"]]
    if composed:
        out += ["The composed units contain these blocks:", ""]
        out += [f"* {unit}: {', '.join(results[unit]['notes'])}" for unit in composed] + [""]

    # Top level
    out += ["Top level", "---------", ""]
    if top is None:
        out += ["The top level was not timed (see Not run below).", ""]
    else:
        out += prose(
            f"The glue of ndb_top maps to {top['cells']:,} cells ({top['flops']:,} flops, "
            f"{top['area']:,.0f} µm²) around {len(measured)} units. The worst setup slack of "
            f"the whole block is {top['worst']:.0f} ps, and the total negative slack is "
            f"{top['tns']:.0f} ps. The worst hold slack is {top['hold']:.0f} ps, with ideal "
            "clocks and no hold buffers, so it only shows what the layout must repair. "
            "These are the ten worst setup paths of that run, named by "
            "their instance paths in ndb_top. The multipliers and adder trees are models here "
            "as in the unit runs, so their internal paths are only in the unit tables.")
        out += path_table(top["paths"])

    # Composition check
    out += ["Composition check", "-----------------", ""]
    whole, parts = results.get("fir_whole"), results.get("fir_composed")
    check_failed = not (whole and parts) or (
        abs(parts["cells"] - whole["cells"]) / whole["cells"] > CELL_TOLERANCE
        or parts["worst"] > whole["worst"] + SLACK_TOLERANCE_PS)
    if whole and parts:
        out += prose(
            "One equalizer FIR (ndb_eq_fir, 16 multipliers and 4 adder trees) is mapped both "
            "whole and composed from its blocks. The composed figures must lie within "
            f"{CELL_TOLERANCE:.0%} of the whole's cells and must not be more than "
            f"{SLACK_TOLERANCE_PS:.0f} ps more optimistic in slack.")
        out += table(["Mapping", "Cells", "Area (µm²)", "Worst setup slack (ps)"],
                     [[name, f"{mapping['cells']:,}", f"{mapping['area']:,.0f}",
                       f"{mapping['worst']:.1f}"]
                      for name, mapping in (("whole", whole), ("composed", parts))],
                     "25 25 25 25")
    out += ["The check " + ("did not run." if not (whole and parts) else
                            "failed." if check_failed else "passed."), ""]

    # Worst paths
    out += ["Worst paths", "-----------", ""]
    out += prose("These are the ten worst setup paths of each unit. A path inside a block is "
                 "named after the block and holds for every instance of it.")
    for unit in measured:
        out += [unit, "~" * len(unit), ""] + path_table(results[unit]["paths"])

    # Not run
    out += ["Not run", "-------", ""]
    out += [f"* {unit} is not in rtl/ndb.f." for unit in skipped]
    out += [f"* {unit} failed in a tool step (see its logs under build/synth)."
            for unit in failed if unit != "top"]
    out += ["* The top level, because a unit or a tool step failed."] if "top" in failed else []
    out += NOT_RUN.splitlines() + [""]
    out += ["Timing is not met in " + ", ".join(late) + ".", ""] if late else []
    with open(report, "w") as handle:
        handle.write("\n".join(out).rstrip("\n") + "\n")

    problems = ["not every step ran: " + " ".join(failed + skipped)] if failed or skipped else []
    problems += ["the composition check failed"] if check_failed else []
    problems += ["timing not met in " + " ".join(late)] if late else []
    for problem in problems:
        print(f"synth: {problem}", file=sys.stderr)
    return 1 if problems else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Missing as error:
        print(f"synth_report: {error}", file=sys.stderr)
        sys.exit(1)

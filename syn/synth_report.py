#!/usr/bin/env python3
"""Writes syn/results.rst from a make synth build and a make gates build."""
import json
import os
import sys
import textwrap

build, report, units, skipped, failed, revision, top_params = sys.argv[1:8]
gates_build = sys.argv[8] if len(sys.argv) > 8 else ""
units = units.split()
skipped = skipped.split()
failed = failed.split()
path_count = 10

# Composed figures may differ from the whole by this much
cell_tolerance = 0.02
slack_tolerance_ps = 20.0


def read_lines(path):
    with open(path) as handle:
        return [line.rstrip("\n") for line in handle]


def run_cost(directory):
    seconds = 0.0
    peak_kb = 0
    for root, _, files in os.walk(directory):
        for name in files:
            if name.endswith(".time"):
                # A step still running or cut off has no figures yet
                lines = read_lines(os.path.join(root, name))
                fields = lines[-1].split() if lines else []
                if len(fields) != 2:
                    continue
                seconds += float(fields[0])
                peak_kb = max(peak_kb, int(fields[1]))
    return seconds, peak_kb


def cell_count(directory, blocks):
    stat = json.load(open(os.path.join(directory, "stat.json")))
    modules = {name.lstrip("\\") for name in stat["modules"]}
    design = stat["design"]
    cells = 0
    flops = 0
    macros = 0
    area = design["area"]
    instances = {}
    for cell_type, count in design["num_cells_by_type"].items():
        name = cell_type.lstrip("\\")
        if name in blocks:
            block_cells, block_flops, block_area = blocks[name]
            cells += count * block_cells
            flops += count * block_flops
            area += count * block_area
            instances[name] = count
        elif name not in modules:
            cells += count
            flops += count if name.startswith("DFF") else 0
            macros += count if name.startswith("fakeram") else 0
    return cells, flops, macros, area, instances


def summary(path):
    figures = {}
    paths = []
    for line in read_lines(path):
        fields = line.split()
        if fields[0] == "path":
            paths.append((float(fields[1]), fields[2], fields[3]))
        else:
            figures[fields[0]] = float(fields[1])
    return figures, paths


def measure(name):
    directory = os.path.join(build, name)
    blocks = {}
    paths = []
    for line in read_lines(os.path.join(directory, "blackboxes.txt")):
        block = line.split()[0]
        block_dir = os.path.join(directory, block)
        cells, flops, _, area, _ = cell_count(block_dir, {})
        blocks[block] = (cells, flops, area)
        _, block_paths = summary(os.path.join(block_dir, "sta", "summary.txt"))
        paths += [(slack, f"{block}: {start}", f"{block}: {end}")
                  for slack, start, end in block_paths]
    cells, flops, macros, area, instances = cell_count(directory, blocks)
    _, unit_paths = summary(os.path.join(directory, "sta", "summary.txt"))
    paths = sorted(paths + unit_paths, key=lambda path: path[0])
    notes = [f"{instances[block]} × {block} ({blocks[block][0]:,} cells)"
             for block in blocks if block in instances]
    return {"cells": cells, "flops": flops, "macros": macros, "area": area,
            "worst": paths[0][0], "paths": paths[:path_count], "notes": notes}


results = {}
for name in units + ["fir_whole", "fir_composed"]:
    if name not in skipped and name not in failed:
        results[name] = measure(name)

costs = {name: run_cost(os.path.join(build, name))
         for name in units + ["fir_whole", "fir_composed"] if name not in skipped}
measured = [unit for unit in units if unit in results]
total_cells = sum(results[unit]["cells"] for unit in measured)
total_area = sum(results[unit]["area"] for unit in measured)
total_seconds = sum(cost[0] for cost in costs.values())
peak_kb = max([cost[1] for cost in costs.values()] or [0])
late = [unit for unit in measured if results[unit]["worst"] < 0]

# Top level, its glue mapped and timed with the netlists of every unit
top = None
if "top" not in failed:
    top_dir = os.path.join(build, "top")
    top_stat = json.load(open(os.path.join(top_dir, "stat.json")))
    submodules = {name.lstrip("\\") for name in top_stat["modules"]}
    stat = top_stat["design"]
    glue_cells = 0
    glue_flops = 0
    unit_instances = 0
    for cell_type, count in stat["num_cells_by_type"].items():
        name = cell_type.lstrip("\\")
        if name in {f"ndb_{unit}" for unit in units}:
            unit_instances += count
        elif name not in submodules:
            glue_cells += count
            glue_flops += count if name.startswith("DFF") else 0
    figures, top_paths = summary(os.path.join(top_dir, "sta", "summary.txt"))
    top = {"cells": glue_cells, "flops": glue_flops, "area": stat["area"],
           "units": unit_instances, "worst": figures["worst_slack"],
           "tns": figures["tns"], "paths": top_paths[:path_count]}
    if top["units"] != len(measured):
        failed.append("top")
        print(f"synth: the top has {top['units']} unit instances, expected "
              f"{len(measured)}", file=sys.stderr)
        top = None
    elif top["worst"] < 0:
        late.append("top")
costs["split"] = run_cost(os.path.join(build, "split"))
costs["top"] = run_cost(os.path.join(build, "top"))
total_seconds = sum(cost[0] for cost in costs.values())
peak_kb = max([cost[1] for cost in costs.values()] or [0])


def paragraph(text):
    return textwrap.fill(text, 76).split("\n") + [""]


def table(header, body, widths):
    lines = [".. list-table::", "   :header-rows: 1", f"   :widths: {widths}", ""]
    for row in [header] + body:
        lines.append(f"   * - {row[0]}")
        lines.extend(f"     - {cell}" for cell in row[1:])
    return lines + [""]


size = (f"the reduced size ({top_params})" if top_params
        else "full size (16 elements, 4 beams)")
target = "make synth-reduced" if top_params else "make synth"
title = "Synthesis results, reduced build" if top_params else "Synthesis results"
out = [title, "=" * len(title), ""]
out += paragraph(
    f"This file is written by ``{target}`` (syn/run_synth.sh, "
    "syn/synth_report.py) and is not edited by hand. It was produced from "
    f"revision ``{revision}``.")
out += paragraph(
    f"Every unit of Narmada-DBF is synthesized on its own at {size} with Yosys "
    "for the ASAP7 RVT cells, and timed with OpenSTA on the slow-corner (SS) "
    "Liberty against the 2.713 ns clock of syn/ndb.sdc. We do not map the "
    "whole block as one netlist. Yosys gives every instance a module of its "
    "own, so at full size the whole would be one netlist of several million "
    "cells, which does not fit the build machine.")
out += [
    "The units are taken from one elaboration of ndb_top (syn/split.tcl), so",
    "each is built with exactly the parameters and port widths of its instance.",
    "The top level's own glue (reset synchronizer, capture soft-reset hold,",
    "AXI4 handshake gating) is mapped with every unit as a",
    "black box. It is then timed in one run together with the netlists of all",
    "units, so every path of the block is timed once, whether it stays inside",
    "a unit, runs between units or goes through the glue.",
    "",
    "Inside a unit, the complex multiplier (ndb_cmac) and the adder tree",
    "(ndb_adder_tree) are mapped once, at the widths the unit uses. Their",
    "instances are then timed as timing models extracted from that netlist, and",
    "their register-to-register paths are taken from the block's own timing run.",
    "A unit's cell count is therefore composed. It is the unit's own cells plus,",
    "for each block, the number of instances times the block's cells.",
    "",
    "In the unit tables, unit ports get the port budgets of syn/ndb.sdc (30% of",
    "the cycle on each side). The top-level table replaces these budgets with",
    "the real paths between units, and keeps them only at the ports of the",
    "block. Reset ports and the paths from the reset stages are timed like",
    "any other port or register path. Clocks are ideal and there is no wire",
    "load.",
    "",
    "Results",
    "-------",
    "",
]
body = []
for unit in units:
    if unit in skipped:
        continue
    seconds, unit_peak = costs[unit]
    time_cells = [f"{seconds / 60:.1f}", f"{unit_peak / 1e6:.1f}"]
    if unit not in results:
        body.append([unit, "failed", "", "", "", ""] + time_cells)
        continue
    result = results[unit]
    body.append([unit, f"{result['cells']:,}", f"{result['flops']:,}",
                 str(result["macros"]), f"{result['area']:,.0f}",
                 f"{result['worst']:.0f}"] + time_cells)
out += table(["Unit", "Cells", "Flops", "RAM macros", "Area (µm²)",
              "Worst setup slack (ps)", "Wall time (min)", "Peak memory (GB)"],
             body, "16 14 12 10 12 14 11 11")
out += paragraph(
    f"The units add up to {total_cells:,} cells and {total_area:,.0f} µm². The "
    "top level's own glue is given below. "
    f"The tool steps took {total_seconds / 60:.0f} minutes in all, and no step "
    f"needed more than {peak_kb / 1e6:.1f} GB. The engine runs beside the other "
    "units, which run one at a time.")
composed = [unit for unit in measured if results[unit]["notes"]]
if composed:
    out += ["The composed units contain these blocks:", ""]
    out += [f"* {unit}: {', '.join(results[unit]['notes'])}" for unit in composed]
    out += [""]

out += ["Top level", "---------", ""]
if top is None:
    out += ["The top level was not timed (see Not run below).", ""]
else:
    out += paragraph(
        f"The glue of ndb_top maps to {top['cells']:,} cells ({top['flops']:,} "
        f"flops, {top['area']:,.0f} µm²) around {top['units']} units. "
        f"The worst setup slack of the whole block is {top['worst']:.0f} ps, and "
        f"the total negative slack is {top['tns']:.0f} ps. These are the ten "
        "worst setup paths of that run, named by their instance paths in "
        "ndb_top. The multipliers and adder trees are models here as in the "
        "unit runs, so their internal paths are only in the unit tables.")
    out += table(["Slack (ps)", "Start", "End"],
                 [[f"{slack:.0f}", f"``{start}``", f"``{end}``"]
                  for slack, start, end in top["paths"]],
                 "12 44 44")

out += ["Composition check", "-----------------", ""]
check_failed = False
if "fir_whole" in results and "fir_composed" in results:
    whole = results["fir_whole"]
    parts = results["fir_composed"]
    cell_error = abs(parts["cells"] - whole["cells"]) / whole["cells"]
    check_failed = (cell_error > cell_tolerance
                    or parts["worst"] > whole["worst"] + slack_tolerance_ps)
    out += paragraph(
        "One equalizer FIR (ndb_eq_fir, 16 multipliers and 4 adder trees) is "
        "mapped both whole and composed from its blocks. The composed figures "
        f"must lie within {cell_tolerance:.0%} of the whole's cells and must not "
        f"be more than {slack_tolerance_ps:.0f} ps more optimistic in slack.")
    out += table(["Mapping", "Cells", "Area (µm²)", "Worst setup slack (ps)"],
                 [["whole", f"{whole['cells']:,}", f"{whole['area']:,.0f}", f"{whole['worst']:.1f}"],
                  ["composed", f"{parts['cells']:,}", f"{parts['area']:,.0f}", f"{parts['worst']:.1f}"]],
                 "25 25 25 25")
    out += ["The check " + ("failed." if check_failed else "passed."), ""]
else:
    check_failed = True
    out += ["The check did not run.", ""]

out += ["Worst paths", "-----------", ""]
out += [
    "These are the ten worst setup paths of each unit. A path inside a block is",
    "named after the block and holds for every instance of it.",
    "",
]
for unit in measured:
    out += [unit, "~" * len(unit), ""]
    out += table(["Slack (ps)", "Start", "End"],
                 [[f"{slack:.0f}", f"``{start}``", f"``{end}``"]
                  for slack, start, end in results[unit]["paths"]],
                 "12 44 44")

out += ["Gate-level checks", "-----------------", ""]
gate_lines = []
for check in ("tb", "reset"):
    path = os.path.join(gates_build, f"{check}.result")
    if gates_build and os.path.exists(path):
        gate_lines += [line for line in read_lines(path)
                       if line.startswith(("PASS ", "FAIL "))][-1:]
gate_revision = os.path.join(gates_build, "revision")
gate_stat = os.path.join(gates_build, "netlist", "stat.txt")
if len(gate_lines) == 2:
    gate_cells = "an unknown number of"
    if os.path.exists(gate_stat):
        counts = [line.split()[-1] for line in read_lines(gate_stat)
                  if "cells" in line.lower() and line.split()[-1].isdigit()]
        if counts:
            gate_cells = f"{int(counts[0]):,}"
    made_from = (read_lines(gate_revision)[0] if os.path.exists(gate_revision)
                 else "unknown")
    out += paragraph(
        "``make gates`` maps ndb_top at the reduced size (4 elements, 1 beam) to "
        f"one flat netlist of {gate_cells} cells and RAM macros, with the same "
        "Yosys script as above, and runs two checks on it. The top testbench "
        "runs uc2_bitexact, with its phases shortened by +UC2_CLOCKS, on the "
        "netlist in Verilator, checked against the C reference model as in the "
        "RTL runs. The cell functions are taken from the Liberty views for this "
        "run. Then Icarus simulates the same netlist with the ASAP7 cell models "
        "from an unknown start, and every valid, ready, interrupt, AXI4 and APB "
        "handshake output must be known once the reset synchronizer has "
        "settled after rst_n rises. The bound checker modules are not part of "
        f"the netlist. These results were made from revision ``{made_from}``.")
    out += table(["Check", "Result"],
                 [[line.split()[1], f"``{line}``"] for line in gate_lines], "25 75")
else:
    out += paragraph(
        "There are no complete results of ``make gates`` beside this run, so "
        "this report has no gate-level results.")

out += ["Not run", "-------", ""]
not_run = [f"* {unit} is not in rtl/ndb.f." for unit in skipped]
not_run += [f"* {unit} failed in a tool step (see its logs under build/synth)."
            for unit in failed if unit != "top"]
if "top" in failed:
    not_run.append("* The top level, because a unit or a tool step failed.")
not_run += [
    "* The whole block mapped as one netlist, for the reason given above. The",
    "  top level is timed with the netlists of all units instead.",
    "* Hold and the fast corner. They are checked after clock tree synthesis in",
    "  the layout flow.",
]
out += not_run + [""]
if late:
    out += ["Timing is not met in " + ", ".join(late) + ".", ""]

with open(report, "w") as handle:
    handle.write("\n".join(out).rstrip("\n") + "\n")

status = 0
if failed or skipped:
    print("synth: not every step ran: " + " ".join(failed + skipped), file=sys.stderr)
    status = 1
if check_failed:
    print("synth: the composition check failed", file=sys.stderr)
    status = 1
if late:
    print("synth: timing not met in " + " ".join(late), file=sys.stderr)
    status = 1
sys.exit(status)

#!/usr/bin/env python3
"""Summarize the layout runs of syn/run_pnr.sh in syn/pnr_results.rst."""
import json
import os
import re
import sys

UNIT_LIST = os.path.join(os.path.dirname(os.path.abspath(__file__)), "pnr", "units.txt")
PLATFORM = "asap7"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
PATH_COUNT = 10

# Flow steps by log name, in order
STEPS = [
    ("1_2_yosys", "synthesis"),
    ("2_1_floorplan", "floorplan"),
    ("2_2_floorplan_macro", "macro placement"),
    ("2_3_floorplan_tapcell", "tap cells"),
    ("2_4_floorplan_pdn", "power grid"),
    ("3_1_place_gp_skip_io", "global placement without pins"),
    ("3_2_place_iop", "pin placement"),
    ("3_3_place_gp", "global placement"),
    ("3_4_place_resized", "resizing"),
    ("3_5_place_dp", "detailed placement"),
    ("4_1_cts", "clock tree synthesis"),
    ("5_1_grt", "global routing"),
    ("5_2_route", "detailed routing"),
    ("5_3_fillcell", "fill cells"),
    ("6_1_merge", "GDS merge"),
    ("6_report", "final report"),
]


class Missing(Exception):
    pass


def read_text(path):
    if not os.path.isfile(path):
        raise Missing(f"missing {path}")
    with open(path) as handle:
        return handle.read()


def metric(path, key):
    metrics = json.loads(read_text(path))
    if key not in metrics:
        raise Missing(f"no {key} in {path}")
    return metrics[key]


def last_step(log_dir):
    reached = "not started"
    for stem, name in STEPS:
        if os.path.isfile(os.path.join(log_dir, stem + ".log")) or os.path.isfile(
            os.path.join(log_dir, stem + ".tmp.log")
        ):
            reached = name
    return reached


def corner_paths(path):
    paths = {(corner, check): [] for corner in CORNERS for check in CHECKS}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        fields = line.split()
        if len(fields) != 5 or (fields[0], fields[1]) not in paths:
            raise Missing(f"{path} line {number} not understood: {line!r}")
        paths[(fields[0], fields[1])].append((float(fields[2]), fields[3], fields[4]))
    for key, found in paths.items():
        if not found:
            raise Missing(f"no {key[1]} paths at {key[0]} in {path}")
    return paths


def unrouted_count(path):
    lines = read_text(path).splitlines()
    fields = lines[0].split() if lines else []
    if len(fields) != 2 or fields[0] != "unrouted":
        raise Missing(f"no unrouted count in {path}")
    count = int(fields[1])
    if len(lines) != count + 1:
        raise Missing(f"{path} lists {len(lines) - 1} nets, expected {count}")
    return count


def synth_problems(reports):
    check_file = os.path.join(reports, "synth_check.txt")
    found = re.search(r"Found and reported (\d+) problems", read_text(check_file))
    if not found:
        raise Missing(f"no problem count in {check_file}")
    latches = 0
    for line in read_text(os.path.join(reports, "synth_stat.txt")).splitlines():
        cell = re.match(r"\s*(\d+)\s+\S+\s+D[HL]Lx\w+$", line)
        if cell:
            latches += int(cell.group(1))
    return int(found.group(1)), latches


def unit_figures(directory, unit):
    flow = os.path.join(directory, "flow")
    logs = os.path.join(flow, "logs", PLATFORM, unit, "base")
    reports = os.path.join(flow, "reports", PLATFORM, unit, "base")
    final = os.path.join(logs, "6_report.json")
    routed = os.path.join(logs, "5_2_route.json")
    figures = {
        "cells": metric(final, "finish__design__instance__count__stdcell"),
        "area": metric(final, "finish__design__instance__area"),
        "macros": metric(final, "finish__design__instance__count__macros"),
        "utilization": metric(os.path.join(logs, "2_1_floorplan.json"),
                              "floorplan__design__instance__utilization"),
        "drc": metric(routed, "detailedroute__route__drc_errors"),
        "unrouted": unrouted_count(os.path.join(reports, "6_unrouted.rpt")),
        "paths": corner_paths(os.path.join(reports, "6_corner_paths.rpt")),
    }
    figures["check"], figures["latches"] = synth_problems(reports)
    figures["worst"] = {key: paths[0][0] for key, paths in figures["paths"].items()}
    return figures


def unit_list():
    units = []
    for line in read_text(UNIT_LIST).splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if len(fields) != 3:
            raise Missing(f"{UNIT_LIST} line not understood: {line!r}")
        units.append((fields[0], fields[1].replace("=", " ").replace(",", " ").split()))
    return units


def table(header, body, widths):
    lines = [".. list-table::", "   :header-rows: 1", f"   :widths: {widths}", ""]
    for row in [header] + body:
        lines.append(f"   * - {row[0]}")
        lines.extend(f"     - {cell}" for cell in row[1:])
    return lines + [""]


def main():
    build, report = sys.argv[1:]

    sizes = []
    finished = []
    unfinished = []
    for unit, listed_params in unit_list():
        directory = os.path.join(build, unit)
        if not os.path.isdir(directory):
            pairs = ", ".join(f"{name}={value}" for name, value in zip(listed_params[::2], listed_params[1::2]))
            sizes.append([unit, f"``ndb_pnr_{unit}``", pairs, "not run"])
            unfinished.append((unit, "not run"))
            continue
        params = read_text(os.path.join(directory, "params.txt")).split()
        pairs = ", ".join(f"{name}={value}" for name, value in zip(params[::2], params[1::2]))
        revision = read_text(os.path.join(directory, "revision")).strip()
        sizes.append([unit, f"``ndb_pnr_{unit}``", pairs, f"``{revision}``"])
        status_file = os.path.join(directory, "status")
        logs = os.path.join(directory, "flow", "logs", PLATFORM, unit, "base")
        if not os.path.isfile(status_file):
            unfinished.append((unit, f"no exit status, last step reached: {last_step(logs)}"))
            continue
        status = read_text(status_file).strip()
        if status != "0":
            unfinished.append((unit, f"flow stopped with status {status} in {last_step(logs)}"))
            continue
        figures = unit_figures(directory, unit)
        figures["minutes"] = int(read_text(os.path.join(directory, "wall_seconds"))) / 60
        finished.append((unit, figures))

    out = ["Layout results", "==============", ""]
    out += [
        "This file is generated by ``make pnr`` (syn/run_pnr.sh, then",
        "syn/pnr_report.py) and is not edited by hand. Each unit's run names the",
        "revision it was laid out from.",
        "",
        "Each unit is laid out on its own with the OpenROAD flow for ASAP7, at the",
        "reduced size below, against the 2.713 ns clock of syn/pnr/ndb_pnr.sdc.",
        "Setup and hold are checked at the slow (WC) and fast (BC) corners on the",
        "routed design, with parasitics extracted by the flow.",
        "",
        "Sizes",
        "-----",
        "",
        "The sizes are set in syn/pnr/units.txt. The top of each run is a thin",
        "wrapper (syn/pnr/ndb_pnr_wrap.sv) around the unit. It instantiates the",
        "unit's interfaces with the reduced parameters, as ndb_top does, and",
        "brings their signals out as plain ports, so the die edge holds only the",
        "port bits of the reduced unit. The wrapper adds no logic.",
        "",
    ]
    out += table(["Unit", "Top module", "Parameters", "Revision"], sizes, "18 26 36 20")

    out += ["Results", "-------", ""]
    body = []
    for unit, figures in finished:
        worst = figures["worst"]
        body.append(
            [unit, f"{figures['cells']:,}", f"{figures['area']:,.0f}", str(figures["macros"]),
             f"{100 * figures['utilization']:.0f}"]
            + [f"{worst[(corner, check)]:.0f}" for corner in CORNERS for check in CHECKS]
            + [str(figures["drc"]), str(figures["unrouted"]), f"{figures['minutes']:.0f}"]
        )
    out += table(
        ["Unit", "Cells", "Area (µm²)", "RAM macros", "Utilization (%)",
         "WC setup (ps)", "WC hold (ps)",
         "BC setup (ps)", "BC hold (ps)", "DRC", "Unrouted nets", "Wall time (min)"],
        body,
        "11 8 9 7 8 8 8 8 8 7 8 10",
    )
    out += [
        "Cells are the standard cells of the final database, with tap cells and",
        "the flow's buffers but without fill cells. Area includes the RAM macros.",
        "Utilization is that of the core after floorplan. A unit with many port",
        "bits is given a larger die, so that its edge has room for every pin.",
        "Slack is the worst over every endpoint, DRC is the detailed router's",
        "count of violations, and a net is unrouted when it has two or more pins",
        "and no wire. The target for every unit is no negative slack at either",
        "corner, no DRC violation and no unrouted net.",
        "",
        "The platform's fast library describes some arcs of the XOR, XNOR and half",
        "adder cells differently from the slow library, and OpenSTA warns that it",
        "cannot match them (STA-1111). Some BC delays through these cells may then",
        "come from the slow library, so BC hold slack on such paths can be",
        "optimistic.",
        "",
    ]

    missed = []
    for unit, figures in finished:
        failing = []
        for corner in CORNERS:
            for check in CHECKS:
                for slack, start, end in figures["paths"][(corner, check)]:
                    if slack < 0:
                        failing.append([f"{corner} {check}", f"{slack:.0f}", f"``{start}``", f"``{end}``"])
        if failing or figures["drc"] or figures["unrouted"] or figures["check"] or figures["latches"]:
            missed.append((unit, failing[:PATH_COUNT * 4], figures))

    if missed:
        out += ["Targets missed", "--------------", ""]
        for unit, failing, figures in missed:
            out += [unit, "~" * len(unit), ""]
            if figures["drc"] or figures["unrouted"]:
                out += [f"The router left {figures['drc']} DRC violations and "
                        f"{figures['unrouted']} unrouted nets.", ""]
            if figures["check"] or figures["latches"]:
                out += [f"Synthesis reported {figures['check']} problems (Yosys check, such as "
                        f"combinational loops) and mapped {figures['latches']} latches.", ""]
            if failing:
                out += table(["Check", "Slack (ps)", "Start", "End"], failing, "14 10 38 38")

    out += ["Not finished", "------------", ""]
    if unfinished:
        out += [f"* {unit}: {reason}." for unit, reason in unfinished]
    else:
        out += ["Every unit finished."]
    out += [""]

    with open(report, "w") as handle:
        handle.write("\n".join(out).rstrip("\n") + "\n")

    status = 0
    if unfinished:
        print("pnr: not finished: " + " ".join(unit for unit, _ in unfinished), file=sys.stderr)
        status = 1
    if missed:
        print("pnr: targets missed in " + " ".join(unit for unit, _, _ in missed), file=sys.stderr)
        status = 1
    return status


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Missing as error:
        print(f"pnr_report: {error}", file=sys.stderr)
        sys.exit(1)

#!/usr/bin/env bash
# Full-size synthesis and slow-corner timing, unit by unit (make synth)
set -euo pipefail

export TMPDIR=/tmp
cd "$(dirname "$0")/.."

: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"

BUILD=${SYNTH_BUILD:-build/synth}
FILELIST=rtl/ndb.f
REPORT=syn/results.rst
PLATFORM=$FLOW_HOME/platforms/asap7
NLDM=$PLATFORM/lib/NLDM
PERIOD_PS=2713

# Smallest first, so a broken flow shows up early
UNITS=(beam_out schedule regs ingest weight_bank snapshot capture covariance engine equalizer combiner)

# Repeated blocks, mapped once per unit and timed there as models
BLOCKS=(ndb_cmac ndb_adder_tree)

mkdir -p "$BUILD/lib"
BUILD=$(realpath "$BUILD")

# Slow-corner RVT libraries, unpacked once
CELL_LIBS=()
for group in AO INVBUF OA SIMPLE; do
  packed=$(ls "$NLDM"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz | head -n 1)
  unpacked=$BUILD/lib/asap7sc7p5t_${group}_RVT_SS.lib
  [[ -s $unpacked ]] || zcat "$packed" > "$unpacked"
  CELL_LIBS+=("$unpacked")
done
DFF_LIB=$NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
MACRO_LIB=$NLDM/fakeram7_256x256.lib
CELL_LIBS+=("$DFF_LIB")
for lib in "${CELL_LIBS[@]}" "$MACRO_LIB"; do
  [[ -s $lib ]] || { echo "synth: missing Liberty file $lib" >&2; exit 1; }
done

# One tool run, with its log, wall time and peak memory kept
run_step() {
  local dir=$1 label=$2
  shift 2
  mkdir -p "$dir"
  /usr/bin/time -f '%e %M' -o "$dir/$label.time" "$@" > "$dir/$label.log" 2>&1
}

synth() {
  local dir=$1 top=$2 params=$3 blackboxes=$4
  run_step "$dir" synth env \
    SYNTH_TOP="$top" \
    SYNTH_FILELIST="$FILELIST" \
    SYNTH_PARAMS="$params" \
    SYNTH_OUT="$dir" \
    SYNTH_CELL_LIBS="${CELL_LIBS[*]}" \
    SYNTH_DFF_LIB="$DFF_LIB" \
    SYNTH_MACRO_LIBS="$MACRO_LIB" \
    SYNTH_PERIOD_PS="$PERIOD_PS" \
    SYNTH_EXTRA_MAP="$FLOW_HOME/platforms/common/lcu_kogge_stone.v" \
    SYNTH_BLACKBOXES="$blackboxes" \
    yosys -q -l "$dir/yosys.log" -c syn/synth.tcl
}

sta() {
  local dir=$1 top=$2 models=$3 model=$4
  mkdir -p "$dir/sta"
  run_step "$dir" sta env \
    STA_TOP="$top" \
    STA_NETLIST="$dir/netlist.v" \
    STA_LIBS="${CELL_LIBS[*]} $MACRO_LIB" \
    STA_MODELS="$models" \
    STA_MODEL="$model" \
    STA_SDC=syn/ndb.sdc \
    STA_OUT="$dir/sta" \
    sta -no_init -no_splash -exit syn/sta.tcl
}

# Port lists of a block, as the unit sees it and as mapped on its own
port_list() {
  sed -n 's/^ *wire \(width [0-9]* \)\{0,1\}\(input\|output\|inout\) [0-9]* \(.*\)$/\1\2 \3/p' "$1" | sort
}

# A unit, its blocks first mapped and modelled on their own
run_unit() {
  local name=$1 module=$2 blackboxes=$3
  local dir=$BUILD/$name
  rm -rf "$dir"
  mkdir -p "$dir"

  echo "synth: $name"
  synth "$dir" "$module" "" "$blackboxes" || return 1

  local models=()
  local block params
  while read -r block params; do
    local block_dir=$dir/$block
    echo "synth: $name, block $block"
    synth "$block_dir" "$block" "$params" "" || return 1
    port_list "$dir/ports_$block.txt" > "$block_dir/ports_instance.txt"
    port_list "$block_dir/ports.txt" > "$block_dir/ports_mapped.txt"
    if [[ ! -s $block_dir/ports_instance.txt ]] ||
      ! cmp -s "$block_dir/ports_instance.txt" "$block_dir/ports_mapped.txt"; then
      echo "synth: $block ports differ from its instances in $module" >&2
      return 1
    fi
    sta "$block_dir" "$block" "" "$block_dir/model.lib" || return 1
    models+=("$block_dir/model.lib")
  done < "$dir/blackboxes.txt"

  echo "sta: $name"
  sta "$dir" "$module" "${models[*]}" "" || return 1
}

failed=()
skipped=()
for unit in "${UNITS[@]}"; do
  if ! grep -q "/ndb_$unit\.sv$" "$FILELIST"; then
    skipped+=("$unit")
    rm -rf "${BUILD:?}/$unit"
    continue
  fi
  run_unit "$unit" "ndb_$unit" "${BLOCKS[*]}" || failed+=("$unit")
done

# Composition check
# One equalizer FIR is mapped both whole and composed from its blocks, so
# the composed figures of the large units can be compared with a measured
# whole.
for name in fir_whole fir_composed; do
  blackboxes=""
  [[ $name == fir_composed ]] && blackboxes="${BLOCKS[*]}"
  run_unit "$name" ndb_eq_fir "$blackboxes" || failed+=("$name")
done

# Report
python3 - "$BUILD" "$REPORT" "${UNITS[*]}" "${skipped[*]}" "${failed[*]}" \
  "$(git describe --always --dirty 2>/dev/null || echo unknown)" <<'PYTHON'
import json
import os
import sys
import textwrap

build, report, units, skipped, failed, revision = sys.argv[1:7]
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
                fields = read_lines(os.path.join(root, name))[-1].split()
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


def paragraph(text):
    return textwrap.fill(text, 76).split("\n") + [""]


def table(header, body, widths):
    lines = [".. list-table::", "   :header-rows: 1", f"   :widths: {widths}", ""]
    for row in [header] + body:
        lines.append(f"   * - {row[0]}")
        lines.extend(f"     - {cell}" for cell in row[1:])
    return lines + [""]


out = ["Synthesis results", "=================", ""]
out += [
    "This file is written by ``make synth`` (syn/run_synth.sh) and is not edited",
    f"by hand. It was produced from revision ``{revision}``.",
    "",
    "Every unit of Narmada-DBF is synthesized on its own at full size (16",
    "elements, 4 beams) with Yosys for the ASAP7 RVT cells, and timed with",
    "OpenSTA on the slow-corner (SS) Liberty against the 2.713 ns clock of",
    "syn/ndb.sdc. We do not synthesize the whole block in one run. Yosys gives",
    "every instance a module of its own, so the whole would be mapped as one",
    "netlist of several million cells, which does not fit the build machine.",
    "",
    "Inside a unit, the complex multiplier (ndb_cmac) and the adder tree",
    "(ndb_adder_tree) are mapped once, at the widths the unit uses. Their",
    "instances are then timed as timing models extracted from that netlist, and",
    "their register-to-register paths are taken from the block's own timing run.",
    "A unit's cell count is therefore composed. It is the unit's own cells plus,",
    "for each block, the number of instances times the block's cells.",
    "",
    "Unit ports get the port budgets of syn/ndb.sdc (30% of the cycle on each",
    "side), so a path between two units is checked as two budgets. Reset nets",
    "are not timed, because they stay unbuffered until placement. Clocks are",
    "ideal and there is no wire load.",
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
    "top level's own logic (reset synchronizer, beam drain) is not included. "
    f"The run took {total_seconds / 60:.0f} minutes with one tool running at a "
    f"time, and no step needed more than {peak_kb / 1e6:.1f} GB.")
composed = [unit for unit in measured if results[unit]["notes"]]
if composed:
    out += ["The composed units contain these blocks:", ""]
    out += [f"* {unit}: {', '.join(results[unit]['notes'])}" for unit in composed]
    out += [""]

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

out += ["Not run", "-------", ""]
not_run = [f"* {unit} is not in rtl/ndb.f." for unit in skipped]
not_run += [f"* {unit} failed in a tool step (see its logs under build/synth)."
            for unit in failed]
not_run += [
    "* The whole block in one run, for the reason given above.",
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
    print("synth: not every unit ran: " + " ".join(failed + skipped), file=sys.stderr)
    status = 1
if check_failed:
    print("synth: the composition check failed", file=sys.stderr)
    status = 1
if late:
    print("synth: timing not met in " + " ".join(late), file=sys.stderr)
    status = 1
sys.exit(status)
PYTHON

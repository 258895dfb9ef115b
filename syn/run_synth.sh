#!/usr/bin/env bash
# Full-size synthesis and slow-corner timing, unit by unit (make synth)
set -euo pipefail

export TMPDIR=/tmp
cd "$(dirname "$0")/.."

: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"

BUILD=${SYNTH_BUILD:-build/synth}
FILELIST=rtl/ndb.f
REPORT=${SYNTH_REPORT:-syn/results.rst}

# Top parameters, empty for the full size
TOP_PARAMS=${SYNTH_TOP_PARAMS:-}

# With SYNTH_TOP_ONLY=1 the top level is mapped and timed again on the units
# of an earlier run in the same build directory
TOP_ONLY=${SYNTH_TOP_ONLY:-0}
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
  local dir=$1 top=$2 params=$3 blackboxes=$4 input=${5:-}
  run_step "$dir" synth env \
    SYNTH_TOP="$top" \
    SYNTH_INPUT="$input" \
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
  local dir=$1 top=$2 models=$3 model=$4 unit_model=${5:-}
  mkdir -p "$dir/sta"
  run_step "$dir" sta env \
    STA_TOP="$top" \
    STA_NETLIST="$dir/netlist.v" \
    STA_LIBS="${CELL_LIBS[*]} $MACRO_LIB" \
    STA_MODELS="$models" \
    STA_MODEL="$model" \
    STA_UNIT_MODEL="$unit_model" \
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
  local name=$1 module=$2 blackboxes=$3 input=${4:-} unit_model=${5:-}
  local dir=$BUILD/$name
  rm -rf "$dir"
  mkdir -p "$dir"

  echo "synth: $name"
  synth "$dir" "$module" "" "$blackboxes" "$input" || return 1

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
  sta "$dir" "$module" "${models[*]}" "" "$unit_model" || return 1
}

# Units as the top elaborates them, and the top with units as black boxes
SPLIT=$BUILD/split
if [[ $TOP_ONLY == 1 ]]; then
  [[ -s $SPLIT/top.il ]] || { echo "synth: no earlier run in $BUILD" >&2; exit 1; }
else
  rm -rf "$SPLIT"
fi
echo "split: ndb_top ${TOP_PARAMS}"
if [[ $TOP_ONLY != 1 ]] && ! run_step "$SPLIT" split env \
  SPLIT_FILELIST="$FILELIST" \
  SPLIT_PARAMS="$TOP_PARAMS" \
  SPLIT_OUT="$SPLIT" \
  SPLIT_MACRO_LIBS="$MACRO_LIB" \
  SPLIT_UNITS="${UNITS[*]}" \
  SPLIT_BLOCKS="${BLOCKS[*]}" \
  yosys -q -l "$SPLIT/yosys.log" -c syn/split.tcl; then
  echo "synth: splitting ndb_top failed, see $SPLIT/split.log" >&2
  exit 1
fi

failed=()
skipped=()
for unit in "${UNITS[@]}"; do
  if ! grep -q "/ndb_$unit\.sv$" "$FILELIST"; then
    skipped+=("$unit")
    rm -rf "${BUILD:?}/$unit"
    continue
  fi
  if [[ $TOP_ONLY == 1 ]]; then
    [[ -s $BUILD/$unit/unit_model.lib && -s $BUILD/$unit/sta/summary.txt ]] ||
      failed+=("$unit")
    continue
  fi
  run_unit "$unit" "ndb_$unit" "${BLOCKS[*]}" "$SPLIT/$unit.il" \
    "$BUILD/$unit/unit_model.lib" || failed+=("$unit")
done

# Top level
# The top's glue is mapped with every unit as a black box and timed with the
# units' models, which covers every path between units and through the glue.
TOP_DIR=$BUILD/top
rm -rf "$TOP_DIR"
unit_models=()
for unit in "${UNITS[@]}"; do
  unit_models+=("$BUILD/$unit/unit_model.lib")
done
echo "synth: top"
if (( ${#failed[@]} + ${#skipped[@]} > 0 )); then
  echo "synth: top not timed, because not every unit has a model" >&2
  failed+=(top)
elif ! synth "$TOP_DIR" ndb_top "" "" "$SPLIT/top.il" ||
  ! sta "$TOP_DIR" ndb_top "${unit_models[*]}" ""; then
  failed+=(top)
fi

# Composition check
# One equalizer FIR is mapped both whole and composed from its blocks, so
# the composed figures of the large units can be compared with a measured
# whole.
for name in fir_whole fir_composed; do
  blackboxes=""
  [[ $name == fir_composed ]] && blackboxes="${BLOCKS[*]}"
  if [[ $TOP_ONLY == 1 ]]; then
    [[ -s $BUILD/$name/sta/summary.txt ]] || failed+=("$name")
    continue
  fi
  run_unit "$name" ndb_eq_fir "$blackboxes" || failed+=("$name")
done

# Report
python3 - "$BUILD" "$REPORT" "${UNITS[*]}" "${skipped[*]}" "${failed[*]}" \
  "${SYNTH_REVISION:-$(git describe --always --dirty 2>/dev/null || echo unknown)}" \
  "$TOP_PARAMS" <<'PYTHON'
import json
import os
import sys
import textwrap

build, report, units, skipped, failed, revision, top_params = sys.argv[1:8]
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

# Top level, its glue mapped and every path timed through the unit models
top = None
if "top" not in failed:
    top_dir = os.path.join(build, "top")
    stat = json.load(open(os.path.join(top_dir, "stat.json")))["design"]
    glue_cells = 0
    glue_flops = 0
    unit_instances = 0
    for cell_type, count in stat["num_cells_by_type"].items():
        name = cell_type.lstrip("\\")
        if name.startswith("ndb_"):
            unit_instances += count
        else:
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


out = ["Synthesis results", "=================", ""]
out += [
    "This file is written by ``make synth`` (syn/run_synth.sh) and is not edited",
    f"by hand. It was produced from revision ``{revision}``.",
    "",
]
if top_params:
    out += paragraph(f"This run used the top parameters {top_params} instead "
                     "of the full size stated below.")
out += [
    "Every unit of Narmada-DBF is synthesized on its own at full size (16",
    "elements, 4 beams) with Yosys for the ASAP7 RVT cells, and timed with",
    "OpenSTA on the slow-corner (SS) Liberty against the 2.713 ns clock of",
    "syn/ndb.sdc. We do not synthesize the whole block in one run. Yosys gives",
    "every instance a module of its own, so the whole would be mapped as one",
    "netlist of several million cells, which does not fit the build machine.",
    "",
    "The units are taken from one elaboration of ndb_top (syn/split.tcl), so",
    "each is built with exactly the parameters and port widths of its instance.",
    "Each unit's timing run also writes a timing model of the unit. The top",
    "level's own glue (reset synchronizer, beam drain, capture soft-reset hold,",
    "AXI4 handshake gating) is then mapped with every unit as a black box and",
    "timed with the units' models. This times every path that leaves a unit,",
    "whether it ends in another unit, in the glue or at a port of the block.",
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
    "block. Reset nets are not timed, because they stay unbuffered until",
    "placement. Clocks are ideal and there is no wire load.",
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
    f"The run took {total_seconds / 60:.0f} minutes with one tool running at a "
    f"time, and no step needed more than {peak_kb / 1e6:.1f} GB.")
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
        f"flops, {top['area']:,.0f} µm²) around {top['units']} unit models. "
        f"Its worst setup slack is {top['worst']:.0f} ps, and the total "
        f"negative slack is {top['tns']:.0f} ps. These are the ten worst "
        "setup paths of the top-level timing. A pin of a unit is named after "
        "its instance, and a path through a unit is the unit's port-to-port "
        "arc from its model.")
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

out += ["Not run", "-------", ""]
not_run = [f"* {unit} is not in rtl/ndb.f." for unit in skipped]
not_run += [f"* {unit} failed in a tool step (see its logs under build/synth)."
            for unit in failed if unit != "top"]
if "top" in failed:
    not_run.append("* The top level, because a unit or a tool step failed.")
not_run += [
    "* The whole block mapped as one netlist, for the reason given above. The",
    "  top level is timed through the unit models instead.",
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
PYTHON

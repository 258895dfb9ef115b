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

# One tool run, timed, with its log and exit status kept
run_step() {
  local dir=$1 label=$2
  shift 2
  mkdir -p "$dir"
  local status=0
  /usr/bin/time -f '%e %M' -o "$dir/$label.time" "$@" > "$dir/$label.log" 2>&1 || status=$?
  echo "$status" > "$dir/$label.status"
  return "$status"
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
  local unit=$1
  local module=ndb_$unit
  local dir=$BUILD/$unit
  rm -rf "$dir"
  mkdir -p "$dir"

  echo "synth: $unit"
  synth "$dir" "$module" "" "${BLOCKS[*]}" || return 1

  local models=()
  local block params
  while read -r block params; do
    local block_dir=$dir/$block
    echo "synth: $unit, block $block"
    synth "$block_dir" "$block" "$params" "" || return 1
    if ! diff <(port_list "$dir/ports_$block.txt") <(port_list "$block_dir/ports.txt") \
      > "$block_dir/port_diff.txt"; then
      echo "synth: $block ports differ from its instances in $module" >&2
      return 1
    fi
    sta "$block_dir" "$block" "" "$block_dir/model.lib" || return 1
    models+=("$block_dir/model.lib")
  done < "$dir/blackboxes.txt"

  echo "sta: $unit"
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
  run_unit "$unit" || failed+=("$unit")
done

# Report
python3 - "$BUILD" "$REPORT" "${UNITS[*]}" "${skipped[*]}" "${failed[*]}" \
  "$(git describe --always --dirty 2>/dev/null || echo unknown)" <<'PYTHON'
import json
import os
import sys

build, report, units, skipped, failed, revision = sys.argv[1:7]
units = units.split()
skipped = skipped.split()
failed = failed.split()
path_count = 10


def read_lines(path):
    with open(path) as handle:
        return [line.rstrip("\n") for line in handle]


def step_cost(directory):
    seconds = 0.0
    peak_kb = 0
    for root, _, files in os.walk(directory):
        for name in files:
            if name.endswith(".time"):
                fields = read_lines(os.path.join(root, name))[-1].split()
                seconds += float(fields[0])
                peak_kb = max(peak_kb, int(fields[1]))
    return seconds, peak_kb


def cell_count(stat_file, blocks):
    design = json.load(open(stat_file))["design"]
    by_type = design["num_cells_by_type"]
    cells = 0
    flops = 0
    macros = 0
    area = design["area"]
    for cell_type, count in by_type.items():
        name = cell_type.lstrip("\\")
        if name in blocks:
            block_cells, block_flops, _, block_area = blocks[name]
            cells += count * block_cells
            flops += count * block_flops
            area += count * block_area
        else:
            cells += count
            if name.startswith("DFF"):
                flops += count
            if name.startswith("fakeram"):
                macros += count
    return cells, flops, macros, area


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


rows = []
details = []
problems = []
for unit in units:
    if unit in skipped:
        continue
    directory = os.path.join(build, unit)
    seconds, peak_kb = step_cost(directory)
    if unit in failed:
        rows.append((unit, None, seconds, peak_kb))
        continue
    blocks = {}
    block_notes = []
    paths = []
    for line in read_lines(os.path.join(directory, "blackboxes.txt")):
        name = line.split()[0]
        block_dir = os.path.join(directory, name)
        cells, flops, _, area = cell_count(os.path.join(block_dir, "stat.json"), {})
        blocks[name] = (cells, flops, 0, area)
        _, block_paths = summary(os.path.join(block_dir, "sta", "summary.txt"))
        for slack, start, end in block_paths:
            paths.append((slack, f"{name}: {start}", f"{name}: {end}"))
    stat_file = os.path.join(directory, "stat.json")
    by_type = json.load(open(stat_file))["design"]["num_cells_by_type"]
    for name, (cells, _, _, _) in blocks.items():
        count = by_type.get(name, by_type.get("\\" + name, 0))
        block_notes.append(f"{count} × {name} ({cells:,} cells)")
    cells, flops, macros, area = cell_count(stat_file, blocks)
    figures, unit_paths = summary(os.path.join(directory, "sta", "summary.txt"))
    paths += unit_paths
    paths.sort(key=lambda path: path[0])
    worst = min(path[0] for path in paths)
    failing = [path for path in paths if path[0] < 0]
    if failing:
        problems.append(unit)
    rows.append((unit, (cells, flops, macros, area, worst, block_notes), seconds, peak_kb))
    details.append((unit, paths[:path_count]))

total_seconds = sum(row[2] for row in rows)
peak_kb = max([row[3] for row in rows] or [0])
measured = [row for row in rows if row[1] is not None]
total_cells = sum(row[1][0] for row in measured)
total_area = sum(row[1][3] for row in measured)


def table(header, body, widths):
    lines = [".. list-table::", "   :header-rows: 1", f"   :widths: {widths}", ""]
    for row in [header] + body:
        lines.append(f"   * - {row[0]}")
        lines.extend(f"     - {cell}" for cell in row[1:])
    return lines + [""]


out = []
out += ["Synthesis results", "=================", ""]
out += [
    "This file is written by ``make synth`` (syn/run_synth.sh) and is not edited",
    "by hand. It was produced from revision ``" + revision + "``.",
    "",
    "Every unit of Narmada-DBF is synthesized on its own at full size (16",
    "elements, 4 beams) with Yosys for the ASAP7 RVT cells and timed with OpenSTA",
    "at the slow corner (SS Liberty) against the 2.713 ns clock of syn/ndb.sdc.",
    "The whole block is not synthesized in one run, because the front end gives",
    "every instance its own module and the whole, at the size below, does not",
    "fit the build machine's memory. The units are listed under their instance",
    "names, and the figures leave out the top level's own glue (reset",
    "synchronizer and beam drain logic).",
    "",
    "Within a unit, the complex multiplier (ndb_cmac) and the adder tree",
    "(ndb_adder_tree) are mapped once, at the unit's full widths, and their",
    "instances are timed as models extracted from that netlist. So a unit's cell",
    "count is composed: the unit's own cells plus the number of instances times",
    "the block's cells. The block's internal register paths come from its own",
    "timing run and count for the unit's worst slack like any other path.",
    "",
    "Unit ports carry the port budgets of syn/ndb.sdc (30% of the cycle each",
    "side), so paths between units are checked as budgets. Reset nets are not",
    "timed, because they are unbuffered before placement.",
    "",
    "Results",
    "-------",
    "",
]
body = []
for unit, figures, seconds, unit_peak in rows:
    if figures is None:
        body.append([unit, "failed", "", "", "", "", f"{seconds / 60:.1f}", f"{unit_peak / 1e6:.1f}"])
        continue
    cells, flops, macros, area, worst, _ = figures
    body.append([unit, f"{cells:,}", f"{flops:,}", str(macros), f"{area:,.0f}",
                 f"{worst:.0f}", f"{seconds / 60:.1f}", f"{unit_peak / 1e6:.1f}"])
out += table(["Unit", "Cells", "Flops", "RAM macros", "Area (µm²)",
              "Worst setup slack (ps)", "Wall time (min)", "Peak memory (GB)"],
             body, "16 14 12 10 12 14 11 11")
out += [
    f"The measured units add up to {total_cells:,} cells and {total_area:,.0f} µm².",
    f"The whole run took {total_seconds / 60:.0f} minutes, one tool at a time, and",
    f"no step needed more than {peak_kb / 1e6:.1f} GB.",
    "",
]
composed = [(row[0], row[1][5]) for row in measured if row[1][5]]
if composed:
    out += ["The composed units contain these blocks:", ""]
    out += [f"* {unit}: {', '.join(notes)}" for unit, notes in composed]
    out += [""]

out += ["Worst paths", "-----------", ""]
out += [
    "The ten worst setup paths of each unit. A path inside a block is named",
    "after the block and holds for every instance of it.",
    "",
]
for unit, paths in details:
    out += [unit, "~" * len(unit), ""]
    out += table(["Slack (ps)", "Start", "End"],
                 [[f"{slack:.0f}", f"``{start}``", f"``{end}``"] for slack, start, end in paths],
                 "12 44 44")

out += ["Not run", "-------", ""]
not_run = []
for unit in skipped:
    not_run.append(f"* {unit}: not in rtl/ndb.f.")
for unit in failed:
    not_run.append(f"* {unit}: a tool step failed, see {build}/{unit}.")
if not not_run:
    not_run.append("Every unit ran.")
out += not_run + [""]
out += [
    "Hold is not part of this report. It is checked after clock tree synthesis",
    "in the layout flow.",
    "",
]
if problems:
    out += ["Timing is not met in: " + ", ".join(problems) + ".", ""]

with open(report, "w") as handle:
    handle.write("\n".join(out).rstrip("\n") + "\n")

status = 0
if failed or skipped:
    print("synth: not every unit ran: " + " ".join(failed + skipped), file=sys.stderr)
    status = 1
if problems:
    print("synth: timing not met in " + " ".join(problems), file=sys.stderr)
    status = 1
sys.exit(status)
PYTHON

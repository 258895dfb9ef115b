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
# of an earlier run in the same build directory. With SYNTH_RESUME=1 the
# split and every unit that finished in an earlier run are kept.
TOP_ONLY=${SYNTH_TOP_ONLY:-0}
RESUME=${SYNTH_RESUME:-0}

# With SYNTH_ONLY_UNITS set, only those units are run, and every other unit
# must have finished in an earlier run
read -r -a ONLY_UNITS <<< "${SYNTH_ONLY_UNITS:-}"
PLATFORM=$FLOW_HOME/platforms/asap7
NLDM=$PLATFORM/lib/NLDM
PERIOD_PS=2712

# Smallest first, so a broken flow shows up early
UNITS=(beam_out schedule regs ingest weight_bank snapshot cascade capture covariance engine equalizer combiner)

# The engine needs about 5 GB and most of the run's time, so it runs in the
# background beside the other units, which run one after another. A reduced
# build may put more units there (SYNTH_BACKGROUND_UNITS).
read -r -a BACKGROUND_UNITS <<< "${SYNTH_BACKGROUND_UNITS:-engine}"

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
MACRO_LIB="$NLDM/fakeram7_256x256.lib $NLDM/fakeregfile_128x64.lib"
CELL_LIBS+=("$DFF_LIB")
for lib in "${CELL_LIBS[@]}" $MACRO_LIB; do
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
  local dir=$1 top=$2 models=$3 model=$4 netlists=${5:-$1/netlist.v}
  mkdir -p "$dir/sta"
  run_step "$dir" sta env \
    STA_TOP="$top" \
    STA_NETLIST="$netlists" \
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
  local name=$1 module=$2 blackboxes=$3 input=${4:-}
  local dir=$BUILD/$name
  rm -rf "$dir"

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
  sta "$dir" "$module" "${models[*]}" "" || return 1
  top_copies "$name"
}

# Copies for the top level, where the blocks of different units, mapped at
# different widths, must not share a cell name
top_copies() {
  local name=$1
  local dir=$BUILD/$name
  local renames=()
  local block params
  while read -r block params; do
    renames+=(-e "s/\\b$block\\b/${block}_$name/g")
    sed -e "s/\\b$block\\b/${block}_$name/g" "$dir/$block/model.lib" \
      > "$dir/$block/top_model.lib"
  done < "$dir/blackboxes.txt"
  sed -e '' "${renames[@]}" "$dir/netlist.v" > "$dir/top_netlist.v"
}

# Units as the top elaborates them, and the top with units as black boxes
SPLIT=$BUILD/split
keep_split=0
if [[ $TOP_ONLY == 1 ]]; then
  [[ -s $SPLIT/top.il ]] || { echo "synth: no earlier run in $BUILD" >&2; exit 1; }
  keep_split=1
elif [[ $RESUME == 1 && -s $SPLIT/top.il ]]; then
  keep_split=1
else
  rm -rf "$SPLIT"
fi
echo "split: ndb_top ${TOP_PARAMS}"
if [[ $keep_split != 1 ]] && ! run_step "$SPLIT" split env \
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

selected() {
  (( ${#ONLY_UNITS[@]} == 0 )) || [[ " ${ONLY_UNITS[*]} " == *" $1 "* ]]
}

unit_done() {
  [[ -s $BUILD/$1/netlist.v && -s $BUILD/$1/sta/hold_paths.txt ]] || return 1
  [[ -s $BUILD/$1/top_netlist.v ]] || top_copies "$1"
}

failed=()
skipped=()
kept=()
background_pids=()
background_names=()
order=("${BACKGROUND_UNITS[@]}")
for unit in "${UNITS[@]}"; do
  [[ " ${BACKGROUND_UNITS[*]} " == *" $unit "* ]] || order+=("$unit")
done
for unit in "${order[@]}"; do
  if ! grep -q "/ndb_$unit\.sv$" "$FILELIST"; then
    skipped+=("$unit")
    rm -rf "${BUILD:?}/$unit"
    continue
  fi
  if [[ $TOP_ONLY == 1 || $RESUME == 1 ]] && unit_done "$unit"; then
    echo "synth: $unit kept from an earlier run"
    kept+=("$unit")
    continue
  fi
  if [[ $TOP_ONLY == 1 ]] || ! selected "$unit"; then
    failed+=("$unit")
    continue
  fi
  if [[ " ${BACKGROUND_UNITS[*]} " == *" $unit "* ]]; then
    run_unit "$unit" "ndb_$unit" "${BLOCKS[*]}" "$SPLIT/$unit.il" &
    background_pids+=($!)
    background_names+=("$unit")
    continue
  fi
  run_unit "$unit" "ndb_$unit" "${BLOCKS[*]}" "$SPLIT/$unit.il" || failed+=("$unit")
done
for index in "${!background_pids[@]}"; do
  wait "${background_pids[$index]}" || failed+=("${background_names[$index]}")
done

# Top level
# The top's glue is mapped with every unit as a black box. It is then timed
# together with the netlists of every unit, so every path of the block is
# timed once, whether it stays in a unit, runs between units or goes through
# the glue. The units' blocks stay timing models, as in the unit runs.
TOP_DIR=$BUILD/top
rm -rf "$TOP_DIR"
top_netlists=("$TOP_DIR/netlist.v")
top_models=()
for unit in "${UNITS[@]}"; do
  top_netlists+=("$BUILD/$unit/top_netlist.v")
  while read -r block params; do
    top_models+=("$BUILD/$unit/$block/top_model.lib")
  done < "$BUILD/$unit/blackboxes.txt"
done
echo "synth: top"
if (( ${#failed[@]} + ${#skipped[@]} > 0 )); then
  echo "synth: top not timed, because not every unit has a netlist" >&2
  failed+=(top)
elif ! synth "$TOP_DIR" ndb_top "" "" "$SPLIT/top.il" ||
  ! sta "$TOP_DIR" ndb_top "${top_models[*]}" "" "${top_netlists[*]}"; then
  failed+=(top)
fi

# Composition check
# One equalizer FIR is mapped both whole and composed from its blocks, so
# the composed figures of the large units can be compared with a measured
# whole.
for name in fir_whole fir_composed; do
  blackboxes=""
  [[ $name == fir_composed ]] && blackboxes="${BLOCKS[*]}"
  if [[ $TOP_ONLY == 1 || $RESUME == 1 ]] && [[ -s $BUILD/$name/sta/summary.txt ]]; then
    echo "synth: $name kept from an earlier run"
    kept+=("$name")
    continue
  fi
  if [[ $TOP_ONLY == 1 ]] || ! selected "$name"; then
    failed+=("$name")
    continue
  fi
  run_unit "$name" ndb_eq_fir "$blackboxes" || failed+=("$name")
done

# Report
SYNTH_BACKGROUND_UNITS="${BACKGROUND_UNITS[*]}" SYNTH_KEPT_UNITS="${kept[*]}" python3 syn/synth_report.py "$BUILD" "$REPORT" "${UNITS[*]}" "${skipped[*]}" "${failed[*]}" \
  "${SYNTH_REVISION:-$(git describe --always --dirty 2>/dev/null || echo unknown)}" \
  "$TOP_PARAMS"

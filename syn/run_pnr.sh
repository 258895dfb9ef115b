#!/usr/bin/env bash
# Layout of the units at reduced sizes (make pnr, or UNITS="schedule regs")
set -euo pipefail

export TMPDIR=/tmp
cd "$(dirname "$0")/.."

: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"

BUILD=${PNR_BUILD:-build/pnr}
MAX_CORES=${PNR_MAX_CORES:-2}
UNIT_LIST=syn/pnr/units.txt

# Sizes and utilization per unit
ORDER=()
declare -A PARAMS UTILIZATION
while read -r unit params utilization; do
  [[ -z $unit || $unit == \#* ]] && continue
  ORDER+=("$unit")
  [[ $params == - ]] && params=
  PARAMS[$unit]=${params//[=,]/ }
  UTILIZATION[$unit]=$utilization
done < "$UNIT_LIST"

read -r -a units <<< "${UNITS:-${ORDER[*]}}"
for unit in "${units[@]}"; do
  [[ -n ${PARAMS[$unit]+set} ]] || { echo "pnr: unknown unit $unit" >&2; exit 1; }
done

cores=$(nproc)
(( cores > MAX_CORES )) && cores=$MAX_CORES

revision=$(git describe --always --dirty 2>/dev/null || echo unknown)

mkdir -p "$BUILD"
BUILD=$(realpath "$BUILD")

failed=()
for unit in "${units[@]}"; do
  dir=$BUILD/$unit
  rm -rf "$dir"
  mkdir -p "$dir/src/syn"

  # The flow reads a copy, so RTL edits never reach a running layout
  cp -r rtl "$dir/src/rtl"
  cp -r syn/pnr "$dir/src/syn/pnr"
  echo "${PARAMS[$unit]}" > "$dir/params.txt"
  echo "$revision" > "$dir/revision"

  echo "pnr: $unit (${PARAMS[$unit]}), $cores cores"
  start=$(date +%s)
  status=0
  /usr/bin/time -q -f %M -o "$dir/peak_kbytes" make -C "$FLOW_HOME" finish \
    DESIGN_CONFIG="$dir/src/syn/pnr/config.mk" \
    WORK_HOME="$dir/flow" \
    NDB_UNIT="$unit" \
    NDB_PARAMS="${PARAMS[$unit]}" \
    NUM_CORES="$cores" \
    CORE_UTILIZATION="${UTILIZATION[$unit]}" \
    > "$dir/flow.log" 2>&1 || status=$?
  echo $(( $(date +%s) - start )) > "$dir/wall_seconds"
  echo "$status" > "$dir/status"
  if (( status != 0 )); then
    echo "pnr: $unit failed, see $dir/flow.log" >&2
    failed+=("$unit")
  fi
done

python3 syn/pnr_report.py "$BUILD" syn/pnr_results.rst

if (( ${#failed[@]} > 0 )); then
  echo "pnr: flow failed for ${failed[*]}" >&2
  exit 1
fi

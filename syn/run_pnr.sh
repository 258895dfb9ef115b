#!/usr/bin/env bash
# Layout of the units at reduced sizes (make pnr, or UNITS="schedule regs")
set -euo pipefail

export TMPDIR=/tmp
cd "$(dirname "$0")/.."

: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"

BUILD=${PNR_BUILD:-build/pnr}
MAX_CORES=${PNR_MAX_CORES:-2}

# Reduced parameters, smallest run first
ORDER=(beam_out schedule regs snapshot ingest covariance weight_bank engine capture equalizer combiner)
declare -A PARAMS=(
  [beam_out]="NumBeam 4"
  [schedule]="NumElem 8 NumBeam 2"
  [regs]="NumElem 4 NumBeam 1"
  [snapshot]="NumElem 8 NumBeam 1"
  [ingest]="NumElem 4 NumBeam 1"
  [covariance]="NumElem 2"
  [weight_bank]="NumElem 4 NumBeam 2"
  [engine]="NumElem 1 NumBeam 1"
  [capture]="NumElem 4 NumBeam 1"
  [equalizer]="NumElem 1 NumBeam 1"
  [combiner]="NumElem 1 NumBeam 1"
)

# Core utilization in percent, 40 unless given here
# Units bound by their port count rather than their cells. The die is sized
# so that every port bit finds a pin position on its edge, about ten per
# micron of perimeter on this platform.
declare -A UTILIZATION=(
  [snapshot]=8
)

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

  utilization=${UTILIZATION[$unit]:-40}

  echo "pnr: $unit (${PARAMS[$unit]}), $cores cores"
  start=$(date +%s)
  status=0
  make -C "$FLOW_HOME" finish \
    DESIGN_CONFIG="$dir/src/syn/pnr/config.mk" \
    WORK_HOME="$dir/flow" \
    NDB_UNIT="$unit" \
    NDB_PARAMS="${PARAMS[$unit]}" \
    NUM_CORES="$cores" \
    CORE_UTILIZATION="$utilization" \
    > "$dir/flow.log" 2>&1 || status=$?
  echo $(( $(date +%s) - start )) > "$dir/wall_seconds"
  echo "$status" > "$dir/status"
  if (( status != 0 )); then
    echo "pnr: $unit failed, see $dir/flow.log" >&2
    failed+=("$unit")
  fi
done

python3 syn/pnr_report.py "$BUILD" syn/pnr_results.rst "${units[@]}"

if (( ${#failed[@]} > 0 )); then
  echo "pnr: flow failed for ${failed[*]}" >&2
  exit 1
fi

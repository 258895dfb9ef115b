#!/usr/bin/env bash
# One model run: run_model.sh BUILD NAME EXPECT [CONSTANT=VALUE ...]
# EXPECT is "pass", or the error message on which a weakened copy must stop.
set -euo pipefail

build=$1
name=$2
expect=$3
shift 3

here=$(cd "$(dirname "$0")" && pwd)
threads=${MODEL_THREADS:-4}
limit=${MODEL_TIMEOUT:-300}
mkdir -p "$build"
copy=$build/$name.m
log=$build/$name.log

# Copy with its constants
cp "$here/cascade_records.m" "$copy"
for setting in "$@"; do
  constant=${setting%%=*}
  value=${setting#*=}
  if ! grep -q "^  $constant : " "$copy"; then
    echo "$name: the model has no constant $constant" >&2
    exit 1
  fi
  sed -i "s/^  $constant : [^;]*;/  $constant : $value;/" "$copy"
done

# Verifier
if ! rumur --threads "$threads" --output "$build/$name.c" "$copy" > "$build/$name.rumur.log" 2>&1; then
  echo "$name: rumur could not translate the model, see $build/$name.rumur.log" >&2
  exit 1
fi
if ! ${CC:-gcc} -std=gnu11 -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread \
     > "$build/$name.cc.log" 2>&1; then
  echo "$name: the verifier did not compile, see $build/$name.cc.log" >&2
  exit 1
fi

# Run
start=$(date +%s)
status=0
timeout "$limit" "$build/$name" > "$log" 2>&1 || status=$?
seconds=$(( $(date +%s) - start ))
states=$(grep -Eo '^[[:space:]]*[0-9]+ states' "$log" | tail -n 1 | tr -d '[:space:]' | sed 's/states/ states/' || true)

if [ "$status" -eq 124 ]; then
  echo "$name: FAIL, no result within $limit s, see $log"
  exit 1
fi

# The message follows the line that opens the trace, an assertion's after its place
message=$(sed -n '/error trace for the error/{n;n;p;q}' "$log" |
          sed -e 's/^[[:space:]]*//' -e 's/^Assertion failed: [^ ]*: //')

if [ "$expect" = pass ]; then
  if [ "$status" -eq 0 ] && grep -q 'No error found' "$log"; then
    echo "$name: pass, $states, $seconds s"
  else
    echo "$name: FAIL, ${message:-see the log}, $states, see $log"
    grep -E 'not hit|Assertion failed|liveness' "$log" | head -n 10 || true
    exit 1
  fi
else
  if [ "$status" -ne 0 ] && [ "$message" = "$expect" ]; then
    echo "$name: stops as expected on \"$expect\", $states, $seconds s"
  else
    echo "$name: FAIL, expected \"$expect\" but got \"${message:-no error}\", see $log"
    exit 1
  fi
fi

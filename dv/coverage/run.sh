#!/usr/bin/env bash
# Merges the coverage data that the Verilator test runs wrote and reports it against the target.
# Usage: dv/coverage/run.sh COVERAGE_DIR RUN_NAME...
set -euo pipefail

OUT=${1:?usage: dv/coverage/run.sh COVERAGE_DIR RUN_NAME...}
shift
TARGET=90
KNOWN_FILE=dv/known_failures.txt
SECONDS=0

[ "$#" -gt 0 ] || { echo "ERROR: no coverage runs named"; exit 1; }

# EXPECTED RUNS
# Every unit bench must be named, so a new bench is never left out of the total.
status=0
for bench in dv/unit/*/tb.f; do
  unit=$(basename "$(dirname "$bench")")
  if ! printf '%s\n' "$@" | grep -qx "unit_$unit"; then
    echo "ERROR: unit bench $unit has no coverage run"
    status=1
  fi
done

# A run whose test is a listed known failure is left out and named. Any other run must have
# passed and written its data.
files=()
for name in "$@"; do
  case "$name" in
    unit_*) target="vl-unit-${name#unit_}" ;;
    top_*) target="vl-top-${name#top_}" ;;
    *)
      echo "ERROR: run name $name is neither unit_NAME nor top_NAME"
      status=1
      continue
      ;;
  esac
  if [ -f "$KNOWN_FILE" ] && grep -qx "$target" "$KNOWN_FILE"; then
    echo "left out: $name, $target is a known failure"
    continue
  fi
  if [ ! -f "$OUT/status/$name" ]; then
    echo "ERROR: $name did not run ($target writes its data)"
    status=1
  elif [ "$(cat "$OUT/status/$name")" != pass ]; then
    echo "ERROR: $name failed: $(cat "$OUT/status/$name")"
    status=1
  elif [ ! -s "$OUT/dat/$name.dat" ]; then
    echo "ERROR: $name has no coverage data"
    status=1
  else
    files+=("$OUT/dat/$name.dat")
  fi
done
[ "$status" -eq 0 ] || exit "$status"

# MERGE AND REPORT
verilator_coverage --write "$OUT/merged.dat" "${files[@]}"
python3 dv/coverage/report.py "$OUT/merged.dat" dv/coverage/exclusions.txt "rtl/*.sv" "$TARGET" \
  "$OUT/uncovered.txt" >"$OUT/report.txt" || status=$?
cat "$OUT/report.txt"
echo "merged ${#files[@]} runs in ${SECONDS} s"
exit "$status"

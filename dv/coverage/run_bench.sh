#!/usr/bin/env bash
# Runs one Verilator bench with coverage and records whether the run counts.
# Usage: dv/coverage/run_bench.sh COVERAGE_DIR NAME BINARY [PLUSARGS...]
set -uo pipefail

out=${1:?usage: run_bench.sh COVERAGE_DIR NAME BINARY [PLUSARGS...]}
name=${2:?missing run name}
binary=${3:?missing bench binary}
shift 3

mkdir -p "$out/dat" "$out/status" "$out/logs"
dat="$out/dat/$name.dat"
status="$out/status/$name"
log="$out/logs/$name.log"
rm -f "$dat" "$status"

record() {
  echo "$1" >"$status"
  [ "$1" = pass ] || echo "run failed: $name: $1"
}

# A run counts only when it exits cleanly, its last tally reports no failure and it wrote data
"$binary" +verilator+coverage+file+"$dat" "$@" 2>&1 | tee "$log"
code=${PIPESTATUS[0]}
if [ "$code" -ne 0 ]; then
  record "exit status $code"
  exit 1
fi
tally=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
if [ -z "$tally" ]; then
  record "no pass tally"
  exit 1
fi
case "$tally" in
  *" 0 failed") ;;
  *)
    record "tally '$tally'"
    exit 1
    ;;
esac
if [ ! -s "$dat" ]; then
  record "no coverage data"
  exit 1
fi
record pass

#!/usr/bin/env bash
set -euo pipefail

OUT=${1:?usage: dv/coverage/run.sh BUILD_DIR}
TARGET=90
TOP_TESTS=(clean_a0 clean_a4 clean_a8 latency swap bad_frames reset resync misplaced_marker
  resync_edges registers faults_mix slip_before_marker orbit_change reg_writes mon_spy mon_spy_faults mon_out
  mon_play mon_play_faults mon_retime mon_reset mon_regs)
UNITS=$(ls dv/unit/*/tb.f | cut -d/ -f3)
VL_FLAGS="--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O1 --x-assign unique
  --x-initial unique --coverage-line --coverage-user --skip-identical"
export OUT VL_FLAGS
SECONDS=0
mkdir -p "$OUT/dat"
rm -f "$OUT"/dat/*.dat

# BUILDS
# The top level gets a faster C++ build because its tests run longest. Unit benches are
# compiled without optimization to keep the build short on a loaded machine.
build_unit() {
  mkdir -p "$OUT/unit/$1"
  verilator $VL_FLAGS -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -j 1 \
    -f "dv/unit/$1/tb.f" --top-module "tb_$1" -Mdir "$OUT/unit/$1" >"$OUT/unit/$1/build.log" 2>&1 ||
    { echo "build failed: unit $1 (see $OUT/unit/$1/build.log)"; return 1; }
}
export -f build_unit

mkdir -p "$OUT/top"
verilator $VL_FLAGS -MAKEFLAGS OPT_FAST=-O1 -j 4 -f dv/top/tb.f --top-module tb_top \
  -Mdir "$OUT/top" >"$OUT/top/build.log" 2>&1 &
top_build=$!
units_ok=0
echo "$UNITS" | xargs -P 3 -I{} bash -c 'build_unit {}' || units_ok=1
wait $top_build || { echo "build failed: top (see $OUT/top/build.log)"; exit 1; }
[ $units_ok -eq 0 ] || exit 1

# RUNS
# A run counts only when it exits cleanly and its last tally reports no failure.
run_one() {
  local name=$1 binary=$2
  shift 2
  timeout 3600 "$binary" +verilator+seed+1 +verilator+coverage+file+"$OUT/dat/$name.dat" "$@" \
    >"$OUT/$name.log" 2>&1 || { echo "run failed: $name (see $OUT/$name.log)"; return 1; }
  grep -E '^[0-9]+ passed, [0-9]+ failed' "$OUT/$name.log" | tail -n 1 | grep -q ' 0 failed$' ||
    { echo "run failed: $name has no clean pass tally (see $OUT/$name.log)"; return 1; }
  [ -s "$OUT/dat/$name.dat" ] || { echo "run failed: $name wrote no coverage data"; return 1; }
}
export -f run_one
{
  for unit in $UNITS; do echo "unit_$unit $OUT/unit/$unit/Vtb_$unit"; done
  for test in "${TOP_TESTS[@]}"; do echo "top_$test $OUT/top/Vtb_top +TEST=$test"; done
} | xargs -P 4 -L 1 bash -c 'run_one "$@"' run_one

# MERGE AND REPORT
verilator_coverage --write "$OUT/merged.dat" "$OUT"/dat/*.dat
status=0
python3 dv/coverage/report.py "$OUT/merged.dat" dv/coverage/exclusions.txt "rtl/*.sv" "$TARGET" \
  "$OUT/uncovered.txt" >"$OUT/report.txt" || status=$?
cat "$OUT/report.txt"
echo "coverage run took ${SECONDS} s"
exit "$status"

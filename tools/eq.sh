#!/usr/bin/env bash
set -euo pipefail
[ $# -eq 2 ] || { echo "usage: SLOW_LIBS='LIB..' tools/eq.sh UNIT BUILD_DIR"; exit 2; }

unit=$1
build=$(realpath -m "$2")
root=$(cd "$(dirname "$0")/.." && pwd)
gatesyn=${GATESYN:-gatesyn}
eqcheck=${EQCHECK:-eqcheck}
golden_x=${GOLDEN_X:-free}
unit_files=${UNIT_FILES:-rtl/mzg.f}
read -r -a slow_libs <<<"${SLOW_LIBS:-}"

for tool in "$gatesyn" "$eqcheck"; do
  command -v "$tool" >/dev/null || { echo "eq: missing tool $tool"; exit 1; }
done
[ ${#slow_libs[@]} -gt 0 ] || { echo "eq: SLOW_LIBS names no library"; exit 1; }
for input in "$build/$unit.routed.v" "$build/stages" "${slow_libs[@]}"; do
  [ -e "$input" ] || { echo "eq: missing $input"; exit 1; }
done

# The checker refuses inputs in its working folder and paths through links, so it runs in a real folder
# with every input copied one level below.
work=$(realpath -m "$build/eq")
rm -rf "$work"
mkdir -p "$work/in"
cp "$build/$unit.routed.v" "$work/in/net.v"
cp -r "$build/stages" "$work/in/st"

lib_args=()
lib_list=""
for lib in "${slow_libs[@]}"; do
  lib_args+=(--lib "$lib")
  lib_list+="${lib_list:+, }'$(realpath "$lib")'"
done
(cd "$root" && "$gatesyn" ref --top "$unit" "${lib_args[@]}" -o "$work/in/ref.v" --findings "$work/in/findings.txt" -f "$unit_files") \
  >"$work/ref.log" 2>&1 || { tail -n 20 "$work/ref.log"; echo "eq: reference of $unit failed"; exit 1; }

cat >"$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/st']
budget_wall_s: ${EQ_BUDGET_S:-1800}
report_json: 'report.json'
JOB

start=$(date +%s)
set +e
(cd "$work" && "$eqcheck" --config job.yaml) >"$work/eq.log" 2>&1
status=$?
set -e
end=$(date +%s)

# Only exit 0 passes, and only with the checker's own verdict of equivalence; a run that ends
# without a verdict, whatever its exit, is no pass
verdict=$(grep -o 'Verdict: .*' "$work/eq.log" | tail -n 1 | cut -c1-160 || true)
echo "${verdict:-no verdict}"
if [ $status -eq 0 ] && [[ "$verdict" == "Verdict: EQUIVALENT (exit 0)"* ]]; then
  echo "PASS $unit equivalence exit 0 seconds $((end - start))" | tee "$work/summary.txt"
else
  echo "FAIL $unit equivalence exit $status seconds $((end - start)) ${verdict:-no verdict}" | tee "$work/summary.txt"
  exit 1
fi

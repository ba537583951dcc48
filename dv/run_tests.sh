#!/usr/bin/env bash
# Runs make targets as tests, several at once, one log each, and prints one summary line.
# Targets after a "--" argument start only when every target before it has finished.
# Targets named in dv/known_failures.txt still run and are reported, but do not fail the run.
set -u
build="${BUILD:-build}"
logs="$build/logs"
jobs="${JOBS:-$(( $(nproc) > 1 ? $(nproc) / 2 : 1 ))}"
# A Verilator test also collects coverage, so each gets the hour a coverage run had before
limit="${TEST_TIMEOUT:-3600}"
known_file="dv/known_failures.txt"
mkdir -p "$logs"
rm -f "$logs"/*.result

run_one() {
  target="$1"
  start=$(date +%s)
  if timeout "$limit" make --no-print-directory "$target" >"$logs/$target.log" 2>&1; then
    result=pass
  else
    result=fail
  fi
  echo "$result $(( $(date +%s) - start ))" >"$logs/$target.result"
}
export -f run_one
export logs limit

first=()
later=()
seen_separator=0
for target in "$@"; do
  if [ "$target" = "--" ]; then
    seen_separator=1
  elif [ "$seen_separator" -eq 0 ]; then
    first+=("$target")
  else
    later+=("$target")
  fi
done

for group in first later; do
  declare -n targets="$group"
  if [ "${#targets[@]}" -gt 0 ]; then
    printf '%s\n' "${targets[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {}
  fi
done

passed=0
failed=0
known=()
failures=()
for target in "${first[@]}" "${later[@]}"; do
  read -r result seconds <"$logs/$target.result" || { result=fail; seconds=0; }
  if [ "$result" = pass ]; then
    passed=$((passed + 1))
    printf '%-32s pass   %4ss\n' "$target" "$seconds"
  elif [ -f "$known_file" ] && grep -qx "$target" "$known_file"; then
    known+=("$target")
    printf '%-32s known failure %4ss (log %s)\n' "$target" "$seconds" "$logs/$target.log"
  else
    failed=$((failed + 1))
    failures+=("$target")
    printf '%-32s FAIL   %4ss (log %s)\n' "$target" "$seconds" "$logs/$target.log"
    tail -n 25 "$logs/$target.log" | sed 's/^/    /'
  fi
done

if [ "${#known[@]}" -gt 0 ]; then
  echo "known failures, listed in the README: ${known[*]}"
fi
if [ "${#failures[@]}" -gt 0 ]; then
  echo "failed: ${failures[*]}"
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

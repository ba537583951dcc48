#!/usr/bin/env bash
# Runs make targets as tests, several at once, one log each, and prints one summary line.
# Targets after a "--" argument start only when every target before it has finished.
# Targets named in dv/known_failures.txt still run and are reported, and their failure does not
# fail the run. A listed target that passes fails it.
set -u
build="${BUILD:-build}"
logs="$build/logs"
jobs="${JOBS:-$(( $(nproc) > 1 ? $(nproc) / 2 : 1 ))}"
# A Verilator test also collects coverage, so each gets the hour a coverage run had before
limit="${TEST_TIMEOUT:-3600}"
known_file="dv/known_failures.txt"
mkdir -p "$logs"
rm -f "$logs"/*.result

# Seconds from the m and s fields that the times builtin prints
seconds_of() {
  awk -v text="$1" 'BEGIN { split(text, part, /[ms]/); printf "%.1f", part[1] * 60 + part[2] }'
}

# One target: result, wall seconds and the CPU seconds (user and system) of all its processes
run_one() {
  target="$1"
  start=$(date +%s)
  if timeout "$limit" make --no-print-directory "$target" >"$logs/$target.log" 2>&1; then
    result=pass
  else
    result=fail
  fi
  # times runs in this shell, because a subshell would count no children. A time that can't be
  # read fails the target.
  times >"$logs/$target.times"
  read -r user kernel < <(tail -n 1 "$logs/$target.times")
  if [[ "$user $kernel" =~ ^[0-9]+m[0-9.]+s\ [0-9]+m[0-9.]+s$ ]]; then
    user=$(seconds_of "$user")
    kernel=$(seconds_of "$kernel")
  else
    echo "no CPU time: '$user $kernel'" >>"$logs/$target.log"
    user=none
    kernel=none
  fi
  echo "$result $(( $(date +%s) - start )) $user $kernel" >"$logs/$target.result"
}
export -f seconds_of run_one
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

# SUMMARY
passed=0
failed=0
known=()
failures=()
unlisted=()
printf 'target                           result      wall   user    sys\n' >"$logs/times.txt"
for target in "${first[@]}" "${later[@]}"; do
  read -r result seconds user kernel <"$logs/$target.result" || { result=fail; seconds=none; user=none; kernel=none; }
  printf '%-32s %-10s %5s %6s %6s\n' "$target" "$result" "$seconds" "$user" "$kernel" >>"$logs/times.txt"
  # A target without its times fails the run, known failure or not
  if [[ ! "$seconds $user $kernel" =~ ^[0-9]+\ [0-9.]+\ [0-9.]+$ ]]; then
    failed=$((failed + 1))
    failures+=("$target")
    printf '%-32s FAIL          no time recorded (log %s)\n' "$target" "$logs/$target.log"
    continue
  fi
  cpu=$(awk -v user="$user" -v kernel="$kernel" 'BEGIN { printf "%.0f", user + kernel }')
  listed=0
  if [ -f "$known_file" ] && grep -qx "$target" "$known_file"; then
    listed=1
  fi
  if [ "$result" = pass ] && [ "$listed" -eq 0 ]; then
    passed=$((passed + 1))
    printf '%-32s pass          %5ss %5ss cpu\n' "$target" "$seconds" "$cpu"
  elif [ "$result" = pass ]; then
    failed=$((failed + 1))
    unlisted+=("$target")
    printf '%-32s FAIL          %5ss %5ss cpu: listed as a known failure but passed (%s)\n' \
      "$target" "$seconds" "$cpu" "$known_file"
  elif [ "$listed" -eq 1 ]; then
    known+=("$target")
    printf '%-32s known failure %5ss %5ss cpu (log %s)\n' "$target" "$seconds" "$cpu" "$logs/$target.log"
  else
    failed=$((failed + 1))
    failures+=("$target")
    printf '%-32s FAIL          %5ss %5ss cpu (log %s)\n' "$target" "$seconds" "$cpu" "$logs/$target.log"
    tail -n 25 "$logs/$target.log" | sed 's/^/    /'
  fi
done

if [ "${#known[@]}" -gt 0 ]; then
  echo "known failures, listed in the README: ${known[*]}"
fi
if [ "${#unlisted[@]}" -gt 0 ]; then
  echo "listed as a known failure but passed, take off $known_file: ${unlisted[*]}"
fi
if [ "${#failures[@]}" -gt 0 ]; then
  echo "failed: ${failures[*]}"
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

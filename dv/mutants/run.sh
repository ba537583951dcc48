#!/usr/bin/env bash
# Applies each row of dv/mutants/mutants.tsv to a copy of the tree and runs its test there.
# Usage: dv/mutants/run.sh [ID ...]   (run from the repository root; no IDs runs every row)
# Results: killed, survived, no-build (the copy does not elaborate), line-gone, line-ambiguous
# (the line moved and its text occurs more than once), timeout, or baseline-fails (the unit
# test fails without the fault). Only killed counts as a kill.
set -euo pipefail

TABLE=dv/mutants/mutants.tsv
WORK=${MUTANT_BUILD:-build/mutants}
JOBS=${MUTANT_JOBS:-4}
LIMIT=${MUTANT_TIMEOUT:-600}
mkdir -p "$WORK"
WORK=$(cd "$WORK" && pwd)
ROOT=$(pwd)

# Copy of the snapshot taken when the run starts, so every job sees the same tree
copy_tree() {
  local dest=$1
  rm -rf "$dest"
  mkdir -p "$dest"
  cp -r "$WORK/snapshot/." "$dest/"
}

# Applies one row to the copy in $5. Returns 0 when applied, 3 when the line is gone and 4
# when it moved and cannot be told apart from another line with the same text.
apply_row() {
  local file=$1 line=$2 old=$3 new=$4 dest=$5
  python3 - "$dest/$file" "$line" "$old" "$new" <<'EOF'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as src:
    lines = src.read().split("\n")
if not (0 < number <= len(lines) and lines[number - 1].strip() == old):
    matches = [i + 1 for i, text in enumerate(lines) if text.strip() == old]
    if len(matches) != 1:
        sys.exit(4 if matches else 3)
    number = matches[0]
text = lines[number - 1]
lines[number - 1] = text[: len(text) - len(text.lstrip())] + new
with open(path, "w") as out:
    out.write("\n".join(lines))
EOF
}

# RTL and memory models of a test's file list, with the lists it includes by -f. A row's test is
# a unit test (unit-NAME, dv/unit/NAME/tb.f) or a top-level test (top-NAME, dv/top/tb.f).
test_sources() {
  local unit=$1 list
  case "$unit" in
    unit-*) list=dv/unit/${unit#unit-}/tb.f ;;
    top-*) list=dv/top/tb.f ;;
    *) echo "no file list for test $unit" >&2; return 1 ;;
  esac
  python3 - "$list" <<'EOF'
import sys
def sources(path):
    with open(path) as src:
        for line in src:
            word = line.strip()
            if word.startswith("-f "):
                yield from sources(word[3:].strip())
            elif word.startswith(("rtl/", "dv/models/")):
                yield word
print("\n".join(dict.fromkeys(sources(sys.argv[1]))))
EOF
}

# Unit or top-level test of a copy; the exit status tells pass (0), fail, or time-out (124).
# A mutant's limit is LIMIT or three times its test's baseline, whichever is longer, so that a
# slow or loaded machine does not turn a kill into a time-out.
run_unit() {
  local dest=$1 unit=$2 log=$3 limit=${4:-$LIMIT}
  timeout "$limit" make -C "$dest" "$unit" BUILD=build >"$log" 2>&1
}

baseline() {
  local unit=$1
  local dest=$WORK/baseline_$unit
  rm -f "$dest/result"
  copy_tree "$dest/tree"
  local start=$SECONDS
  if run_unit "$dest/tree" "$unit" "$dest/test.log"; then
    echo "pass $((SECONDS - start))" >"$dest/result"
  else
    echo "fail $((SECONDS - start))" >"$dest/result"
  fi
}

one_mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 unit=$6
  local dest=$WORK/$id
  local result
  local start=$SECONDS
  rm -f "$dest/result"
  copy_tree "$dest/tree"
  local applied=0
  apply_row "$file" "$line" "$old" "$new" "$dest/tree" || applied=$?
  if [ $applied -eq 3 ]; then
    result=line-gone
  elif [ $applied -ne 0 ]; then
    result=line-ambiguous
  elif [ "$(cut -d' ' -f1 "$WORK/baseline_$unit/result")" != pass ]; then
    result=baseline-fails
  # The memory macro models in dv/models/ stand in for the macros, as they do in lint
  elif ! (cd "$dest/tree" && slang -q $(test_sources "$unit")) >"$dest/build.log" 2>&1; then
    result=no-build
  else
    local status=0
    local base limit=$LIMIT
    base=$(cut -d' ' -f2 "$WORK/baseline_$unit/result")
    [ $((3 * base)) -gt "$limit" ] && limit=$((3 * base))
    run_unit "$dest/tree" "$unit" "$dest/test.log" "$limit" || status=$?
    if [ $status -eq 0 ]; then
      result=survived
    elif [ $status -eq 124 ]; then
      result=timeout
    else
      result=killed
    fi
  fi
  printf '%s\t%s\t%s\t%s\t%d\n' "$id" "$file" "$unit" "$result" $((SECONDS - start)) >"$dest/result"
}

export -f copy_tree apply_row test_sources run_unit baseline one_mutant
export WORK ROOT LIMIT

# ROWS TO RUN
rows=$(grep -v -e '^#' -e '^id	' "$TABLE")
if [ $# -gt 0 ]; then
  pattern=$(printf '^%s\t|' "$@")
  rows=$(grep -E "${pattern%|}" <<<"$rows")
fi
[ -n "$rows" ] || { echo "no rows selected"; exit 1; }

# SNAPSHOT, BASELINES, then one job a mutant
rm -rf "$WORK/snapshot"
mkdir -p "$WORK/snapshot"
cp -r rtl dv tools Makefile "$WORK/snapshot/"
cut -f8 <<<"$rows" | sort -u | xargs -P "$JOBS" -I{} bash -c 'baseline "$1"' _ {}
for unit in $(cut -f8 <<<"$rows" | sort -u); do
  printf 'baseline %-18s %s s\n' "$unit" "$(cat "$WORK/baseline_$unit/result")"
done
while IFS=$'\t' read -r id file line kind operator old new unit; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$unit"
done <<<"$rows" | xargs -0 -n 6 -P "$JOBS" bash -c 'one_mutant "$@"' _

# SUMMARY
: >"$WORK/results.tsv"
for id in $(cut -f1 <<<"$rows"); do
  if [ -f "$WORK/$id/result" ]; then
    cat "$WORK/$id/result" >>"$WORK/results.tsv"
  else
    printf '%s	-	-	no-result	0
' "$id" >>"$WORK/results.tsv"
  fi
done
awk -F'\t' '{ printf "%-5s %-30s %-18s %-14s %5s s\n", $1, $2, $3, $4, $5 }' "$WORK/results.tsv"
# A survivor listed in equivalent.tsv has a committed equivalence proof; the proofs run by
# `make mutant-proofs`, not here, because they take minutes each.
# Either table may hold no rows.
proved=$({ grep -v -e '^#' -e '^id	' dv/mutants/equivalent.tsv || true; } | cut -f1)
waived=$({ grep -v -e '^#' -e '^id	' dv/mutants/waivers.tsv || true; } | cut -f1)
if [ "$(grep -c . <<<"$waived")" -gt 2 ]; then
  echo "more than two waived rows in dv/mutants/waivers.tsv"
  exit 1
fi
waived_count=0
killed=$(awk -F'\t' '$4 == "killed"' "$WORK/results.tsv" | wc -l)
equivalent=0
open=0
while IFS=$'\t' read -r id file unit result seconds; do
  [ "$result" = killed ] && continue
  if [ "$result" = survived ] && grep -qx "$id" <<<"$proved"; then
    equivalent=$((equivalent + 1))
    echo "equivalent (proved, see dv/mutants/equivalent.tsv): $id"
  elif [ "$result" = survived ] && grep -qx "$id" <<<"$waived"; then
    waived_count=$((waived_count + 1))
    echo "waived (see dv/mutants/waivers.tsv): $id"
  else
    open=$((open + 1))
    echo "not killed: $id $result"
  fi
done <"$WORK/results.tsv"
total=$(wc -l <"$WORK/results.tsv")
echo "$killed killed, $equivalent proved equivalent, $waived_count waived, $open open, of $total"
[ "$open" -eq 0 ]

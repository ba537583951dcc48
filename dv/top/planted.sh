#!/usr/bin/env bash
# Usage: dv/top/planted.sh [BUILD_DIR [ID ...]], from the repository root
set -euo pipefail

TABLE=dv/top/planted_faults.tsv
WORK=${1:-build/planted}
shift || true
LIMIT=${PLANTED_TIMEOUT:-1800}
mkdir -p "$WORK"
WORK=$(cd "$WORK" && pwd)

# Log line that shows each check
pattern_of() {
  case "$1" in
    "frame tag-error bit") echo 'FAIL frame at cycle [0-9]+, crossing [0-9]+: tag error flagged' ;;
    "lane 2 tag-error bit") echo 'FAIL frame at cycle [0-9]+, crossing [0-9]+: lane 2 tag-error bit set' ;;
    "STATUS tag-error bit") echo 'FAIL STATUS tag-error bit clear: register 0080 reads [0-9a-f]{7}[13579bdf],' ;;
    "TAG_ERR_COUNT") echo 'FAIL (no tag errors|TAG_ERR_COUNT zero after jet traffic): register 0088 reads' ;;
    "irq") echo 'FAIL (irq raised at cycle [0-9]+ with only the tag-error bit enabled|no interrupt with the tag-error bit enabled|no irq with only the tag-error bit enabled)' ;;
    "frame word") echo 'FAIL lane [012] cycle [0-9]+: word [0-9]+ of the frame from cycle [0-9]+ is' ;;
    *) return 1 ;;
  esac
}

# Replaces line $2 of file $1 when it holds the old text, or the one line that does
apply_row() {
  python3 - "$@" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as src:
    lines = src.read().split("\n")
if not (0 < number <= len(lines) and lines[number - 1].strip() == old):
    matches = [i + 1 for i, text in enumerate(lines) if text.strip() == old]
    if len(matches) != 1:
        sys.exit(f"{path}: the old text is on {len(matches)} lines")
    number = matches[0]
text = lines[number - 1]
lines[number - 1] = text[: len(text) - len(text.lstrip())] + new
with open(path, "w") as out:
    out.write("\n".join(lines))
PY
}

rows=$(grep -v -e '^#' -e '^id	' "$TABLE")
if [ $# -gt 0 ]; then
  pattern=$(printf '^%s\t|' "$@")
  rows=$(grep -E "${pattern%|}" <<<"$rows") || true
fi
[ -n "$rows" ] || { echo "no rows selected"; exit 1; }

open=0
while IFS=$'\t' read -r id file line old new test checks; do
  dest=$WORK/$id
  rm -rf "$dest"
  mkdir -p "$dest/tree"
  cp -r rtl dv tools Makefile "$dest/tree/"
  if ! apply_row "$dest/tree/$file" "$line" "$old" "$new" 2>"$dest/apply.log"; then
    echo "$id: not applied ($(cat "$dest/apply.log"))"
    open=$((open + 1))
    continue
  fi
  status=0
  timeout "$LIMIT" make -C "$dest/tree" --no-print-directory "$test" BUILD=build >"$dest/test.log" 2>&1 || status=$?
  if [ $status -eq 0 ]; then
    echo "$id: missed, $test passed with the fault (log $dest/test.log)"
    open=$((open + 1))
    continue
  elif [ $status -eq 124 ]; then
    echo "$id: timed out after $LIMIT s, which is no catch (log $dest/test.log)"
    open=$((open + 1))
    continue
  elif ! grep -qE '^[0-9]+ passed, [0-9]+ failed' "$dest/test.log"; then
    echo "$id: $test ended without a tally, so it did not run (log $dest/test.log)"
    open=$((open + 1))
    continue
  fi
  # caught only when the failing test shows every check the row names
  missing=()
  IFS=';' read -r -a names <<<"$checks"
  for name in "${names[@]}"; do
    regex=$(pattern_of "$name") || { missing+=("$name (no pattern)"); continue; }
    grep -qE "$regex" "$dest/test.log" || missing+=("$name")
  done
  if [ ${#missing[@]} -eq 0 ]; then
    echo "$id: caught by $test, which saw: $checks"
  else
    echo "$id: $test failed but did not show: ${missing[*]} (log $dest/test.log)"
    open=$((open + 1))
  fi
done <<<"$rows"
echo "$(grep -c . <<<"$rows") planted, $open not caught"
[ "$open" -eq 0 ]

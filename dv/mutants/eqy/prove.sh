#!/usr/bin/env bash
# Proves a mutation row equivalent to the unmodified RTL with eqy, using dv/mutants/eqy/ID.eqy.
# Usage: dv/mutants/eqy/prove.sh ID   (run from the repository root)
# The result is the last line: equivalent, or not-proved with eqy's status. Only equivalent
# counts as a proof.
set -euo pipefail

ID=$1
TABLE=dv/mutants/mutants.tsv
WORK=${MUTANT_BUILD:-build/mutants}/eqy_$ID
CONFIG=dv/mutants/eqy/$ID.eqy
[ -f "$CONFIG" ] || { echo "no eqy configuration $CONFIG"; exit 1; }

row=$(awk -F'\t' -v id="$ID" '$1 == id' "$TABLE")
[ -n "$row" ] || { echo "no row $ID in $TABLE"; exit 1; }
IFS=$'\t' read -r _ file line _ _ old new _ <<<"$row"

# SOURCES: unmodified files next to the mutated copy of the row's file
rm -rf "$WORK"
mkdir -p "$WORK/mutant"
cp rtl/mzg_pkg.sv "$file" dv/mutants/eqy/*.sv "$WORK/"
cp "$CONFIG" "$WORK/$ID.eqy"
python3 - "$file" "$line" "$old" "$new" "$WORK/mutant/$(basename "$file")" <<'PY'
import sys
path, number, old, new, out = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5]
with open(path) as src:
    lines = src.read().split("\n")
matches = [i + 1 for i, text in enumerate(lines) if text.strip() == old]
if not (0 < number <= len(lines) and lines[number - 1].strip() == old):
    if len(matches) != 1:
        sys.exit(f"line of the row is gone or ambiguous in {path}")
    number = matches[0]
text = lines[number - 1]
lines[number - 1] = text[: len(text) - len(text.lstrip())] + new
with open(out, "w") as dst:
    dst.write("\n".join(lines))
PY
if cmp -s "$file" "$WORK/mutant/$(basename "$file")"; then
  echo "row $ID did not change $file"
  exit 1
fi

# PROOF
status=0
(cd "$WORK" && timeout "${EQY_TIMEOUT:-600}" eqy -f -j "${EQY_JOBS:-2}" "$ID.eqy") >"$WORK/eqy.log" 2>&1 || status=$?
tail -n 5 "$WORK/eqy.log"
if [ $status -eq 0 ] && grep -q "Successfully proved designs equivalent" "$WORK/eqy.log"; then
  echo "$ID equivalent"
else
  echo "$ID not-proved (eqy exit $status)"
  exit 1
fi

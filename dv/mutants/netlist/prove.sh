#!/usr/bin/env bash
# Shows a mutation row equivalent to the unmodified RTL by elaborating both copies with Yosys and
# comparing the netlists, for a row that changes only what elaboration evaluates away.
# Usage: dv/mutants/netlist/prove.sh ID   (run from the repository root)
# dv/mutants/netlist/ID.ys reads the sources from the working folder. Both copies run it, and
# their netlists must match line for line once the source locations are removed. The last line
# is equivalent, or not-proved with the reason. Only equivalent counts.
set -euo pipefail

ID=$1
TABLE=dv/mutants/mutants.tsv
WORK=${MUTANT_BUILD:-build/mutants}/netlist_$ID
SCRIPT=dv/mutants/netlist/$ID.ys
[ -f "$SCRIPT" ] || { echo "no Yosys script $SCRIPT"; exit 1; }

row=$(awk -F'\t' -v id="$ID" '$1 == id' "$TABLE")
[ -n "$row" ] || { echo "no row $ID in $TABLE"; exit 1; }
IFS=$'\t' read -r _ file line _ _ old new _ <<<"$row"

# SOURCES: every RTL file, once unmodified and once with the row's file mutated, so that a
# script can elaborate the units that instantiate the row's module
rm -rf "$WORK"
mkdir -p "$WORK/gold" "$WORK/mutant"
for copy in gold mutant; do
  cp rtl/*.sv "$WORK/$copy/"
  cp "$SCRIPT" "$WORK/$copy/netlist.ys"
done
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

# ELABORATION AND COMPARISON
for copy in gold mutant; do
  if ! (cd "$WORK/$copy" && timeout "${NETLIST_TIMEOUT:-1200}" yosys -q -l yosys.log -s netlist.ys) \
      >"$WORK/$copy.log" 2>&1; then
    echo "$ID not-proved ($copy copy did not elaborate, see $WORK/$copy/yosys.log)"
    exit 1
  fi
  [ -s "$WORK/$copy/netlist.il" ] || { echo "$ID not-proved (no netlist from the $copy copy)"; exit 1; }
  grep -v '^ *attribute \\src ' "$WORK/$copy/netlist.il" >"$WORK/$copy.il"
done
if cmp -s "$WORK/gold.il" "$WORK/mutant.il"; then
  echo "netlists equal, $(wc -l <"$WORK/gold.il") lines"
  echo "$ID equivalent"
else
  echo "$ID not-proved (netlists differ, see diff $WORK/gold.il $WORK/mutant.il)"
  exit 1
fi

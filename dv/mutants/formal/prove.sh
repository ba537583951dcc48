#!/usr/bin/env bash
# Proves a mutation row equivalent to the unmodified RTL with SymbiYosys, using the miter and
# any other dv/mutants/formal/ID_*.sv file with the configuration dv/mutants/formal/ID.sby.
# Both copies are read without their concurrent assertions.
# Usage: dv/mutants/formal/prove.sh ID   (run from the repository root)
# The last line is equivalent, or not-proved with the status of sby. Only equivalent counts.
set -euo pipefail

ID=$1
TABLE=dv/mutants/mutants.tsv
WORK=${MUTANT_BUILD:-build/mutants}/sby_$ID
CONFIG=dv/mutants/formal/$ID.sby
[ -f "$CONFIG" ] || { echo "no sby configuration $CONFIG"; exit 1; }

row=$(awk -F'\t' -v id="$ID" '$1 == id' "$TABLE")
[ -n "$row" ] || { echo "no row $ID in $TABLE"; exit 1; }
IFS=$'\t' read -r _ file line _ _ old new _ <<<"$row"
name=$(basename "$file" .sv)

# SOURCES: both copies without their closing assertions, the mutant under its own name
rm -rf "$WORK"
mkdir -p "$WORK/src" "$WORK/stripped"
cp "$file" "$WORK/src/$name.sv"
python3 - "$file" "$line" "$old" "$new" "$name" "$WORK/src/${name}_mutant.sv" <<'PY'
import re
import sys
path, number, old, new, name, out = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5], sys.argv[6]
with open(path) as src:
    lines = src.read().split("\n")
matches = [i + 1 for i, text in enumerate(lines) if text.strip() == old]
if not (0 < number <= len(lines) and lines[number - 1].strip() == old):
    if len(matches) != 1:
        sys.exit(f"line of the row is gone or ambiguous in {path}")
    number = matches[0]
text = lines[number - 1]
lines[number - 1] = text[: len(text) - len(text.lstrip())] + new
renamed = [re.sub(rf"^module {name}\b", f"module {name}_mutant", text) for text in lines]
if renamed == lines:
    sys.exit(f"no module {name} in {path}")
with open(out, "w") as dst:
    dst.write("\n".join(renamed))
PY
python3 dv/formal/strip_assertions.py "$WORK/stripped" "$WORK/src/$name.sv" "$WORK/src/${name}_mutant.sv" \
  rtl/mzg_crossing_sample.sv rtl/mzg_delay_line.sv rtl/mzg_hold_entry.sv
# Labelled concurrent assertions inside a module's body go too, for the same reason
python3 - "$WORK/stripped/$name.sv" "$WORK/stripped/${name}_mutant.sv" <<'PY'
import re
import sys
for path in sys.argv[1:]:
    with open(path) as src:
        text = src.read()
    text = re.sub(r"^[ \t]*\w+ :\n[ \t]*assert property \(.*?\);[ \t]*\n", "", text, flags=re.S | re.M)
    if "assert property" in text:
        sys.exit(f"{path}: a concurrent assertion is left that the proof front end cannot read")
    with open(path, "w") as dst:
        dst.write(text)
PY
cp rtl/*_pkg.sv dv/mutants/formal/${ID}_*.sv "$WORK/stripped/"
cp "$CONFIG" "$WORK/stripped/$ID.sby"

# PROOF
status=0
(cd "$WORK/stripped" && timeout "${SBY_TIMEOUT:-600}" sby -f "$ID.sby") >"$WORK/sby.log" 2>&1 || status=$?
tail -n 4 "$WORK/sby.log"
if [ $status -eq 0 ] && grep -q "DONE (PASS" "$WORK/sby.log"; then
  echo "$ID equivalent"
else
  echo "$ID not-proved (sby exit $status)"
  exit 1
fi

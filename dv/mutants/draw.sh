#!/usr/bin/env bash
# Draws one-line faults into dv/mutants/mutants.tsv, half in control logic.
# Usage: dv/mutants/draw.sh [-f PATTERN]... [-s REVISION] [-l FILE:FIRST-LAST]... [CONTROL_ROWS [DATAPATH_ROWS]]
# (run from the repository root)
# -f limits the draw to RTL files matching PATTERN, for example -f 'rtl/mzg_monitor*.sv'.
# -s limits it to lines that are new or changed since a git revision.
# -l limits it to a range of lines, for example -l rtl/mzg_regfile.sv:578-614.
# Lint sinks (unused_* signals) and the assertion sections at the end of a module are never
# drawn, because they drive no port.
# A first call writes the table. Later calls only append rows on lines not yet drawn.
set -euo pipefail

patterns=()
since=()
ranges=()
while getopts "f:s:l:" option; do
  case $option in
    f) patterns+=("$OPTARG") ;;
    s) since=(--since "$OPTARG") ;;
    l) ranges+=("$OPTARG") ;;
    *) echo "usage: dv/mutants/draw.sh [-f PATTERN]... [-s REVISION] [-l FILE:FIRST-LAST]... [CONTROL_ROWS [DATAPATH_ROWS]]" >&2; exit 1 ;;
  esac
done
shift $((OPTIND - 1))

CONTROL_ROWS=${1:-15}
DATAPATH_ROWS=${2:-$CONTROL_ROWS}
TABLE=dv/mutants/mutants.tsv
WORK=build/mutants/draw
mkdir -p "$WORK"

files=()
[ ${#patterns[@]} -eq 0 ] || files=(--files "${patterns[@]}")
lines=()
[ ${#ranges[@]} -eq 0 ] || lines=(--lines "${ranges[@]}")

# Fixed byte stream for shuf, so the same tree gives the same draw
random_source() {
  openssl enc -aes-256-ctr -pass pass:"merzig-mutants-$1" -nosalt </dev/zero 2>/dev/null
}

for kind in control datapath; do
  rows=$CONTROL_ROWS
  [ "$kind" = control ] || rows=$DATAPATH_ROWS
  python3 dv/mutants/mutate.py lines "$kind" "${files[@]}" "${since[@]}" "${lines[@]}" >"$WORK/$kind.txt"
  shuf --random-source=<(random_source "$kind") "$WORK/$kind.txt" >"$WORK/$kind.shuffled"
  python3 dv/mutants/mutate.py table "$TABLE" --kind "$kind" --count "$rows" <"$WORK/$kind.shuffled"
done

awk -F'\t' 'NR > 2 { printf "%-5s %s:%s %s %s\n", $1, $2, $3, $4, $5 }' "$TABLE"

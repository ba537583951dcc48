#!/usr/bin/env bash
set -euo pipefail
[ $# -eq 2 ] || { echo "usage: tools/pnr.sh UNIT BUILD_DIR"; exit 2; }

unit=$1
build=$(realpath -m "$2")
root=$(cd "$(dirname "$0")/.." && pwd)
cores=${NUM_CORES:-4}
laypnr=$(command -v "${LAYPNR:-laypnr}" || true)

[ -n "$laypnr" ] || { echo "pnr: missing tool ${LAYPNR:-laypnr}"; exit 1; }
command -v make >/dev/null || { echo "pnr: missing tool make"; exit 1; }
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || { echo "pnr: FLOW_HOME has no flow Makefile"; exit 1; }
[ -s "$build/$unit.v" ] || { echo "pnr: missing netlist $build/$unit.v"; exit 1; }

# PNR_RESUME=1 keeps the steps that a stopped run finished, so the flow goes on from the next one
if [ "${PNR_RESUME:-0}" != 1 ]; then
  rm -rf "$build/flow"
fi
mkdir -p "$build/flow"
start=$(date +%s)

# LAYOUT
flow_args=(-f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk" DESIGN_NAME="$unit"
           OPENROAD_EXE="$laypnr" SYNTH_NETLIST_FILES="$build/$unit.v" NUM_CORES="$cores")
# A netlist passed in leaves the flow's own synthesis outputs unwritten, so a resumed run marks
# them old, or make would start again from synthesis
if [ "${PNR_RESUME:-0}" = 1 ]; then
  for file in 1_1_yosys_canonicalize.rtlil 1_2_yosys.v 1_2_yosys.sdc; do
    flow_args+=(-o "results/asap7/$unit/base/$file")
  done
fi
(cd "$build/flow" && make "${flow_args[@]}" finish) >"$build/flow.log" 2>&1 \
  || { tail -n 30 "$build/flow.log"; echo "pnr: layout of $unit failed"; exit 1; }
(cd "$build/flow" && make "${flow_args[@]}" run RUN_SCRIPT="$root/syn/pnr/corners.tcl" RUN_LOG_NAME_STEM=corners) \
  >"$build/corners.log" 2>&1 || { tail -n 20 "$build/corners.log"; echo "pnr: corner report of $unit failed"; exit 1; }
end=$(date +%s)

# FIGURES
route_json="$build/flow/logs/asap7/$unit/base/5_2_route.json"
[ -f "$route_json" ] || { echo "pnr: no router metrics in $route_json"; exit 1; }
drc=$(python3 -c 'import json,sys; print(json.load(open(sys.argv[1]))["detailedroute__route__drc_errors"])' "$route_json")
antenna=$(python3 -c 'import json,sys; print(json.load(open(sys.argv[1]))["detailedroute__antenna__violating__nets"])' "$route_json")
cp "$build/flow/results/asap7/$unit/base/6_final.v" "$build/$unit.routed.v"

python3 - "$build/corners.log" "$drc" "$((end - start))" "$unit" "$antenna" >"$build/summary.txt" <<'PY'
import re
import sys

log, drc, seconds, unit, antenna = sys.argv[1], int(sys.argv[2]), int(sys.argv[3]), sys.argv[4], int(sys.argv[5])
text = open(log).read()
corners = re.findall(r"^corner (\S+) setup_ws (\S+) hold_ws (\S+)$", text, re.M)
unrouted = re.findall(r"^unrouted_nets (\d+)$", text, re.M)
cells = re.findall(r"^cells (\d+) area_um2 (\S+)$", text, re.M)
arrival = re.findall(r"^output_arrival ports (\d+) timed (\d+) budget_ps (\S+) worst_ps (\S+) late_ports (\d+) worst_port (\S+)$",
                     text, re.M)
copies = re.findall(r"^copy_distance (none|pitch_um (\S+) triples (\d+) incomplete (\d+) min_um (\S+) bit (\S+))$", text, re.M)
if len(corners) != 2 or len(unrouted) != 1 or len(cells) != 1 or len(arrival) != 1 or len(copies) != 1:
    print(f"FAIL {unit} corner report incomplete")
    sys.exit(0)
ports, timed, budget, worst, late, worst_port = arrival[0]
ok = drc == 0 and int(unrouted[0]) == 0
# Outputs are budgeted at 30% of the period; a unit whose ports have no timed path is not a pass
ok = ok and int(late) == 0 and (int(timed) > 0 or int(ports) == 0)
line = f"{unit} cells {cells[0][0]} area_um2 {cells[0][1]}"
for name, setup, hold in corners:
    line += f" {name}_setup_ps {setup} {name}_hold_ps {hold}"
    ok = ok and float(setup) >= 0 and float(hold) >= 0
line += f" out_arrival_ps {worst} budget_ps {budget} late_outputs {late} of {timed}/{ports} worst_output {worst_port}"
line += f" drc {drc} unrouted {unrouted[0]} antenna_nets {antenna}"
# A unit with copy arrays fails below the copy pitch, and on any bit without all three copies
if copies[0][0] != "none":
    pitch, triples, incomplete, least, bit = copies[0][1:]
    ok = ok and int(triples) > 0 and int(incomplete) == 0 and float(least) >= float(pitch)
    line += f" copy_distance_um {least} pitch_um {pitch} triples {triples} incomplete {incomplete} closest {bit}"
line += f" layout_seconds {seconds}"
print(("PASS " if ok else "FAIL ") + line)
PY
cat "$build/summary.txt"
grep -q '^PASS ' "$build/summary.txt"

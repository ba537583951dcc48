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
drc=$(python3 -c 'import json,sys; print(json.load(open(sys.argv[1]))["detailedroute__route__drc_errors"])' "$route_json") \
  || { echo "pnr: no DRC count in $route_json"; exit 1; }
antenna=$(python3 -c 'import json,sys; print(json.load(open(sys.argv[1]))["detailedroute__antenna__violating__nets"])' "$route_json") \
  || { echo "pnr: no antenna count in $route_json"; exit 1; }
cp "$build/flow/results/asap7/$unit/base/6_final.v" "$build/$unit.routed.v"

# The SDC that syn/pnr/config.mk names; its timing exceptions and their reasons are read from it
sdc="$root/syn/mzg.sdc"

python3 - "$build/corners.log" "$drc" "$((end - start))" "$unit" "$antenna" "$sdc" >"$build/summary.txt" <<'PY'
import math
import re
import sys

log, drc_text, seconds, unit, antenna_text, sdc = sys.argv[1:7]
seconds = int(seconds)
# The customer's clock: 360 MHz, a period of 2778 ps. A layout at any other period is no pass.
STATED_PERIOD_PS = 2778.0
EXCEPTION_COMMANDS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay",
                      "set_disable_timing", "set_case_analysis", "set_clock_groups", "set_logic_zero",
                      "set_logic_one", "set_logic_dc", "set_data_check", "set_clock_sense", "set_sense",
                      "set_clock_gating_check")
text = open(log).read()
patterns = {
    "corners": r"^corner (\S+) setup_ws (\S+) hold_ws (\S+)$",
    "unrouted": r"^unrouted_nets (\d+)$",
    "cells": r"^cells (\d+) area_um2 (\S+)$",
    "arrival": r"^output_arrival ports (\d+) timed (\d+) budget_ps (\S+) worst_ps (\S+) late_ports (\d+) worst_port (\S+)$",
    "copies": r"^copy_distance (none|pitch_um (\S+) triples (\d+) incomplete (\d+) min_um (\S+) below_pitch ([01]) bit (\S+))$",
    "parasitics": r"^parasitics unannotated_drivers (\d+) partial_drivers (\d+) dangling_drivers (\d+)$",
    "clock": r"^clock count (\d+) name (\S+) period_ps (\S+) propagated ([01]) sources (\S+)$",
    "port_delays": r"^port_delays ports (\d+) clock_ports (\d+) missing (\d+) same_min_max (\d+) unread (\d+)$",
    "exceptions": r"^exceptions((?: \S+ \d+)+| none)$",
    "checks": r"^timing_checks((?: \S+ \d+)+) faults (\d+)$",
    "untimed": r"^output_untimed constant (\d+) other (\d+)$",
    "limits": r"^limit_violations((?: \S+ \d+)+)$",
    "complete": r"^corner_report complete$",
}
found = {key: re.findall(pattern, text, re.M) for key, pattern in patterns.items()}
missing = [key for key, hits in found.items() if len(hits) != (2 if key == "corners" else 1)]
if missing:
    print(f"FAIL {unit} corner report incomplete: {','.join(missing)}")
    sys.exit(0)

failed = []


def fail_if(condition, reason):
    if condition:
        failed.append(reason)


def slack_fails(value):
    # A printed slack of -0.00 is negative, and a slack of 1e20 or more means that no path was timed
    number = float(value)
    return value.startswith("-") or not math.isfinite(number) or number < 0 or number >= 1e20


# Router figures; a value that is not a count fails
try:
    drc, antenna = int(drc_text), int(antenna_text)
except ValueError:
    drc, antenna = None, None
fail_if(drc is None, "router_figures_unread")
fail_if(drc is not None and drc != 0, "drc")
unrouted = int(found["unrouted"][0])
fail_if(unrouted != 0, "unrouted")

# Setup and hold at the slow (WC) and fast (BC) corners
corners = found["corners"]
fail_if(sorted(name for name, _, _ in corners) != ["BC", "WC"], "corner_names")
for name, setup, hold in corners:
    fail_if(slack_fails(setup), f"{name}_setup")
    fail_if(slack_fails(hold), f"{name}_hold")

# Every driver timed with its routed parasitics
# (drivers without a load have no wire and are not counted)
unannotated, partial, dangling = map(int, found["parasitics"][0])
fail_if(unannotated or partial, "parasitics")

# One clock, propagated, at the stated period
clock_count, clock_name, period, propagated, sources = found["clock"][0]
fail_if(int(clock_count) != 1 or clock_name != "clk" or sources != "clk", "clock")
fail_if(abs(float(period) - STATED_PERIOD_PS) > 1e-3, "clock_period")
fail_if(propagated != "1", "clock_not_propagated")

# Separate min and max delays on every port but the clock's
port_count, clock_ports, ports_missing, same_min_max, unread = map(int, found["port_delays"][0])
fail_if(port_count == 0 or ports_missing or unread, "port_delays")
fail_if(same_min_max, "port_delays_min_equals_max")

# The timer's own checks: ports without delays, unconstrained endpoints, unclocked registers, loops
check_fields, check_faults = found["checks"][0]
fail_if(int(check_faults) != 0, "timing_checks")

# Outputs arrive within 30% of the period; a unit whose ports have no timed path is not a pass,
# and an output without a timed path passes only if it holds a constant
ports, timed, budget, worst, late, worst_port = found["arrival"][0]
fail_if(int(late) != 0, "late_outputs")
fail_if(int(timed) == 0 and int(ports) != 0, "no_timed_output")
constant_outputs, untimed_outputs = map(int, found["untimed"][0])
fail_if(untimed_outputs != 0, "untimed_outputs")
fail_if(int(timed) + constant_outputs + untimed_outputs != int(ports), "output_count")

# Each timing exception of the layout is one that the SDC sets, written alike (objects as
# KIND:NAME,NAME), and no kind comes more often than there, so that none comes from elsewhere in the
# flow. Each exception in the SDC has its reason in the comment lines right above it.
layout_exceptions = {}
if found["exceptions"][0].strip() != "none":
    words = found["exceptions"][0].split()
    layout_exceptions = {words[i]: int(words[i + 1]) for i in range(0, len(words), 2)}
layout_exception_lines = re.findall(r"^exception (.+)$", text, re.M)


def canonical(command_line):
    def objects(match):
        names = [word for word in match.group(2).replace("{", " ").replace("}", " ").split()
                 if not word.startswith("-")]
        return f"{match.group(1)}:{','.join(sorted(names))}"
    command_line = re.sub(r"\[get_(ports|pins|cells|clocks|nets)\s+([^\]]*)\]", objects, command_line)
    return " ".join(command_line.split())


# A reason is a sentence in the comment block right above the exception; a heading in capitals alone is none
sdc_exceptions = {}
sdc_exception_lines = set()
unreasoned = []
comments = []
for raw in open(sdc).read().replace("\\\n", " ").splitlines():
    line = raw.strip()
    command = line.split()[0] if line else ""
    if line.startswith("#"):
        comments.append(line.lstrip("#").strip())
        continue
    if command in EXCEPTION_COMMANDS:
        sdc_exceptions[command] = sdc_exceptions.get(command, 0) + 1
        sdc_exception_lines.add(canonical(line))
        if not any(len(comment.split()) >= 3 and comment != comment.upper() for comment in comments):
            unreasoned.append(command)
    comments = []
fail_if(unreasoned, "exception_without_reason")
fail_if(any(count > sdc_exceptions.get(kind, 0) for kind, count in layout_exceptions.items())
        or sum(layout_exceptions.values()) != len(layout_exception_lines)
        or any(canonical(line) not in sdc_exception_lines for line in layout_exception_lines),
        "exception_not_in_sdc")

line = f"{unit} cells {found['cells'][0][0]} area_um2 {found['cells'][0][1]}"
for name, setup, hold in corners:
    line += f" {name}_setup_ps {setup} {name}_hold_ps {hold}"
line += f" out_arrival_ps {worst} budget_ps {budget} late_outputs {late} of {timed}/{ports} worst_output {worst_port}"
line += f" constant_outputs {constant_outputs} untimed_outputs {untimed_outputs}"
line += f" drc {drc_text} unrouted {unrouted} antenna_nets {antenna_text}"
line += f" period_ps {period} ports_without_delays {ports_missing} timing_check_faults {check_faults}"
line += f" exceptions {sum(layout_exceptions.values())} unannotated_drivers {unannotated + partial}"
# Slew, capacitance and fanout limits are reported, not judged
line += " limits" + found["limits"][0]
# A unit with copy arrays fails below the copy pitch, and on any bit without all three copies
copies = found["copies"][0]
if copies[0] != "none":
    pitch, triples, incomplete, least, below, bit = copies[1:]
    fail_if(int(triples) == 0 or int(incomplete) != 0, "copy_triples")
    fail_if(float(least) < float(pitch) or below != "0", "copy_distance")
    line += f" copy_distance_um {least} pitch_um {pitch} triples {triples} incomplete {incomplete} closest {bit}"
line += f" layout_seconds {seconds}"
if failed:
    line += " failed_on " + ",".join(failed)
print(("FAIL " if failed else "PASS ") + line)
PY
cat "$build/summary.txt"
grep -q '^PASS ' "$build/summary.txt"

#!/usr/bin/env bash
# Layout of one unit and equivalence of its routed netlist
set -euo pipefail

unit=$1
top=$2
synth_dir=$3
pnr_dir=$4
config=$5
threads=$6
libraries=$7
budget=$8
golden_x=$9
shift 9
file_lists=("$@")

netlist="$synth_dir/$top.v"
test -s "$netlist" || { echo "pnr $unit: no netlist at $netlist"; exit 1; }
: "${FLOW_HOME:?set FLOW_HOME to the OpenROAD-flow-scripts flow folder}"

# Start from a clean work folder, since a kept stage would hide a new netlist
rm -rf "$pnr_dir"
results="$pnr_dir/results/asap7/$top/base"
reports="$pnr_dir/reports/asap7/$top/base"
logs="$pnr_dir/logs/asap7/$top/base"
mkdir -p "$results"
cp -p "$netlist" "$results/1_2_yosys.v"
cp -p "$(dirname "$config")/constraints.sdc" "$results/1_2_yosys.sdc"

# Find the macros that the netlist instantiates
macros=$(grep -o -w -E 'fake(ram|regfile)[0-9]*_[0-9]+x[0-9]+' "$netlist" | sort -u | tr '\n' ' ' || true)
echo "pnr $unit: macros ${macros:-none}"

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$pnr_dir" UNIT="$unit"
  DESIGN_NAME="$top" MACROS="$macros" SYNTH_NETLIST_FILES="$results/1_2_yosys.v"
  OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$threads")

# Run the stock flow from the netlist to GDS
echo "pnr $unit: layout, log in $pnr_dir/flow.log"
start=$(date +%s)
if ! "${flow[@]}" -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" >"$pnr_dir/flow.log" 2>&1; then
  tail -30 "$pnr_dir/flow.log"
  echo "pnr $unit: FAILED in the layout flow"
  exit 1
fi
echo "pnr $unit: layout took $(($(date +%s) - start)) s"

# Time both corners on the routed design
"${flow[@]}" run RUN_SCRIPT="$(dirname "$config")/signoff.tcl" RUN_LOG_NAME_STEM=signoff \
  >"$pnr_dir/signoff.log" 2>&1
test -s "$reports/signoff.txt"

# Prove the routed netlist equal to the RTL
set +e
bash tools/eq.sh "$unit" "$top" "$results/6_final.v" "$synth_dir/stages" "$pnr_dir/eq" "$threads" "$budget" \
  "$libraries" "$golden_x" "${file_lists[@]}"
eq_status=$?
set -e
eq_verdict=$(awk '$1 == "verdict" {print $2}' "$pnr_dir/eq/summary.txt" 2>/dev/null || true)

# Summarize and judge
python3 - "$logs" "$reports/signoff.txt" "$eq_status" "${eq_verdict:-none}" "$pnr_dir/report.txt" "$unit" \
  "$golden_x" <<'PYTHON'
import json
import sys

logs, signoff, eq_status, eq_verdict, out_path, unit, golden_x = sys.argv[1:8]
finish = json.load(open(f"{logs}/6_report.json"))
route = json.load(open(f"{logs}/5_2_route.json"))
lines = [
    f"unit {unit}",
    f"stdcells {finish['finish__design__instance__count__stdcell']}",
    f"stdcell_area_um2 {finish['finish__design__instance__area__stdcell']:.1f}",
    f"macros {finish['finish__design__instance__count__macros']}",
    f"die_area_um2 {finish['finish__design__die__area']:.1f}",
    f"utilization {finish['finish__design__instance__utilization']:.3f}",
    f"route_drc_errors {route['detailedroute__route__drc_errors']}",
]
failures = []
for line in open(signoff):
    words = line.split()
    lines.append(line.strip())
    if words[0] == "corner" and (float(words[3]) < 0 or float(words[5]) < 0):
        failures.append(f"negative slack at {words[1]}")
    if words[0] == "unrouted_nets" and int(words[1]) > 0:
        failures.append("unrouted nets")
if route["detailedroute__route__drc_errors"] > 0:
    failures.append("router DRC errors")
lines.append(f"equivalence {eq_verdict} exit {eq_status} golden_x {golden_x}")
if eq_status != "0":
    failures.append("equivalence not proved")
lines.append("verdict " + ("passed" if not failures else "FAILED: " + ", ".join(failures)))
with open(out_path, "w") as handle:
    handle.write("\n".join(lines) + "\n")
for line in lines:
    print(f"pnr {unit}: {line}")
sys.exit(1 if failures else 0)
PYTHON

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
shift 8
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
eq_dir="$pnr_dir/eq"
mkdir -p "$eq_dir/in"
eq_dir=$(realpath "$eq_dir")
lib_words=()
used_libs=()
for library in $libraries; do
  name=$(basename "$library")
  case "$name" in
    fake*) [[ " $macros " == *" ${name%.lib} "* ]] || continue ;;
  esac
  lib_words+=(--lib "$library")
  used_libs+=("'$library'")
done
list_words=()
for list in "${file_lists[@]}"; do
  list_words+=(-f "$list")
done
echo "pnr $unit: equivalence of the routed netlist"
gatesyn ref --top "$top" "${lib_words[@]}" -o "$eq_dir/in/ref.v" --findings "$eq_dir/in/findings.txt" \
  "${list_words[@]}" >"$eq_dir/ref.log" 2>&1
cp "$results/6_final.v" "$eq_dir/in/net.v"
cp -r "$synth_dir/stages" "$eq_dir/in/stages"
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$(IFS=,; echo "${used_libs[*]}")]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "threads: $threads"
  echo "budget_wall_s: $budget"
  echo "report_json: 'report.json'"
} >"$eq_dir/job.yaml"
set +e
(cd "$eq_dir" && eqcheck --config job.yaml >eq.log 2>&1)
eq_status=$?
set -e
eq_verdict=$(grep -o 'Verdict: [A-Z_-]*' "$eq_dir/eq.log" | tail -1 | cut -d' ' -f2)

# Summarize and judge
python3 - "$logs" "$reports/signoff.txt" "$eq_status" "${eq_verdict:-none}" "$pnr_dir/report.txt" "$unit" <<'PYTHON'
import json
import sys

logs, signoff, eq_status, eq_verdict, out_path, unit = sys.argv[1:7]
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
lines.append(f"equivalence {eq_verdict} exit {eq_status}")
if eq_status != "0":
    failures.append("equivalence not proved")
lines.append("verdict " + ("passed" if not failures else "FAILED: " + ", ".join(failures)))
with open(out_path, "w") as handle:
    handle.write("\n".join(lines) + "\n")
for line in lines:
    print(f"pnr {unit}: {line}")
sys.exit(1 if failures else 0)
PYTHON

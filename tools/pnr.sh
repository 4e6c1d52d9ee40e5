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
set +e
bash tools/eq.sh "$unit" "$top" "$results/6_final.v" "$synth_dir/stages" "$pnr_dir/eq" "$threads" "$budget" \
  "$libraries" "${file_lists[@]}"
eq_status=$?
set -e
eq_verdict=$(awk '$1 == "verdict" {print $2}' "$pnr_dir/eq/summary.txt" 2>/dev/null || true)
golden_x=$(awk '$1 == "golden_x" {print $2}' "$pnr_dir/eq/summary.txt" 2>/dev/null || true)

# The corners that the layout configuration times
corners=$(sed -n 's/^export CORNERS *= *//p' "$config")

# Summarize and judge. A missing or unreadable figure fails the unit, as a check that did not run.
python3 - "$logs" "$reports/signoff.txt" "$eq_status" "${eq_verdict:-none}" "$pnr_dir/report.txt" "$unit" \
  "${golden_x:-none}" "$corners" <<'PYTHON'
import json
import math
import sys

logs, signoff, eq_status, eq_verdict, out_path, unit, golden_x, corners = sys.argv[1:9]
lines = [f"unit {unit}"]
failures = []


def figure(path, key):
    try:
        return json.load(open(path))[key]
    except (OSError, ValueError, KeyError) as error:
        failures.append(f"no {key} in {path} ({type(error).__name__})")
        return None


finish = f"{logs}/6_report.json"
for name, key, form in [
    ("stdcells", "finish__design__instance__count__stdcell", "{}"),
    ("stdcell_area_um2", "finish__design__instance__area__stdcell", "{:.1f}"),
    ("macros", "finish__design__instance__count__macros", "{}"),
    ("die_area_um2", "finish__design__die__area", "{:.1f}"),
    ("utilization", "finish__design__instance__utilization", "{:.3f}"),
]:
    value = figure(finish, key)
    lines.append(f"{name} {form.format(value) if value is not None else 'missing'}")

drc = figure(f"{logs}/5_2_route.json", "detailedroute__route__drc_errors")
lines.append(f"route_drc_errors {drc if drc is not None else 'missing'}")
if drc is not None and drc != 0:
    failures.append("router DRC errors")

# every corner once, with finite slacks, the port clock and the unrouted count
seen = set()
unrouted = None
port_clock = None
try:
    summary = open(signoff).read().splitlines()
except OSError:
    summary = []
    failures.append(f"no timing summary at {signoff}")
for line in summary:
    words = line.split()
    lines.append(line.strip())
    try:
        if len(words) == 6 and words[0] == "corner" and words[2] == "setup_slack_ps" and words[4] == "hold_slack_ps":
            setup, hold = float(words[3]), float(words[5])
            if not (math.isfinite(setup) and math.isfinite(hold)) or max(abs(setup), abs(hold)) > 1e5:
                failures.append(f"no timed path at {words[1]}")
            elif setup < 0 or hold < 0:
                failures.append(f"negative slack at {words[1]}")
            seen.add(words[1])
        elif len(words) == 2 and words[0] == "unrouted_nets":
            unrouted = int(words[1])
        elif len(words) % 2 == 0 and words[0] == "port_clock":
            fields = dict(zip(words[2::2], words[3::2]))
            for corner in corners.split():
                if not math.isfinite(float(fields[f"{corner}_ps"])):
                    failures.append(f"no port clock at {corner}")
            port_clock = words[1]
        else:
            failures.append(f"unparsed timing line: {line.strip()}")
    except (ValueError, KeyError):
        failures.append(f"unparsed timing line: {line.strip()}")
if not corners.split():
    failures.append("no corners in the layout configuration")
for corner in corners.split():
    if corner not in seen:
        failures.append(f"no timing at {corner}")
if port_clock is None:
    failures.append("ports not moved onto the clock tree")
if unrouted is None:
    failures.append("no unrouted net count")
elif unrouted > 0:
    failures.append("unrouted nets")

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

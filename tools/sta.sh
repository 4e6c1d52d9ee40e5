#!/usr/bin/env bash
# Timing of a finished layout against the current constraints
set -euo pipefail

unit=$1
top=$2
layout_dir=$3
sta_dir=$4
config=$5
sdc=$6
threads=$7

layout="$layout_dir/results/asap7/$top/base"
for file in 6_final.odb 6_final.spef 6_final.v; do
  test -s "$layout/$file" || { echo "sta $unit: no $file in $layout"; exit 1; }
done
test -s "$sdc" || { echo "sta $unit: no constraints at $sdc"; exit 1; }
: "${FLOW_HOME:?set FLOW_HOME to the OpenROAD-flow-scripts flow folder}"

# Copy the routed design, so that a layout still in use elsewhere is only read
rm -rf "$sta_dir"
results="$sta_dir/results/asap7/$top/base"
reports="$sta_dir/reports/asap7/$top/base"
mkdir -p "$results"
echo "sta $unit: copying the layout of $layout_dir"
cp -p "$layout"/6_final.{odb,spef,v,sdc} "$results/"
cp -p "$sdc" "$results/6_retime.sdc"

# Find the macros, whose Liberty files the corners need
macros=$(grep -o -w -E 'fake(ram|regfile)[0-9]*_[0-9]+x[0-9]+' "$results/6_final.v" | sort -u | tr '\n' ' ' || true)
echo "sta $unit: macros ${macros:-none}"

# Time both corners
echo "sta $unit: timing, log in $sta_dir/retime.log"
start=$(date +%s)
if ! make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$sta_dir" UNIT="$unit" \
  DESIGN_NAME="$top" MACROS="$macros" OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$threads" \
  run RUN_SCRIPT="$(dirname "$config")/retime.tcl" RUN_LOG_NAME_STEM=retime >"$sta_dir/retime.log" 2>&1; then
  tail -30 "$sta_dir/retime.log"
  echo "sta $unit: FAILED in the timing run"
  exit 1
fi
echo "sta $unit: timing took $(($(date +%s) - start)) s"
test -s "$reports/retime.txt" || { echo "sta $unit: FAILED, no $reports/retime.txt"; exit 1; }

# Summarize and judge
python3 - "$reports/retime.txt" "$sta_dir/report.txt" "$unit" "$layout_dir" "$sdc" <<'PYTHON'
import sys

retime, out_path, unit, layout_dir, sdc = sys.argv[1:6]
lines = [f"unit {unit}", f"layout {layout_dir}", f"constraints {sdc}"]
ports = []
failures = []
for line in open(retime):
    words = line.split()
    if not words:
        continue
    if words[0] == "port_clock":
        lines.append(line.strip())
    elif words[0] == "corner":
        lines.append(line.strip())
        if float(words[3]) < 0 or float(words[5]) < 0:
            failures.append(f"negative slack at {words[1]}")
    elif words[0] == "port":
        ports.append(line.strip())
        slacks = [float(value) for value in words[4::2] if value != "none"]
        if slacks and min(slacks) < 0:
            lines.append(line.strip())
if not any(line.startswith("corner") for line in lines):
    failures.append("no corner timed")
if not any(line.startswith("port_clock") for line in lines):
    failures.append("ports not moved onto the clock tree")
lines.append("verdict " + ("passed" if not failures else "FAILED: " + ", ".join(failures)))
with open(out_path, "w") as handle:
    handle.write("\n".join(lines + ports) + "\n")
for line in lines:
    print(f"sta {unit}: {line}")
print(f"sta {unit}: worst slack of every port bus in {out_path}")
sys.exit(1 if failures else 0)
PYTHON

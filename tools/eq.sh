#!/usr/bin/env bash
# Equivalence of a unit netlist against its RTL
set -euo pipefail

unit=$1
top=$2
netlist=$3
stages=$4
eq_dir=$5
threads=$6
budget=$7
libraries=$8
shift 8
file_lists=("$@")

test -s "$netlist" || { echo "eq $unit: no netlist at $netlist"; exit 1; }
test -s "$stages/ladder.txt" || { echo "eq $unit: no synthesis stages in $stages"; exit 1; }

# Start from a clean folder, with the inputs one level below it
rm -rf "$eq_dir"
mkdir -p "$eq_dir/in"
eq_dir=$(realpath "$eq_dir")

# Take the cell libraries and the macros that the netlist instantiates
macros=$(grep -o -w -E 'fake(ram|regfile)[0-9]*_[0-9]+x[0-9]+' "$netlist" | sort -u | tr '\n' ' ' || true)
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

# Write the reference and copy the netlist and the stages
echo "eq $unit: reference of $top"
if ! gatesyn ref --top "$top" "${lib_words[@]}" -o "$eq_dir/in/ref.v" --findings "$eq_dir/in/findings.txt" \
  "${list_words[@]}" >"$eq_dir/ref.log" 2>&1; then
  tail -20 "$eq_dir/ref.log"
  echo "eq $unit: FAILED to write the reference"
  exit 1
fi
cp "$netlist" "$eq_dir/in/net.v"
cp -r "$stages" "$eq_dir/in/stages"

# Every unit is proved under golden_x free, where the netlist must agree whatever an x of the
# reference holds
golden_x=free
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$(IFS=,; echo "${used_libs[*]}")]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "threads: $threads"
  echo "budget_wall_s: $budget"
  echo "report_json: 'report.json'"
} >"$eq_dir/job.yaml"

# Prove, in the real folder
echo "eq $unit: eqcheck on $threads threads, golden_x $golden_x, budget $budget s, log in $eq_dir/eq.log"
start=$(date +%s)
set +e
(cd "$eq_dir" && eqcheck --config job.yaml >eq.log 2>&1)
status=$?
set -e
verdict=$(grep -o 'Verdict: [A-Z_-]*' "$eq_dir/eq.log" | tail -1 | cut -d' ' -f2)
{
  echo "verdict ${verdict:-none}"
  echo "exit $status"
  echo "golden_x $golden_x"
  echo "wall_s $(($(date +%s) - start))"
} >"$eq_dir/summary.txt"
sed "s/^/eq $unit: /" "$eq_dir/summary.txt"
grep -E 'diagnosis|Verdict' "$eq_dir/eq.log" | cut -c1-300 | sed "s/^/eq $unit: /" || true
exit "$status"

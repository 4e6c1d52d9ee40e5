#!/usr/bin/env bash
# Gate-level run of the synthesized netlist under the top-level testbench
set -uo pipefail

name=$1
netlist=$2
work=$3
cell_dir=$4
top=$5
wrapper=$6
rtl_list=$7
model_list=$8
checker_list=$9
tb_list=${10}
model_dir=${11}
seed=${12}
shift 12
plusargs=("$@")

root=$(pwd)

# Refuse to pass without the simulator, the netlist or the cell models
if ! command -v poppy >/dev/null 2>&1; then
  echo "$name: FAILED, poppy is not on PATH"
  exit 1
fi
if [ ! -s "$netlist" ]; then
  echo "$name: FAILED, no netlist at $netlist (make synth)"
  exit 1
fi
cells=("$cell_dir"/*RVT*.v)
if [ ! -f "${cells[0]}" ] || [ ! -f "$cell_dir/empty.v" ]; then
  echo "$name: FAILED, no ASAP7 cell models in $cell_dir (set FLOW_HOME)"
  exit 1
fi

rm -rf "$work"
mkdir -p "$work"
work=$(cd "$work" && pwd)
log="$work/sim.log"

# Rename every module of the netlist, so that none meets its RTL namesake
mapfile -t gate_modules < <(sed -n 's/^[[:space:]]*module[[:space:]]\+\([A-Za-z_][A-Za-z0-9_$]*\).*/\1/p' "$netlist")
rename_script="$work/rename.sed"
: >"$rename_script"
for module in "${gate_modules[@]}"; do
  if [ "$module" = "$top" ]; then
    echo "s/\\b${module}\\b/${top}_gates/g" >>"$rename_script"
  else
    echo "s/\\b${module}\\b/${module}_gates/g" >>"$rename_script"
  fi
done
if ! grep -q "^[[:space:]]*module[[:space:]]\+${top}\b" "$netlist"; then
  echo "$name: FAILED, the netlist has no module $top"
  exit 1
fi
sed -f "$rename_script" "$netlist" >"$work/${top}_gates.v"
echo "$name: netlist of ${#gate_modules[@]} modules, $(grep -c "_ASAP7_75t_R " "$netlist") cell instances"

# Read a file list into absolute paths, relative to the current folder or to the list (-F)
expand_list() {
  local list=$1
  local base=$2
  local line
  while IFS= read -r line || [ -n "$line" ]; do
    line="${line%%//*}"
    line="$(echo "$line" | sed 's/[[:space:]]*$//; s/^[[:space:]]*//')"
    case "$line" in
      "" | "#"*) ;;
      +incdir+*) echo "+incdir+$(cd "$base" && cd "${line#+incdir+}" && pwd)" ;;
      /*) echo "$line" ;;
      *) echo "$base/$line" ;;
    esac
  done <"$list"
}

# Rename the RTL top, and point its bindings at the renamed copy
copies=0
retarget() {
  local source=$1
  local copy
  copies=$((copies + 1))
  if grep -q "^[[:space:]]*module[[:space:]]\+${top}\b" "$source"; then
    copy="$work/${top}_rtl.sv"
    sed "s/^\([[:space:]]*module[[:space:]]\+\)${top}\b/\1${top}_rtl/" "$source" >"$copy"
    echo "$copy"
  elif grep -q "^[[:space:]]*bind[[:space:]]\+${top}\b" "$source"; then
    copy="$work/bind_${copies}_$(basename "${source%.*}").sv"
    sed "s/^\([[:space:]]*bind[[:space:]]\+\)${top}\b/\1${top}_rtl/" "$source" >"$copy"
    echo "$copy"
  else
    echo "$source"
  fi
}

files="$work/files.f"
: >"$files"
for list in "$rtl_list" "$model_list" "$checker_list"; do
  [ -f "$list" ] || continue
  while IFS= read -r entry; do
    case "$entry" in
      +*) echo "$entry" >>"$files" ;;
      *) retarget "$entry" >>"$files" ;;
    esac
  done < <(expand_list "$list" "$root")
done
while IFS= read -r entry; do
  case "$entry" in
    +*) echo "$entry" >>"$files" ;;
    *) retarget "$entry" >>"$files" ;;
  esac
done < <(expand_list "$tb_list" "$(cd "$(dirname "$tb_list")" && pwd)")
echo "$root/$wrapper" >>"$files"
echo "$work/${top}_gates.v" >>"$files"
for cell_file in "${cells[@]}" "$cell_dir/empty.v"; do
  echo "-v $cell_file" >>"$files"
done

if ! grep -q "${top}_rtl.sv$" "$files"; then
  echo "$name: FAILED, no file of $rtl_list defines $top"
  exit 1
fi

case "$model_dir" in
  /*) ;;
  *) model_dir="$root/$model_dir" ;;
esac
models=()
for source in "$model_dir"/*.c; do
  case "$source" in
    *_selftest.c) ;;
    *) models+=("$source") ;;
  esac
done

# Simulate in four states from unknown registers, without cell timing
echo "$name: simulating, log in $log"
echo "$name: plusargs ${plusargs[*]}"
start=$(date +%s)
# Start in the work folder, where Poppy leaves its dependency folder when it is stopped
(
  cd "$work" || exit 2
  exec poppy sim --timescale 1ns/1ps -nospecify -f "$files" "${models[@]}" --c-include "$model_dir" \
    --top tb --seed "$seed" "${plusargs[@]}"
) >"$log" 2>&1
status=$?
seconds=$(($(date +%s) - start))

# Judge by the exit code and the closing lines of the testbench and the harness
result=$(grep -E "^[A-Za-z0-9_-]+: [0-9]+ passed, [0-9]+ failed" "$log" | tail -1)
gates_known=$(grep -E "^gates: .* reset cycles and" "$log" | tail -1)
gates_rtl=$(grep -E "^gates: .* cycles compared with the RTL" "$log" | tail -1)
cycles=$(grep -oE "^\[[0-9]+\]" "$log" | tail -1 | tr -d '[]')
grep -E "^\[[0-9]+\] (figure|block|stream sent|host stream sent|loopback block)" "$log" | sed "s/^/$name: /" | head -40
grep -E "^gates: " "$log" | sed "s/^/$name: /"
echo "$name: ${cycles:-0} cycles in $seconds s"

if [ "$status" -eq 0 ] && [ -n "$result" ] && echo "$result" | grep -q " 0 failed$" \
  && echo "$gates_known" | grep -q " 0 with an unknown control output, 0 in reset not low$" \
  && echo "$gates_rtl" | grep -q " 0 mismatches$"; then
  echo "$name: passed ($result)"
  exit 0
fi
grep -E "FAIL|ASSERTION|error|Error|fatal" "$log" | head -30 | sed 's/^/  /'
echo "$name: FAILED (exit $status${result:+, $result}), see $log"
exit 1

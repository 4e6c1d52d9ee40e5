#!/usr/bin/env bash
# Top-level tests on the RTL in Poppy with every bound checker and the C model over
# DPI-C: each test once in four states from unknown registers, and once with the
# design in two states from a random start. A listed run is excused only when its
# entry names each of its failures.
set -uo pipefail

work=$1
top=$2
model_dir=$3
tb_list=$4
libs=$5
tests=$6
shift 6
lists=("$@")

root=$(pwd)
jobs=${JOBS:-2}
[ "$jobs" -ge 1 ] 2>/dev/null || jobs=1
seed=${SEED:-1}
limit=${SIM_ASSERT_TIMEOUT:-600}
poppy=${POPPY:-poppy}
start=$(date +%s)

say() {
  echo "[$(($(date +%s) - start)) s] $*"
}

# Refuse to pass without the tools
for tool in "$poppy" slang python3 timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "sim-assert: FAILED, $tool is not on PATH"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

mkdir -p "$work"
work=$(cd "$work" && pwd)

# The sources come from the file lists alone: the design, the macro models and the
# unit checkers (-f, paths from the top folder), the testbench (-F, paths from its
# list) and the unit folders as libraries, as in the Verilator build
sources=()
for list in "${lists[@]}"; do
  if [ ! -f "$list" ]; then
    echo "sim-assert: FAILED, no file list $list"
    echo "0 passed, 1 failed"
    exit 1
  fi
  sources+=(-f "$list")
done
sources+=(-F "$tb_list")
read -r -a lib_args <<<"$libs"
sources+=("${lib_args[@]}")
models=()
for source in "$model_dir"/*.c; do
  case "$source" in
    *_selftest.c) ;;
    *) models+=("$source") ;;
  esac
done

# Poppy keeps a dependency folder (.poppy-*.d) in the folder it starts in and leaves it
# behind when it is stopped, so each run starts in a folder of its own under the work
# folder. The lists are copied with absolute paths, because -f reads them from there.
absolute() {
  case "$1" in
    /*) echo "$1" ;;
    *) echo "$root/$1" ;;
  esac
}
rm -rf "$work/lists"
mkdir -p "$work/lists"
run_sources=()
for ((index = 0; index < ${#sources[@]}; index++)); do
  argument=${sources[index]}
  case "$argument" in
    -f)
      index=$((index + 1))
      copy="$work/lists/$index-$(basename "${sources[index]}")"
      sed -E "s|^([[:space:]]*)([^-+/[:space:]#])|\1$root/\2|" "${sources[index]}" >"$copy"
      run_sources+=(-f "$copy")
      ;;
    -F | -y)
      index=$((index + 1))
      run_sources+=("$argument" "$(absolute "${sources[index]}")")
      ;;
    *) run_sources+=("$argument") ;;
  esac
done
run_models=()
for source in "${models[@]}"; do
  run_models+=("$(absolute "$source")")
done

# Two forms of each test: NAME in four states from unknown registers, and NAME-rand
# with the design (every instance of the top and what is bound into it) in two states
# from a random start, which Poppy's help asks to check against a four-state run
runs=()
for test in $tests; do
  runs+=("$test" "$test-rand")
done

poppy_version=$("$poppy" --version 2>&1 | head -1)
say "sim-assert: ${#runs[@]} runs of $(echo $tests | wc -w) tests, $jobs at a time, seed $seed, $poppy_version"
say "sim-assert: logs in ${work#"$root"/}"

# Every concurrent assertion of the lists, and where it runs. slang elaborates the
# same sources without a top, so that a module nothing instantiates or binds becomes a
# top of its own and shows as compiled but not run.
scan_verdict=fail
if slang "${sources[@]}" --ast-json "$work/ast.json" --ast-json-source-info -q >"$work/scan.log" 2>&1; then
  if python3 "$root/tools/sim_assert_scan.py" "$work/ast.json" --top tb --table "$work/operators.tsv" \
    >>"$work/scan.log" 2>&1; then
    scan_verdict=pass
  fi
else
  echo "scan: FAILED, slang could not elaborate the sources" >>"$work/scan.log"
fi
rm -f "$work/ast.json"
sed 's/^/  /' "$work/scan.log" | grep -v "^  *$"

for run in "${runs[@]}"; do
  rm -f "$work/$run".{log,verdict,group,result}
done

# Stop the running simulations when the runner is stopped, because each runs in a
# process group of its own
stop_all() {
  local group
  for group in "$work"/*.group; do
    [ -f "$group" ] && kill -TERM -- "-$(cat "$group")" 2>/dev/null
  done
  exit 130
}
trap stop_all INT TERM

# Run one test into its own log, and judge it by the exit code and the closing line
run_one() {
  local run=$1 test=${1%-rand} began status verdict result cycles two_state=()
  local log="$work/$run.log"
  if [ "$run" != "$test" ]; then
    two_state=(--two-state="random:$seed" --two-state-module "$top")
  fi
  local folder="$work/run/$run"
  began=$(date +%s)
  say "sim/$run: started"
  rm -rf "$folder"
  mkdir -p "$folder"
  if [ ! -f "$root/dv/tests/$test.test" ]; then
    echo "sim-assert: no test dv/tests/$test.test" >"$log"
    status=2
  else
    # Each simulation takes one core, and a unique or priority case that no item
    # matches on known values is an error, as in Verilator with --assert
    (
      cd "$folder" || exit 2
      exec timeout --kill-after=30 "$limit" "$poppy" sim --timescale 1ns/1ps "${run_sources[@]}" \
        "${run_models[@]}" --c-include "$(absolute "$model_dir")" --top tb --seed "$seed" --threads 1 \
        --build-threads 1 --violations error "${two_state[@]}" \
        +test="$test" $(cat "$root/dv/tests/$test.test")
    ) >"$log" 2>&1 </dev/null &
    echo $! >"$work/$run.group"
    wait $!
    status=$?
    rm -f "$work/$run.group"
    if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
      echo "sim/$run: stopped after the limit of $limit s" >>"$log"
    fi
  fi
  result=$(grep -E "^$test: [0-9]+ passed, [0-9]+ failed$" "$log" | tail -1)
  cycles=$(grep -oE "^\[[0-9]+\]" "$log" | tail -1 | tr -d '[]')
  if [ "$status" -eq 0 ] && echo "$result" | grep -q " 0 failed$"; then
    verdict=pass
  else
    verdict=fail
  fi
  echo "$verdict" >"$work/$run.verdict"
  echo "exit $status, ${result:-no closing line}, ${cycles:-0} cycles" >"$work/$run.result"
  echo "$(($(date +%s) - began))" >"$work/$run.seconds"
  say "sim/$run: ${verdict}ed in $(($(date +%s) - began)) s (exit $status, ${result:-no closing line}, ${cycles:-0} cycles)"
}

# Longest first, so that the workers end together: the time of the last run counts
# first, then the block count of the test
ordered=()
mapfile -t ordered < <(
  for run in "${runs[@]}"; do
    seconds=$(cat "$work/$run.seconds" 2>/dev/null)
    blocks=$(grep -o -e '+blocks=[0-9]*' "$root/dv/tests/${run%-rand}.test" 2>/dev/null | head -1 | cut -d= -f2)
    echo "${seconds:-0} ${blocks:-0} $run"
  done | sort -s -k1,1nr -k2,2nr | cut -d' ' -f3
)

declare -A running=()
queue=("${ordered[@]}")
while [ "${#queue[@]}" -gt 0 ] || [ "${#running[@]}" -gt 0 ]; do
  while [ "${#queue[@]}" -gt 0 ] && [ "${#running[@]}" -lt "$jobs" ]; do
    run_one "${queue[0]}" &
    running[$!]=${queue[0]}
    queue=("${queue[@]:1}")
  done
  ended=
  wait -n -p ended "${!running[@]}"
  [ -n "$ended" ] || break
  unset "running[$ended]"
done
wait
say "sim-assert: all runs ended"

# Verdicts in the order given, each failure with the lines that tell why
passed=0
failed=0
xfailed=0
judge() {
  local name=$1 verdict=$2 detail=$3 log=$4
  if [ "$verdict" = pass ]; then
    passed=$((passed + 1))
    echo "== sim/$name: PASS ($detail)"
    return
  fi
  if python3 "$root/scripts/known_issues.py" --excuses "sim/$name" "$log"; then
    xfailed=$((xfailed + 1))
    echo "== sim/$name: FAIL, listed known issue ($detail), log ${log#"$root"/}"
  else
    failed=$((failed + 1))
    echo "== sim/$name: FAIL ($detail), log ${log#"$root"/}"
  fi
  grep -E "ASSERTION|ERROR|Error|error:|FAIL|fatal|violation|stopped after" "$log" | head -20 | sed 's/^/  /'
  tail -5 "$log" | sed 's/^/  | /'
}
judge scan "$scan_verdict" "$(tail -1 "$work/scan.log")" "$work/scan.log"
for run in "${runs[@]}"; do
  judge "$run" "$(cat "$work/$run.verdict" 2>/dev/null || echo fail)" "$(cat "$work/$run.result" 2>/dev/null)" \
    "$work/$run.log"
done
say "sim-assert: done"
echo "sim: $xfailed listed known issues failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

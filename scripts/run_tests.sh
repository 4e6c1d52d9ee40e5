#!/usr/bin/env bash
# Test runner with a summary; a listed test fails the run unless its entry names each failure
set -u
mode=$1
shift
root=$(cd "$(dirname "$0")/.." && pwd)
jobs=${JOBS:-$(nproc)}
[ "$jobs" -ge 1 ] 2>/dev/null || jobs=1
limit=${TEST_TIMEOUT:-3600}
logs="$root/build/logs"
start=$(date +%s)

# Split the names by kind. Mode all adds the model cross-check and takes the
# unit names before -- and the top-level names after it.
units=()
tops=()
case "$mode" in
  units) units=("$@") ;;
  top) tops=("$@") ;;
  all)
    while [ "$#" -gt 0 ] && [ "$1" != -- ]; do
      units+=("$1")
      shift
    done
    [ "$#" -gt 0 ] && shift
    tops=("$@")
    ;;
  *)
    echo "run_tests.sh: unknown mode $mode" >&2
    exit 2
    ;;
esac
mkdir -p "$logs/units" "$logs/top" "$logs/model"
for name in "${units[@]}"; do
  rm -f "$logs/units/$name".{log,verdict,group}
done
for name in "${tops[@]}" build; do
  rm -f "$logs/top/$name".{log,verdict,group}
done
rm -f "$logs/model/check".{log,verdict,group}

say() {
  echo "[$(($(date +%s) - start)) s] $*"
}

# Stop the running tests when the runner is stopped, because each runs in a
# process group of its own
stop_all() {
  local group
  for group in "$logs"/*/*.group; do
    [ -f "$group" ] && kill -TERM -- "-$(cat "$group")" 2>/dev/null
  done
  exit 130
}
trap stop_all INT TERM

# Run one task into its own log, and leave its verdict beside it. A task that
# outlives the limit, twice as long for the top-level build, is stopped with
# its whole process group and fails.
run_task() {
  local task=$1 kind=${1%%/*} name=${1#*/} began status verdict target make_jobs=2 task_limit=$limit
  case "$task" in
    model/check) target=model-check ;;
    top/build) target=tb-build make_jobs=$jobs task_limit=$((2 * limit)) ;;
    top/*) target="test-top-$name" ;;
    units/*) target="test-unit-$name" ;;
  esac
  [ "$jobs" -ge 2 ] || make_jobs=1
  began=$(date +%s)
  say "$task: started"
  timeout --kill-after=30 "$task_limit" make -C "$root" --no-print-directory "$target" JOBS="$make_jobs" \
    > "$logs/$kind/$name.log" 2>&1 < /dev/null &
  echo $! > "$logs/$kind/$name.group"
  wait $!
  status=$?
  rm -f "$logs/$kind/$name.group"
  if [ "$status" -eq 0 ]; then
    verdict=pass
  else
    verdict=fail
    if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
      echo "$task: stopped after the limit of $task_limit s" >> "$logs/$kind/$name.log"
    fi
  fi
  echo "$verdict" > "$logs/$kind/$name.verdict"
  echo "$(($(date +%s) - began))" > "$logs/$kind/$name.seconds"
  say "$task: ended, ${verdict}ed in $(($(date +%s) - began)) s"
}

# Order tests longest first, so that the workers end together. A test's time
# in the last run counts first, then its block count.
longest_first() {
  local kind=$1 name seconds blocks
  shift
  for name in "$@"; do
    seconds=$(cat "$logs/$kind/$name.seconds" 2>/dev/null)
    blocks=$(grep -o -e '+blocks=[0-9]*' "$root/dv/tests/$name.test" 2>/dev/null | head -1 | cut -d= -f2)
    echo "${seconds:-0} ${blocks:-0} $name"
  done | sort -s -k1,1nr -k2,2nr | cut -d' ' -f3
}

# The top-level tests share one testbench build with every core, which starts
# first because the longest tests wait for it. The model cross-check and the
# unit tests, each building its own testbench with two compile jobs, since
# verilating, linking and simulating use one core each, take half the workers
# while that build runs and all of them after it.
queue=()
[ "$mode" = all ] && queue+=(model/check)
[ "${#tops[@]}" -gt 0 ] && queue=(top/build "${queue[@]}")
if [ "${#units[@]}" -gt 0 ]; then
  mapfile -t ordered < <(longest_first units "${units[@]}")
  queue+=("${ordered[@]/#/units/}")
fi
say "$mode: ${#units[@]} unit and ${#tops[@]} top-level tests, $jobs at a time, logs in build/logs"
declare -A task_of=()
tb_built=no
workers=$jobs
if [ "${#tops[@]}" -gt 0 ]; then
  workers=$((jobs / 2 + 1))
fi
while [ "${#queue[@]}" -gt 0 ] || [ "${#task_of[@]}" -gt 0 ]; do
  while [ "${#queue[@]}" -gt 0 ] && [ "${#task_of[@]}" -lt "$workers" ]; do
    run_task "${queue[0]}" &
    task_of[$!]=${queue[0]}
    queue=("${queue[@]:1}")
  done
  ended=
  wait -n -p ended "${!task_of[@]}"
  [ -n "$ended" ] || break
  task=${task_of[$ended]}
  unset "task_of[$ended]"

  # The top-level tests go ahead of the unit tests once their testbench is built
  if [ "$task" = top/build ]; then
    workers=$jobs
    if [ "$(cat "$logs/top/build.verdict" 2>/dev/null)" = pass ]; then
      tb_built=yes
      mapfile -t ordered < <(longest_first top "${tops[@]}")
      queue=("${ordered[@]/#/top/}" "${queue[@]}")
    else
      tb_built=failed
    fi
  fi
done
wait
say "$mode: all tests ended"

# Print every log in the order given, then the summaries
status=0
if [ "$mode" = all ]; then
  echo "== model-check"
  cat "$logs/model/check.log" 2>/dev/null
  if [ "$(cat "$logs/model/check.verdict" 2>/dev/null)" = pass ]; then
    echo "== model-check: PASS"
  else
    echo "== model-check: FAIL"
    status=1
  fi
fi

summarize() {
  local kind=$1 name passed=0 failed=0 xfailed=0
  shift
  for name in "$@"; do
    echo "== $kind/$name"
    cat "$logs/$kind/$name.log" 2>/dev/null
    if [ "$(cat "$logs/$kind/$name.verdict" 2>/dev/null)" = pass ]; then
      passed=$((passed + 1))
      echo "== $kind/$name: PASS"
    elif python3 "$root/scripts/known_issues.py" --excuses "$kind/$name" "$logs/$kind/$name.log"; then
      xfailed=$((xfailed + 1))
      echo "== $kind/$name: FAIL (listed known issue)"
    else
      failed=$((failed + 1))
      echo "== $kind/$name: FAIL"
    fi
  done
  echo "$kind: $xfailed listed known issues failed"
  echo "$kind: $passed passed, $failed failed"
  [ "$failed" -eq 0 ]
}

if [ "${#units[@]}" -gt 0 ]; then
  summarize units "${units[@]}" || status=1
fi
if [ "${#tops[@]}" -gt 0 ]; then
  if [ "$tb_built" = yes ]; then
    summarize top "${tops[@]}" || status=1
  else
    echo "== top: testbench build FAILED"
    cat "$logs/top/build.log" 2>/dev/null
    echo "top: 0 passed, ${#tops[@]} failed"
    status=1
  fi
fi
exit "$status"

#!/usr/bin/env bash
# Run a list of tests through make and summarize; known issues do not fail the run
set -u
kind=$1
shift
root=$(cd "$(dirname "$0")/.." && pwd)
jobs=${JOBS:-$(nproc)}
logs=$(mktemp -d)
trap 'rm -rf "$logs"' EXIT

# run one test into its own log, and leave its verdict beside it
run_one() {
  local name=$1 target
  if [ "$kind" = units ]; then target="test-unit-$name"; else target="test-top-$name"; fi
  if make -C "$root" --no-print-directory "$target" > "$logs/$name.log" 2>&1; then
    echo pass > "$logs/$name.verdict"
  else
    echo fail > "$logs/$name.verdict"
  fi
}

# run one test in the foreground, its progress shown as it runs
run_shown() {
  local name=$1
  make -C "$root" --no-print-directory "test-unit-$name" 2>&1 | tee "$logs/$name.log"
  if [ "${PIPESTATUS[0]}" -eq 0 ]; then echo pass; else echo fail; fi > "$logs/$name.verdict"
}

# Top-level tests share one testbench build, so build it once and run the tests side by side.
# Unit tests each build their own testbench with every core, so they run one at a time.
if [ "$kind" = top ] && [ "$#" -gt 0 ]; then
  echo "== $kind: building the testbench"
  make -C "$root" --no-print-directory tb-build || { echo "$kind: 0 passed, $# failed"; exit 1; }
  echo "== $kind: running $# tests, $jobs at a time"
  running=0
  for name in "$@"; do
    run_one "$name" &
    running=$((running + 1))
    if [ "$running" -ge "$jobs" ]; then
      wait -n
      running=$((running - 1))
    fi
  done
  wait
fi

passed=0
failed=0
xfailed=0
for name in "$@"; do
  echo "== $kind/$name"
  if [ "$kind" = top ]; then cat "$logs/$name.log"; else run_shown "$name"; fi
  if [ "$(cat "$logs/$name.verdict")" = pass ]; then
    passed=$((passed + 1))
    echo "== $kind/$name: PASS"
  elif python3 "$root/scripts/known_issues.py" --has "$kind/$name"; then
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

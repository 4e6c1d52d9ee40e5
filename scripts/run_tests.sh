#!/usr/bin/env bash
# Run a list of tests through make and summarize; known issues do not fail the run
set -u
kind=$1
shift
root=$(cd "$(dirname "$0")/.." && pwd)
passed=0
failed=0
xfailed=0
for name in "$@"; do
  if [ "$kind" = units ]; then target="test-unit-$name"; else target="test-top-$name"; fi
  echo "== $kind/$name"
  if make -C "$root" --no-print-directory "$target"; then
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

#!/usr/bin/env bash
# Synthesis run with its log and summary
set -euo pipefail

top=$1
out_dir=$2
threads=$3
libraries=$4
dont_use=$5
sdc=$6
shift 6

mkdir -p "$out_dir"
rm -f "$out_dir/report.txt" "$out_dir/$top.v"

# Synthesize, keeping the inner stages for the equivalence check
echo "synth: $top at $threads threads, log in $out_dir/synth.log"
if ! gatesyn tools/synth.tcl "$top" "$out_dir" "$threads" "$libraries" "$dont_use" "$sdc" "$@" \
  >"$out_dir/synth.log" 2>&1; then
  grep -E "^(ERROR|Error)" "$out_dir/synth.log" | head -20 || true
  echo "synth: FAILED, see $out_dir/synth.log"
  exit 1
fi

# Summarize, with the timing estimate that counts the repairs of layout
test -s "$out_dir/report.txt"
grep -o "the clock of .*, by an estimate of the layout" "$out_dir/synth.log" | sed 's/^/layout_estimate /' \
  >>"$out_dir/report.txt" || true
grep -E "^Warning" "$out_dir/synth.log" | sort | uniq -c | sort -rn | head -5 | sed 's/^/synth: /' || true

# Group the failing endpoints by unit and by start and end register
sed -n '/^failing endpoints:$/,/^end of failing endpoints$/p' "$out_dir/synth.log" |
  awk -f tools/synth_groups.awk >"$out_dir/failing.txt"
failing=$(awk '$1 == "endpoints" {print $2}' "$out_dir/failing.txt")
echo "failing_endpoints ${failing:-0}" >>"$out_dir/report.txt"
sed 's/^/synth: /' "$out_dir/report.txt"
head -25 "$out_dir/failing.txt" | sed 's/^/synth: /'

#!/usr/bin/env bash
# Elaboration check of the whole design
set -uo pipefail

top=$1
out_dir=$2
rtl_list=$3
model_list=$4
shift 4
macros=("$@")

mkdir -p "$out_dir"
log="$out_dir/lint.log"
record="$out_dir/lint.json"
rm -f "$log" "$record"

# Refuse to pass without the tool
if ! command -v gatesyn >/dev/null 2>&1; then
  echo "elab: FAILED, gatesyn is not on PATH"
  exit 1
fi

# Keep the macro models as black boxes
boxes=()
for macro in "${macros[@]}"; do
  boxes+=(--blackbox "$macro")
done

echo "elab: gatesyn lint of $top"
gatesyn --run-record "$record" lint --top "$top" --rules chip --no-latches "${boxes[@]}" \
  -f "$rtl_list" -f "$model_list" >"$log" 2>&1
status=$?

# Judge by the run record, which must agree with the exit code
python3 - "$record" "$status" "$log" "$top" <<'PYTHON'
import json
import sys

record_path, status, log_path, top = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
try:
    with open(record_path) as handle:
        record = json.load(handle)
    end = record["end"]
    code = record["exit_code"]
    warnings = record["counts"]["warnings"]
    reasons = record["reasons"]
    checks = {check["name"]: check["state"] for check in record["checks"]}
except (OSError, ValueError, KeyError, TypeError) as error:
    print(f"elab: FAILED, the lint report cannot be read ({error}), see {log_path}")
    sys.exit(1)

if code != status:
    print(f"elab: FAILED, lint exit {status} disagrees with its record ({code}), see {log_path}")
    sys.exit(1)

if end == "pass" and status == 0 and checks.get("lint_rules") == "pass":
    print(f"elab: passed, {top} has no latch, loop, undriven or multiply driven net ({warnings} warnings)")
    sys.exit(0)

with open(log_path, errors="replace") as handle:
    findings = [line.rstrip() for line in handle if not line.startswith(("generated-by", "Note:"))]
for line in findings[:40]:
    print("  " + line)
if len(findings) > 40:
    print(f"  ... {len(findings) - 40} more lines")
summary = "; ".join(f'{reason["code"]} {reason["detail"]}' for reason in reasons) or end
print(f"elab: FAILED ({summary}), see {log_path}")
sys.exit(1)
PYTHON

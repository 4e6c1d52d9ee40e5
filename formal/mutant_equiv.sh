#!/usr/bin/env bash
# Equivalence proof of one mutant, chosen by the file it mutates
set -uo pipefail

id=$1
root=$(cd "$(dirname "$0")/.." && pwd)
file=$(awk -F '\t' -v id="$id" '$1 == id { print $5 }' "$root/dv/mutants/mutants.tsv")

case "$file" in
  rtl/buf/sam_buf.sv) exec bash "$root/formal/buf_mutant_equiv.sh" "$@" ;;
  rtl/seq/sam_seq_slots.sv) exec bash "$root/formal/slots_mutant_equiv.sh" "$@" ;;
  rtl/ing/sam_ing_flag.sv) exec bash "$root/formal/flag_mutant_equiv.sh" "$@" ;;
  *)
    echo "mutant-equiv $id: FAILED, no equivalence harness for ${file:-a missing row}"
    exit 1
    ;;
esac

#!/usr/bin/env bash
# Equivalence proof of one mutant, chosen by the file it mutates
set -uo pipefail

id=$1
root=$(cd "$(dirname "$0")/.." && pwd)
work=${2:-$root/build/formal/mutant-$id}
file=$(awk -F '\t' -v id="$id" '$1 == id { print $5 }' "$root/dv/mutants/mutants.tsv")

case "$id:$file" in
  *:rtl/buf/sam_buf.sv) exec bash "$root/formal/buf_mutant_equiv.sh" "$@" ;;
  *:rtl/seq/sam_seq_slots.sv)
    exec bash "$root/formal/miter_mutant_equiv.sh" "$id" "$work" "$file" sam_seq_slots_equiv_top "" \
      "$root/rtl/pkg/sam_gf_tables_pkg.sv" "$root/rtl/pkg/sam_pkg.sv" "$root/rtl/seq/sam_seq_pkg.sv" \
      "$root/rtl/seq/sam_seq_record.sv" "$root/rtl/seq/sam_seq_offer.sv" "$root/rtl/seq/sam_seq_entry.sv" \
      "$root/rtl/seq/sam_seq_banks.sv"
    ;;
  *:rtl/ing/sam_ing_flag.sv)
    exec bash "$root/formal/miter_mutant_equiv.sh" "$id" "$work" "$file" sam_ing_flag_equiv_top \
      ", under the ingest write rule of the pair word" "$root/rtl/pkg/sam_gf_tables_pkg.sv" "$root/rtl/pkg/sam_pkg.sv" \
      "$root/rtl/if/sam_rflag_if.sv" "$root/formal/sam_ram_sp_box.sv"
    ;;
  *:rtl/seq/sam_seq_retain.sv)
    exec bash "$root/formal/miter_mutant_equiv.sh" "$id" "$work" "$file" sam_seq_retain_equiv_top \
      ", with the exact map compared from the first copy on" "$root/rtl/pkg/sam_gf_tables_pkg.sv" \
      "$root/rtl/pkg/sam_pkg.sv" "$root/rtl/seq/sam_seq_pkg.sv"
    ;;
  *:rtl/fmt/sam_fmt_rwq.sv)
    exec bash "$root/formal/miter_mutant_equiv.sh" "$id" "$work" "$file" sam_fmt_rwq_equiv_top "" \
      "$root/rtl/pkg/sam_gf_tables_pkg.sv" "$root/rtl/pkg/sam_pkg.sv"
    ;;
  *)
    echo "mutant-equiv $id: FAILED, no equivalence harness for ${file:-a missing row}"
    exit 1
    ;;
esac

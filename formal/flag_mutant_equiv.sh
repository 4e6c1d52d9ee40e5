#!/usr/bin/env bash
# Equivalence of a row flag table mutant with the product under the ingest write rule
set -uo pipefail

id=$1
root=$(cd "$(dirname "$0")/.." && pwd)
work=${2:-$root/build/formal/mutant-$id}
rm -rf "$work"
mkdir -p "$work"

# Write the mutated flag tables under their own name
if ! grep -qP "^$id\t[^\t]*\t[^\t]*\t[^\t]*\trtl/ing/sam_ing_flag.sv\t" "$root/dv/mutants/mutants.tsv"; then
  echo "mutant-equiv $id: FAILED, the row does not mutate rtl/ing/sam_ing_flag.sv"
  exit 1
fi
python3 "$root/scripts/mutants.py" apply "$id" "$work/sam_ing_flag_mutant.sv" || exit 1
sed -i 's/^module sam_ing_flag$/module sam_ing_flag_mutant/' "$work/sam_ing_flag_mutant.sv"
if ! grep -q '^module sam_ing_flag_mutant$' "$work/sam_ing_flag_mutant.sv"; then
  echo "mutant-equiv $id: FAILED, module header of the mutant not found"
  exit 1
fi

# Prove the miter by k-induction, with the tables replaced by their inputs
cat >"$work/equiv.sby" <<SBY
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top sam_ing_flag_equiv_top sam_gf_tables_pkg.sv sam_pkg.sv sam_rflag_if.sv sam_ram_sp_box.sv sam_ing_flag.sv sam_ing_flag_mutant.sv sam_ing_flag_equiv_top.sv
prep -top sam_ing_flag_equiv_top
flatten
setundef -undriven -anyseq
opt -fast

[files]
$root/rtl/pkg/sam_gf_tables_pkg.sv
$root/rtl/pkg/sam_pkg.sv
$root/rtl/if/sam_rflag_if.sv
$root/rtl/ing/sam_ing_flag.sv
$root/formal/sam_ram_sp_box.sv
$root/formal/sam_ing_flag_equiv_top.sv
$work/sam_ing_flag_mutant.sv
SBY

echo "mutant-equiv $id: k-induction of rtl/ing/sam_ing_flag.sv beside its mutant, under the ingest write rule"
if (cd "$work" && sby -f -d "$work/proof" equiv.sby >"$work/equiv.log" 2>&1); then
  echo "mutant-equiv $id: equivalent, $(grep -a -m1 -o 'successful proof by k-induction' "$work/equiv.log")"
else
  grep -a -E "DONE|failed assertion|ERROR" "$work/equiv.log" | tail -3 | sed 's/^/  /'
  echo "mutant-equiv $id: FAILED, see $work/equiv.log"
  exit 1
fi

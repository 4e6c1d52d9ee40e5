#!/usr/bin/env bash
# Equivalence of a sequencer slots mutant with the product at the module's ports
set -uo pipefail

id=$1
root=$(cd "$(dirname "$0")/.." && pwd)
work=${2:-$root/build/formal/mutant-$id}
rm -rf "$work"
mkdir -p "$work"

# Write the mutated slots module under its own name
if ! grep -qP "^$id\t[^\t]*\t[^\t]*\t[^\t]*\trtl/seq/sam_seq_slots.sv\t" "$root/dv/mutants/mutants.tsv"; then
  echo "mutant-equiv $id: FAILED, the row does not mutate rtl/seq/sam_seq_slots.sv"
  exit 1
fi
python3 "$root/scripts/mutants.py" apply "$id" "$work/sam_seq_slots_mutant.sv" || exit 1
sed -i 's/^module sam_seq_slots$/module sam_seq_slots_mutant/' "$work/sam_seq_slots_mutant.sv"
if ! grep -q '^module sam_seq_slots_mutant$' "$work/sam_seq_slots_mutant.sv"; then
  echo "mutant-equiv $id: FAILED, module header of the mutant not found"
  exit 1
fi

# Prove the miter by k-induction. The harness asserts every register pair equal, so that
# the induction needs no deeper unrolling than two steps.
cat >"$work/equiv.sby" <<SBY
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top sam_seq_slots_equiv_top sam_gf_tables_pkg.sv sam_pkg.sv sam_seq_pkg.sv sam_seq_slots.sv sam_seq_slots_mutant.sv sam_seq_slots_equiv_top.sv
prep -top sam_seq_slots_equiv_top
flatten
memory_map
setundef -undriven -anyseq
opt -fast

[files]
$root/rtl/pkg/sam_gf_tables_pkg.sv
$root/rtl/pkg/sam_pkg.sv
$root/rtl/seq/sam_seq_pkg.sv
$root/rtl/seq/sam_seq_slots.sv
$root/formal/sam_seq_slots_equiv_top.sv
$work/sam_seq_slots_mutant.sv
SBY

echo "mutant-equiv $id: k-induction of rtl/seq/sam_seq_slots.sv beside its mutant"
if (cd "$work" && sby -f -d "$work/proof" equiv.sby >"$work/equiv.log" 2>&1); then
  echo "mutant-equiv $id: equivalent, $(grep -a -m1 -o 'successful proof by k-induction' "$work/equiv.log")"
else
  grep -a -E "DONE|failed assertion|ERROR" "$work/equiv.log" | tail -3 | sed 's/^/  /'
  echo "mutant-equiv $id: FAILED, see $work/equiv.log"
  exit 1
fi

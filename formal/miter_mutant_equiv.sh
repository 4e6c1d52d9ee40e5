#!/usr/bin/env bash
# Equivalence of a module's mutant with the product, as a miter proved by k-induction
set -uo pipefail

id=$1
work=$(realpath -m "$2")
file=$3
harness=$4
note=$5
shift 5
sources=("$@")
root=$(cd "$(dirname "$0")/.." && pwd)
module=$(basename "$file" .sv)
rm -rf "$work"
mkdir -p "$work"

# Write the mutated module under its own name
if ! grep -qP "^$id\t[^\t]*\t[^\t]*\t[^\t]*\t$file\t" "$root/dv/mutants/mutants.tsv"; then
  echo "mutant-equiv $id: FAILED, the row does not mutate $file"
  exit 1
fi
python3 "$root/scripts/mutants.py" apply "$id" "$work/${module}_mutant.sv" || exit 1
sed -i "s/^module $module\$/module ${module}_mutant/" "$work/${module}_mutant.sv"
if ! grep -q "^module ${module}_mutant\$" "$work/${module}_mutant.sv"; then
  echo "mutant-equiv $id: FAILED, module header of the mutant not found"
  exit 1
fi

# Prove the miter by k-induction. Each harness asserts the register pairs that its
# induction needs, so two steps of unrolling are enough.
names=()
for source in "${sources[@]}" "$root/$file" "$root/formal/$harness.sv"; do
  names+=("$(basename "$source")")
done
names+=("${module}_mutant.sv")
{
  printf '[options]\nmode prove\ndepth 2\n\n[engines]\nsmtbmc bitwuzla\n\n[script]\n'
  printf 'read_slang --top %s %s\n' "$harness" "${names[*]}"
  printf 'prep -top %s\nflatten\nmemory_map\nsetundef -undriven -anyseq\nopt -fast\n\n[files]\n' "$harness"
  printf '%s\n' "${sources[@]}" "$root/$file" "$root/formal/$harness.sv" "$work/${module}_mutant.sv"
} >"$work/equiv.sby"

echo "mutant-equiv $id: k-induction of $file beside its mutant$note"
if (cd "$work" && sby -f -d "$work/proof" equiv.sby >"$work/equiv.log" 2>&1); then
  echo "mutant-equiv $id: equivalent, $(grep -a -m1 -o 'successful proof by k-induction' "$work/equiv.log")"
else
  grep -a -E "DONE|failed assertion|ERROR" "$work/equiv.log" | tail -3 | sed 's/^/  /'
  echo "mutant-equiv $id: FAILED, see $work/equiv.log"
  exit 1
fi

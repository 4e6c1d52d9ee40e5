#!/usr/bin/env bash
# Equivalence of a buffer mutant with the product under the buffer's port rules
set -uo pipefail

id=$1
root=$(cd "$(dirname "$0")/.." && pwd)
work=${2:-$root/build/formal/mutant-$id}
rm -rf "$work"
mkdir -p "$work"

# Write the mutated buffer, which must be the row's file
if ! grep -qP "^$id\trtl/buf/sam_buf.sv\t|^$id\t[^\t]*\t[^\t]*\t[^\t]*\trtl/buf/sam_buf.sv\t" "$root/dv/mutants/mutants.tsv"; then
  echo "mutant-equiv $id: FAILED, the row does not mutate rtl/buf/sam_buf.sv"
  exit 1
fi
python3 "$root/scripts/mutants.py" apply "$id" "$work/sam_buf.sv" || exit 1

# Read the product and the mutant, each inside the same flat wrapper, with the slice
# banks as black boxes. The word selects are left out of the matching, so that only the
# registers and outputs must agree.
rtl="$root/rtl"
common="$rtl/pkg/sam_gf_tables_pkg.sv $rtl/pkg/sam_pkg.sv $rtl/if/sam_bufport_if.sv \
$rtl/if/sam_corr_if.sv $rtl/if/sam_bufstat_if.sv $rtl/if/sam_stat_if.sv \
$rtl/ram/models/sam_ram_macro_model.sv $rtl/ram/models/fakeram_256x128.sv $rtl/ram/sam_ram_sp.sv \
$rtl/buf/sam_buf_corr.sv $rtl/buf/sam_buf_skid.sv $rtl/buf/sam_buf_bank.sv"
top="$root/formal/sam_buf_equiv_top.sv"
printf 'u_buf.drain_word\nu_buf.syn_word\n' >"$work/blacklist.txt"
cat >"$work/equiv.ys" <<YOSYS
read_slang --top sam_buf_equiv_top --blackboxed-module sam_buf_bank $common $rtl/buf/sam_buf.sv $top
prep -top sam_buf_equiv_top
rename sam_buf_equiv_top gold
design -stash gold
read_slang --top sam_buf_equiv_top --blackboxed-module sam_buf_bank $common $work/sam_buf.sv $top
prep -top sam_buf_equiv_top
rename sam_buf_equiv_top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
read_verilog -lib $root/formal/sam_buf_bank_box.v
equiv_make -blacklist $work/blacklist.txt gold gate equiv
hierarchy -top equiv
equiv_struct
cutpoint -blackbox
equiv_simple -seq 3
equiv_induct -seq 3
equiv_status -assert
YOSYS

echo "mutant-equiv $id: yosys equivalence of rtl/buf/sam_buf.sv and its mutant"
if yosys -q -l "$work/equiv.log" "$work/equiv.ys" >/dev/null 2>&1; then
  echo "mutant-equiv $id: equivalent ($(grep -a -m1 -E 'Found [0-9]+ unproven' "$work/equiv.log" | sed 's/Found //;s/ unproven.*//') points proved)"
else
  grep -a -E "ERROR|unproven" "$work/equiv.log" | tail -3 | sed 's/^/  /'
  echo "mutant-equiv $id: FAILED, see $work/equiv.log"
  exit 1
fi

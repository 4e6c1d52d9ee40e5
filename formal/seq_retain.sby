# Retained slot: never allocated or offered while retained or combining, released once per
# retention and only by its combine while owned, and one retention at a time. The decoder offer
# keeps block order. By induction

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top sam_seq_retain_formal --blackboxed-module sam_ram_sp sam_gf_tables_pkg.sv sam_pkg.sv sam_seq_pkg.sv sam_ram_macro_model.sv fakeram7_64x256.sv sam_ram_sp.sv sam_seq_record.sv sam_seq_offer.sv sam_seq_entry.sv sam_seq_banks.sv sam_seq_slots.sv sam_seq_retain.sv sam_seq_store.sv sam_seq_entry_checker.sv sam_seq_retain_formal.sv
prep -top sam_seq_retain_formal
cutpoint -blackbox
flatten
memory_map
setundef -undriven -anyseq
setundef -anyseq
opt -fast

[files]
../rtl/pkg/sam_gf_tables_pkg.sv
../rtl/pkg/sam_pkg.sv
../rtl/seq/sam_seq_pkg.sv
../rtl/ram/models/sam_ram_macro_model.sv
../rtl/ram/models/fakeram7_64x256.sv
../rtl/ram/sam_ram_sp.sv
../rtl/seq/sam_seq_record.sv
../rtl/seq/sam_seq_offer.sv
../rtl/seq/sam_seq_entry.sv
../rtl/seq/sam_seq_banks.sv
../rtl/seq/sam_seq_slots.sv
../rtl/seq/sam_seq_retain.sv
../rtl/seq/sam_seq_store.sv
../rtl/seq/sam_seq_entry_checker.sv
sam_seq_slots_harness.svh
sam_seq_retain_formal.sv

# Sequencer slots: one queued block per held slot, ordered pointers, a bounded queue and every
# dropped block counted once, bounded at 20 cycles

[options]
mode bmc
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang --top sam_seq_slots_formal sam_gf_tables_pkg.sv sam_pkg.sv sam_seq_pkg.sv sam_seq_record.sv sam_seq_offer.sv sam_seq_entry.sv sam_seq_banks.sv sam_seq_slots.sv sam_seq_slots_formal.sv
prep -top sam_seq_slots_formal
flatten
memory_map
setundef -undriven -anyseq
setundef -anyseq
opt -fast

[files]
../rtl/pkg/sam_gf_tables_pkg.sv
../rtl/pkg/sam_pkg.sv
../rtl/seq/sam_seq_pkg.sv
../rtl/seq/sam_seq_record.sv
../rtl/seq/sam_seq_offer.sv
../rtl/seq/sam_seq_entry.sv
../rtl/seq/sam_seq_banks.sv
../rtl/seq/sam_seq_slots.sv
sam_seq_slots_harness.svh
sam_seq_slots_formal.sv

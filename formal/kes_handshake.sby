# Solver results: an offer is held, unchanged with its tags, until taken, and two results of different contexts leave in priority order, proved by induction

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top sam_kes_formal sam_gf_tables_pkg.sv sam_pkg.sv sam_blkctx_if.sv sam_coljob_if.sv sam_keyeq_if.sv sam_stat_if.sv sam_kes_start.sv sam_kes_front.sv sam_kes_core.sv sam_kes.sv sam_kes_formal.sv
prep -top sam_kes_formal
flatten
memory_map
setundef -undriven -anyseq
setundef -anyseq
opt -fast

[files]
../rtl/pkg/sam_gf_tables_pkg.sv
../rtl/pkg/sam_pkg.sv
../rtl/if/sam_blkctx_if.sv
../rtl/if/sam_coljob_if.sv
../rtl/if/sam_keyeq_if.sv
../rtl/if/sam_stat_if.sv
../rtl/kes/sam_kes_start.sv
../rtl/kes/sam_kes_front.sv
../rtl/kes/sam_kes_core.sv
../rtl/kes/sam_kes.sv
sam_kes_formal.sv

# Correction engine: every correction lands exactly once, bounded at 12 cycles

[options]
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --top sam_buf_corr_formal sam_gf_tables_pkg.sv sam_pkg.sv sam_buf_corr.sv sam_buf_corr_formal.sv
prep -top sam_buf_corr_formal
flatten
memory_map
setundef -undriven -anyseq
setundef -anyseq
opt -fast

[files]
../rtl/pkg/sam_gf_tables_pkg.sv
../rtl/pkg/sam_pkg.sv
../rtl/buf/sam_buf_corr.sv
sam_buf_corr_formal.sv

# Rewrite queue: every entry popped once in push order unless purged, proved by induction

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top sam_fmt_rwq_formal sam_gf_tables_pkg.sv sam_pkg.sv sam_fmt_rwq.sv sam_fmt_rwq_formal.sv
prep -top sam_fmt_rwq_formal
flatten
memory_map
setundef -undriven -anyseq
setundef -anyseq
opt -fast

[files]
../rtl/pkg/sam_gf_tables_pkg.sv
../rtl/pkg/sam_pkg.sv
../rtl/fmt/sam_fmt_rwq.sv
sam_fmt_rwq_formal.sv

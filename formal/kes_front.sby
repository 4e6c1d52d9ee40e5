# Solver front stage: the rows fed to the erasure steps are the chosen map, each once, with the count and choice of the rule, proved by induction at depth 6

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top sam_kes_front_formal sam_gf_tables_pkg.sv sam_pkg.sv sam_kes_start.sv sam_kes_front.sv sam_kes_front_formal.sv
prep -top sam_kes_front_formal
flatten
memory_map
setundef -undriven -anyseq
setundef -anyseq
opt -fast

[files]
../rtl/pkg/sam_gf_tables_pkg.sv
../rtl/pkg/sam_pkg.sv
../rtl/kes/sam_kes_start.sv
../rtl/kes/sam_kes_front.sv
sam_kes_front_formal.sv

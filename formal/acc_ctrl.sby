# Accumulator control: a row is added at most once per slice and only after ingest accepted it into the block that holds or waits for the accumulator, bounded at 15 cycles, which reaches the adds of the first eight slices of a row

[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 15
cover: mode cover
cover: depth 24

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang --top sam_csyn_acc_ctrl_formal sam_gf_tables_pkg.sv sam_pkg.sv sam_csyn_acc_ctrl.sv sam_csyn_acc_ctrl_formal.sv
prep -top sam_csyn_acc_ctrl_formal
flatten
memory_map
setundef -undriven -anyseq
setundef -anyseq
opt -fast

[files]
../rtl/pkg/sam_gf_tables_pkg.sv
../rtl/pkg/sam_pkg.sv
../rtl/csyn/sam_csyn_acc_ctrl.sv
sam_csyn_acc_ctrl_formal.sv

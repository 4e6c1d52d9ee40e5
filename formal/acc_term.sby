# Accumulator term products: every output byte equals byte * alpha^(j(254 - r)), zero for row 255, for every row, byte, lane and power j. Each product equals the package multiplier of the byte and a power from antilogs built by doubling 1, and that multiplier equals a shift-and-reduce product for every pair of bytes. The pipeline has no feedback, so the check at step 2 of a 3-step run from any state covers every input

[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 3
cover: mode cover
cover: depth 3

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang --top sam_csyn_acc_term_formal sam_gf_tables_pkg.sv sam_pkg.sv sam_csyn_acc_term.sv sam_csyn_acc_term_formal.sv
prep -top sam_csyn_acc_term_formal
flatten
memory_map
setundef -undriven -anyseq
setundef -anyseq
opt -fast

[files]
../rtl/pkg/sam_gf_tables_pkg.sv
../rtl/pkg/sam_pkg.sv
../rtl/csyn/sam_csyn_acc_term.sv
sam_csyn_acc_term_formal.sv

# Column syndrome updates: each lands exactly once in its column, seen as soon as its own bank is idle, unless a clear kills it, bounded at 9 cycles

[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 9
cover: mode cover
cover: depth 6

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang --top sam_csyn_upd_formal sam_gf_tables_pkg.sv sam_pkg.sv sam_csyn_upd.sv sam_csyn_upd_formal.sv
prep -top sam_csyn_upd_formal
flatten
memory_map
setundef -undriven -anyseq
setundef -anyseq
opt -fast
splitcells
opt_clean
opt -fast

[files]
../rtl/pkg/sam_gf_tables_pkg.sv
../rtl/pkg/sam_pkg.sv
../rtl/csyn/sam_csyn_upd.sv
sam_csyn_upd_formal.sv

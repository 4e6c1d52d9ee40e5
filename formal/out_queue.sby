# Drain descriptor queue: descriptors leave in push order with their own fields and words, proved by induction

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top sam_out_queue_formal sam_gf_tables_pkg.sv sam_pkg.sv sam_ram_macro_model.sv fakeram7_64x256.sv sam_ram_sp.sv sam_out_queue.sv sam_out_queue_formal.sv
prep -top sam_out_queue_formal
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
../rtl/ram/models/sam_ram_macro_model.sv
../rtl/ram/models/fakeram7_64x256.sv
../rtl/ram/sam_ram_sp.sv
../rtl/out/sam_out_queue.sv
sam_out_queue_formal.sv

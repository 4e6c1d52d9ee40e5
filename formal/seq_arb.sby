# Sequencer engine arbitration: one table load in flight, jobs and handshakes kept to their own
# context, contention won by the priority context, by induction

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --top sam_seq_arb_formal sam_gf_tables_pkg.sv sam_pkg.sv sam_colreq_if.sv sam_rowjob_if.sv sam_seq_arb.sv sam_seq_arb_formal.sv
prep -top sam_seq_arb_formal
flatten
memory_map
setundef -undriven -anyseq
setundef -anyseq
opt -fast

[files]
../rtl/pkg/sam_gf_tables_pkg.sv
../rtl/pkg/sam_pkg.sv
../rtl/if/sam_colreq_if.sv
../rtl/if/sam_rowjob_if.sv
../rtl/seq/sam_seq_arb.sv
sam_seq_arb_formal.sv

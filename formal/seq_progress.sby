# Sequencer progress: every block taken ends within 126 cycles at cap 3, by induction

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top sam_seq_progress_formal sam_gf_tables_pkg.sv sam_pkg.sv sam_seq_pkg.sv sam_colreq_if.sv sam_verdict_if.sv sam_corr_if.sv sam_rowjob_if.sv sam_rowres_if.sv sam_seq_ffs.sv sam_seq_ctx.sv sam_seq_flags.sv sam_seq_post.sv sam_seq_pass.sv sam_seq_dec.sv sam_seq_progress_formal.sv
prep -top sam_seq_progress_formal
flatten
memory_map
setundef -undriven -anyseq
setundef -anyseq
opt -fast

[files]
../rtl/pkg/sam_gf_tables_pkg.sv
../rtl/pkg/sam_pkg.sv
../rtl/seq/sam_seq_pkg.sv
../rtl/if/sam_colreq_if.sv
../rtl/if/sam_verdict_if.sv
../rtl/if/sam_corr_if.sv
../rtl/if/sam_rowjob_if.sv
../rtl/if/sam_rowres_if.sv
../rtl/seq/sam_seq_ffs.sv
../rtl/seq/sam_seq_ctx.sv
../rtl/seq/sam_seq_flags.sv
../rtl/seq/sam_seq_post.sv
../rtl/seq/sam_seq_pass.sv
../rtl/seq/sam_seq_dec.sv
sam_seq_progress_formal.sv

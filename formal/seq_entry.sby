# Sequencer entry with two decode contexts: one block per cycle, into a free context while
# fewer contexts than DECODE.CONTEXTS are busy, context 0 first, and kept by the context that
# took it, by induction

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top sam_seq_entry_formal --blackboxed-module sam_seq_slots --blackboxed-module sam_seq_hold --blackboxed-module sam_seq_retain --blackboxed-module sam_seq_srcmap --blackboxed-module sam_seq_deadline --blackboxed-module sam_seq_store --blackboxed-module sam_seq_ctx --blackboxed-module sam_seq_flags --blackboxed-module sam_seq_post sam_gf_tables_pkg.sv sam_pkg.sv sam_seq_pkg.sv sam_ram_macro_model.sv fakeram7_64x256.sv sam_ram_sp.sv sam_blkctx_if.sv sam_bufstat_if.sv sam_cfg_if.sv sam_colreq_if.sv sam_corr_if.sv sam_desc_if.sv sam_rowjob_if.sv sam_rowres_if.sv sam_slot_if.sv sam_stat_if.sv sam_synpass_if.sv sam_verdict_if.sv sam_seq_ffs.sv sam_seq_ctx.sv sam_seq_flags.sv sam_seq_post.sv sam_seq_record.sv sam_seq_offer.sv sam_seq_entry.sv sam_seq_banks.sv sam_seq_slots.sv sam_seq_hold.sv sam_seq_store.sv sam_seq_retain.sv sam_seq_srcmap.sv sam_seq_deadline.sv sam_seq_close.sv sam_seq_accum.sv sam_seq_pass.sv sam_seq_dec.sv sam_seq_arb.sv sam_seq.sv sam_seq_entry_checker.sv sam_seq_entry_formal.sv
prep -top sam_seq_entry_formal
cutpoint -blackbox
flatten
memory_map
setundef -undriven -anyseq
setundef -anyseq
opt -fast

[files]
../rtl/pkg/sam_gf_tables_pkg.sv
../rtl/pkg/sam_pkg.sv
../rtl/seq/sam_seq_pkg.sv
../rtl/ram/models/sam_ram_macro_model.sv
../rtl/ram/models/fakeram7_64x256.sv
../rtl/ram/sam_ram_sp.sv
../rtl/if/sam_blkctx_if.sv
../rtl/if/sam_bufstat_if.sv
../rtl/if/sam_cfg_if.sv
../rtl/if/sam_colreq_if.sv
../rtl/if/sam_corr_if.sv
../rtl/if/sam_desc_if.sv
../rtl/if/sam_rowjob_if.sv
../rtl/if/sam_rowres_if.sv
../rtl/if/sam_slot_if.sv
../rtl/if/sam_stat_if.sv
../rtl/if/sam_synpass_if.sv
../rtl/if/sam_verdict_if.sv
../rtl/seq/sam_seq_ffs.sv
../rtl/seq/sam_seq_ctx.sv
../rtl/seq/sam_seq_flags.sv
../rtl/seq/sam_seq_post.sv
../rtl/seq/sam_seq_record.sv
../rtl/seq/sam_seq_offer.sv
../rtl/seq/sam_seq_entry.sv
../rtl/seq/sam_seq_banks.sv
../rtl/seq/sam_seq_slots.sv
../rtl/seq/sam_seq_hold.sv
../rtl/seq/sam_seq_store.sv
../rtl/seq/sam_seq_retain.sv
../rtl/seq/sam_seq_srcmap.sv
../rtl/seq/sam_seq_deadline.sv
../rtl/seq/sam_seq_close.sv
../rtl/seq/sam_seq_accum.sv
../rtl/seq/sam_seq_pass.sv
../rtl/seq/sam_seq_dec.sv
../rtl/seq/sam_seq_arb.sv
../rtl/seq/sam_seq.sv
../rtl/seq/sam_seq_entry_checker.sv
sam_seq_entry_formal.sv

../../../rtl/pkg/sam_gf_tables_pkg.sv
../../../rtl/pkg/sam_pkg.sv
../../../rtl/seq/sam_seq_pkg.sv
../../../rtl/if/sam_blkctx_if.sv
../../../rtl/if/sam_bufstat_if.sv
../../../rtl/if/sam_cfg_if.sv
../../../rtl/if/sam_colreq_if.sv
../../../rtl/if/sam_corr_if.sv
../../../rtl/if/sam_desc_if.sv
../../../rtl/if/sam_rowjob_if.sv
../../../rtl/if/sam_rowres_if.sv
../../../rtl/if/sam_slot_if.sv
../../../rtl/if/sam_stat_if.sv
../../../rtl/if/sam_synpass_if.sv
../../../rtl/if/sam_verdict_if.sv
../../../rtl/ram/sam_ram_sp.sv
../../../rtl/ram/models/fakeram_256x128.sv
../../../rtl/ram/models/fakeram7_256x256.sv
../../../rtl/ram/models/fakeram7_64x256.sv
../../../rtl/ram/models/fakeram7_2048x39.sv
../../../rtl/seq/sam_seq_ffs.sv
../../../rtl/seq/sam_seq_ctx.sv
../../../rtl/seq/sam_seq_flags.sv
../../../rtl/seq/sam_seq_post.sv
../../../rtl/seq/sam_seq_record.sv
../../../rtl/seq/sam_seq_accum.sv
../../../rtl/seq/sam_seq_offer.sv
../../../rtl/seq/sam_seq_entry.sv
../../../rtl/seq/sam_seq_banks.sv
../../../rtl/seq/sam_seq_slots.sv
../../../rtl/seq/sam_seq_hold.sv
../../../rtl/seq/sam_seq_store.sv
../../../rtl/seq/sam_seq_retain.sv
../../../rtl/seq/sam_seq_srcmap.sv
../../../rtl/seq/sam_seq_deadline.sv
../../../rtl/seq/sam_seq_pass.sv
../../../rtl/seq/sam_seq_dec.sv
../../../rtl/seq/sam_seq_arb.sv
../../../rtl/seq/sam_seq.sv
../../../rtl/seq/sam_seq_checker.sv
../../../rtl/seq/sam_seq_dec_checker.sv
../../../rtl/seq/sam_seq_ctx_checker.sv
../../../rtl/seq/sam_seq_bind.sv
../../../rtl/seq/sam_seq_flags_checker.sv
../../../rtl/seq/sam_seq_retain_checker.sv
../sam_unit_pkg.sv
seq_tb_pkg.sv
tb.sv

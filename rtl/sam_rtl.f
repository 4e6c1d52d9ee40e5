rtl/pkg/sam_gf_tables_pkg.sv
rtl/pkg/sam_pkg.sv
rtl/seq/sam_seq_pkg.sv
rtl/if/sam_bufport_if.sv
rtl/if/sam_bufstat_if.sv
rtl/if/sam_blkctx_if.sv
rtl/if/sam_cfg_if.sv
rtl/if/sam_coljob_if.sv
rtl/if/sam_colreq_if.sv
rtl/if/sam_corr_if.sv
rtl/if/sam_desc_if.sv
rtl/if/sam_dtd_if.sv
rtl/if/sam_keyeq_if.sv
rtl/if/sam_rowjob_if.sv
rtl/if/sam_rowres_if.sv
rtl/if/sam_rstrd_if.sv
rtl/if/sam_slot_if.sv
rtl/if/sam_stat_if.sv
rtl/if/sam_synpass_if.sv
rtl/if/sam_verdict_if.sv
rtl/if/sam_wrow_if.sv
rtl/if/sam_stage_if.sv
rtl/if/sam_rstwr_if.sv
rtl/if/sam_rflag_if.sv
rtl/if/sam_accin_if.sv
rtl/if/sam_accho_if.sv
rtl/ram/sam_ram_sp.sv
rtl/ing/sam_ing_pool.sv
rtl/ing/sam_ing_rst.sv
rtl/ing/sam_ing_syn.sv
rtl/ing/sam_ing_walk.sv
rtl/ing/sam_ing_stage.sv
rtl/ing/sam_ing_flag.sv
rtl/ing/sam_ing_acc.sv
rtl/ing/sam_ing.sv
rtl/dtd/sam_dtd.sv
rtl/buf/sam_buf_bank.sv
rtl/buf/sam_buf_corr.sv
rtl/buf/sam_buf_skid.sv
rtl/buf/sam_buf.sv
rtl/csyn/sam_csyn_horner.sv
rtl/csyn/sam_csyn_job.sv
rtl/csyn/sam_csyn_copy.sv
rtl/csyn/sam_csyn_rowsyn.sv
rtl/csyn/sam_csyn_flagmap.sv
rtl/csyn/sam_csyn_take.sv
rtl/csyn/sam_csyn_columns.sv
rtl/csyn/sam_csyn_hand.sv
rtl/csyn/sam_csyn_sparse.sv
rtl/csyn/sam_csyn_pass.sv
rtl/csyn/sam_csyn_upd.sv
rtl/csyn/sam_csyn_acc_term.sv
rtl/csyn/sam_csyn_acc_ctrl.sv
rtl/csyn/sam_csyn_acc_stage.sv
rtl/csyn/sam_csyn_acc_store.sv
rtl/csyn/sam_csyn_acc.sv
rtl/csyn/sam_csyn.sv
rtl/kes/sam_kes_front.sv
rtl/kes/sam_kes_core.sv
rtl/kes/sam_kes.sv
rtl/chf/sam_chf_search.sv
rtl/chf/sam_chf.sv
rtl/row/sam_row_fork.sv
rtl/row/sam_row_locator.sv
rtl/row/sam_row_solve.sv
rtl/row/sam_row_table.sv
rtl/row/sam_row_update.sv
rtl/row/sam_row.sv
rtl/seq/sam_seq_ctx.sv
rtl/seq/sam_seq_flags.sv
rtl/seq/sam_seq_ffs.sv
rtl/seq/sam_seq_deadline.sv
rtl/seq/sam_seq_pass.sv
rtl/seq/sam_seq_dec.sv
rtl/seq/sam_seq_arb.sv
rtl/seq/sam_seq_post.sv
rtl/seq/sam_seq_record.sv
rtl/seq/sam_seq_accum.sv
rtl/seq/sam_seq_offer.sv
rtl/seq/sam_seq_entry.sv
rtl/seq/sam_seq_banks.sv
rtl/seq/sam_seq_slots.sv
rtl/seq/sam_seq_hold.sv
rtl/seq/sam_seq_store.sv
rtl/seq/sam_seq_retain.sv
rtl/seq/sam_seq_srcmap.sv
rtl/seq/sam_seq.sv
rtl/out/sam_out_pack.sv
rtl/out/sam_out_queue.sv
rtl/out/sam_out.sv
rtl/csr/sam_csr.sv
rtl/enc/sam_enc_pack.sv
rtl/enc/sam_enc_c1.sv
rtl/enc/sam_enc_c2.sv
rtl/enc/sam_enc_state.sv
rtl/enc/sam_enc_queue.sv
rtl/enc/sam_enc.sv
rtl/fmt/sam_fmt_vfy.sv
rtl/fmt/sam_fmt_send.sv
rtl/fmt/sam_fmt_rwq.sv
rtl/fmt/sam_fmt_close.sv
rtl/fmt/sam_fmt_table.sv
rtl/fmt/sam_fmt.sv
rtl/top/sam_bufport_mux.sv
rtl/top/sam_desc_mux.sv
rtl/top/sam_top.sv

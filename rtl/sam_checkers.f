rtl/ing/sam_ing_checker.sv
rtl/ing/sam_ing_pool_checker.sv
rtl/ing/sam_ing_walk_checker.sv
rtl/ing/sam_ing_stage_checker.sv
rtl/ing/sam_ing_flag_checker.sv
rtl/ing/sam_ing_acc_checker.sv
rtl/dtd/sam_dtd_checker.sv
rtl/buf/sam_buf_bank_checker.sv
rtl/buf/sam_buf_checker.sv
rtl/buf/sam_buf_corr_checker.sv
rtl/csyn/sam_csyn_checker.sv
rtl/csyn/sam_csyn_job_checker.sv
rtl/csyn/sam_csyn_pass_checker.sv
rtl/csyn/sam_csyn_columns_checker.sv
rtl/csyn/sam_csyn_copy_checker.sv
rtl/csyn/sam_csyn_flagmap_checker.sv
rtl/csyn/sam_csyn_take_checker.sv
rtl/csyn/sam_csyn_rowsyn_checker.sv
rtl/csyn/sam_csyn_upd_checker.sv
rtl/csyn/sam_csyn_acc_checker.sv
rtl/csyn/sam_csyn_acc_term_checker.sv
rtl/kes/sam_kes_checker.sv
rtl/kes/sam_kes_core_checker.sv
rtl/chf/sam_chf_checker.sv
rtl/row/sam_row_checker.sv
rtl/row/sam_row_fork_checker.sv
rtl/seq/sam_seq_bind.sv
rtl/seq/sam_seq_checker.sv
rtl/seq/sam_seq_dec_checker.sv
rtl/seq/sam_seq_ctx_checker.sv
rtl/seq/sam_seq_entry_checker.sv
rtl/seq/sam_seq_flags_checker.sv
rtl/seq/sam_seq_retain_checker.sv
rtl/out/sam_out_checker.sv
rtl/out/sam_out_queue_checker.sv
rtl/csr/sam_csr_checker.sv
rtl/enc/sam_enc_checker.sv
rtl/top/sam_bufport_mux_checker.sv
rtl/top/sam_desc_mux_checker.sv
rtl/top/sam_corr_slot_checker.sv
rtl/fmt/sam_fmt_checker.sv
rtl/csyn/sam_csyn_flow_checker.sv

../../../rtl/pkg/sam_gf_tables_pkg.sv
../../../rtl/pkg/sam_pkg.sv
../../../rtl/if/sam_bufport_if.sv
../../../rtl/if/sam_synpass_if.sv
../../../rtl/if/sam_blkctx_if.sv
../../../rtl/if/sam_colreq_if.sv
../../../rtl/if/sam_coljob_if.sv
../../../rtl/if/sam_verdict_if.sv
../../../rtl/if/sam_corr_if.sv
../../../rtl/if/sam_stage_if.sv
../../../rtl/if/sam_rstwr_if.sv
../../../rtl/if/sam_rflag_if.sv
../../../rtl/if/sam_accin_if.sv
../../../rtl/if/sam_accho_if.sv
../../../rtl/if/sam_stat_if.sv
../../../rtl/ram/models/fakeram7_256x256.sv
../../../rtl/ram/sam_ram_sp.sv
../../../rtl/csyn/sam_csyn_horner.sv
../../../rtl/csyn/sam_csyn_copy.sv
../../../rtl/csyn/sam_csyn_rowsyn.sv
../../../rtl/csyn/sam_csyn_flagmap.sv
../../../rtl/csyn/sam_csyn_take.sv
../../../rtl/csyn/sam_csyn_columns.sv
../../../rtl/seq/sam_seq_ffs.sv
../../../rtl/csyn/sam_csyn_hand.sv
../../../rtl/csyn/sam_csyn_sparse.sv
../../../rtl/csyn/sam_csyn_pass.sv
../../../rtl/csyn/sam_csyn_upd.sv
../../../rtl/csyn/sam_csyn_acc_term.sv
../../../rtl/csyn/sam_csyn_acc_ctrl.sv
../../../rtl/csyn/sam_csyn_acc_stage.sv
../../../rtl/csyn/sam_csyn_acc_store.sv
../../../rtl/csyn/sam_csyn_acc.sv
../../../rtl/csyn/sam_csyn_job.sv
../../../rtl/csyn/sam_csyn.sv
../../../rtl/csyn/sam_csyn_checker.sv
../../../rtl/csyn/sam_csyn_pass_checker.sv
../../../rtl/csyn/sam_csyn_columns_checker.sv
../../../rtl/csyn/sam_csyn_copy_checker.sv
../../../rtl/csyn/sam_csyn_flagmap_checker.sv
../../../rtl/csyn/sam_csyn_take_checker.sv
../../../rtl/csyn/sam_csyn_rowsyn_checker.sv
../../../rtl/csyn/sam_csyn_upd_checker.sv
../../../rtl/csyn/sam_csyn_acc_checker.sv
../../../rtl/csyn/sam_csyn_acc_term_checker.sv
../../../rtl/csyn/sam_csyn_job_checker.sv
../../../rtl/csyn/sam_csyn_flow_checker.sv
../sam_unit_pkg.sv
../sam_unit_ctx_pkg.sv
tb.sv

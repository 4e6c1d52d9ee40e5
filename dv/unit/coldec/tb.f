../../../rtl/pkg/sam_gf_tables_pkg.sv
../../../rtl/pkg/sam_pkg.sv
../../../rtl/if/sam_blkctx_if.sv
../../../rtl/if/sam_coljob_if.sv
../../../rtl/if/sam_keyeq_if.sv
../../../rtl/if/sam_corr_if.sv
../../../rtl/if/sam_verdict_if.sv
../../../rtl/if/sam_stat_if.sv
../../../rtl/kes/sam_kes_start.sv
../../../rtl/kes/sam_kes_front.sv
../../../rtl/kes/sam_kes_core.sv
../../../rtl/kes/sam_kes.sv
../../../rtl/kes/sam_kes_checker.sv
../../../rtl/kes/sam_kes_core_checker.sv
../../../rtl/chf/sam_chf_search.sv
../../../rtl/chf/sam_chf.sv
../../../rtl/chf/sam_chf_checker.sv
../sam_unit_pkg.sv
../sam_unit_ctx_pkg.sv
sam_coldec_tb_pkg.sv
tb.sv
sam_coldec_ref.c

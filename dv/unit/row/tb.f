../../../rtl/pkg/sam_gf_tables_pkg.sv
../../../rtl/pkg/sam_pkg.sv
../../../rtl/if/sam_blkctx_if.sv
../../../rtl/if/sam_rstrd_if.sv
../../../rtl/if/sam_rowjob_if.sv
../../../rtl/if/sam_rowres_if.sv
../../../rtl/if/sam_corr_if.sv
../../../rtl/row/sam_row_locator.sv
../../../rtl/row/sam_row_update.sv
../../../rtl/row/sam_row_table.sv
../../../rtl/row/sam_row_solve.sv
../../../rtl/row/sam_row_fork.sv
../../../rtl/row/sam_row.sv
../../../rtl/row/sam_row_checker.sv
../../../rtl/row/sam_row_fork_checker.sv
../sam_unit_pkg.sv
../sam_unit_ctx_pkg.sv
tb.sv

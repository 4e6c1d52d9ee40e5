+incdir+.
../../../rtl/pkg/sam_gf_tables_pkg.sv
../../../rtl/pkg/sam_pkg.sv
../../../rtl/if/sam_bufport_if.sv
../../../rtl/if/sam_corr_if.sv
../../../rtl/if/sam_bufstat_if.sv
../../../rtl/if/sam_stat_if.sv
../../../rtl/ram/models/sam_ram_macro_model.sv
../../../rtl/ram/models/fakeram_256x128.sv
../../../rtl/ram/sam_ram_sp.sv
../../../rtl/buf/sam_buf_corr.sv
../../../rtl/buf/sam_buf_skid.sv
../../../rtl/buf/sam_buf_bank.sv
../../../rtl/buf/sam_buf.sv
../../../rtl/buf/sam_buf_checker.sv
../../../rtl/buf/sam_buf_bank_checker.sv
../../../rtl/buf/sam_buf_corr_checker.sv
../sam_unit_pkg.sv
tb.sv

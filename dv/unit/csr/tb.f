../../../rtl/pkg/sam_gf_tables_pkg.sv
../../../rtl/pkg/sam_pkg.sv
../../../rtl/if/sam_cfg_if.sv
../../../rtl/if/sam_stat_if.sv
../../../rtl/if/sam_dtd_if.sv
../../../rtl/csr/sam_csr.sv
../../../rtl/csr/sam_csr_checker.sv
../sam_unit_pkg.sv
tb.sv

../../../rtl/pkg/sam_gf_tables_pkg.sv
../../../rtl/pkg/sam_pkg.sv
../../../rtl/if/sam_accin_if.sv
../../../rtl/if/sam_accho_if.sv
../../../rtl/if/sam_stat_if.sv
../../../rtl/csyn/sam_csyn_acc_term.sv
../../../rtl/csyn/sam_csyn_acc_ctrl.sv
../../../rtl/csyn/sam_csyn_acc_stage.sv
../../../rtl/csyn/sam_csyn_acc_store.sv
../../../rtl/csyn/sam_csyn_acc.sv
../../../rtl/csyn/sam_csyn_acc_checker.sv
../../../rtl/csyn/sam_csyn_acc_term_checker.sv
../sam_unit_pkg.sv
tb.sv

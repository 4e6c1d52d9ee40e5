../../../rtl/pkg/sam_gf_tables_pkg.sv
../../../rtl/pkg/sam_pkg.sv
../../../rtl/if/sam_bufport_if.sv
../../../rtl/if/sam_rstrd_if.sv
../../../rtl/if/sam_slot_if.sv
../../../rtl/if/sam_dtd_if.sv
../../../rtl/if/sam_cfg_if.sv
../../../rtl/if/sam_stat_if.sv
../../../rtl/if/sam_stage_if.sv
../../../rtl/if/sam_rstwr_if.sv
../../../rtl/if/sam_rflag_if.sv
../../../rtl/if/sam_accin_if.sv
../../../rtl/ram/sam_ram_sp.sv
../../../rtl/ram/models/fakeram7_2048x39.sv
../../../rtl/ram/models/fakeram_256x128.sv
../../../rtl/ram/models/fakeram7_256x256.sv
../../../rtl/ram/models/fakeram7_64x256.sv
../../../rtl/ing/sam_ing_syn.sv
../../../rtl/ing/sam_ing_rst.sv
../../../rtl/ing/sam_ing_pool.sv
../../../rtl/ing/sam_ing_walk.sv
../../../rtl/ing/sam_ing_stage.sv
../../../rtl/ing/sam_ing_flag.sv
../../../rtl/ing/sam_ing_acc.sv
../../../rtl/ing/sam_ing.sv
../../../rtl/ing/sam_ing_checker.sv
../../../rtl/ing/sam_ing_pool_checker.sv
../../../rtl/ing/sam_ing_walk_checker.sv
../../../rtl/ing/sam_ing_stage_checker.sv
../../../rtl/ing/sam_ing_flag_checker.sv
../../../rtl/ing/sam_ing_acc_checker.sv
../sam_unit_pkg.sv
tb.sv

../../../rtl/pkg/sam_gf_tables_pkg.sv
../../../rtl/pkg/sam_pkg.sv
../../../rtl/if/sam_desc_if.sv
../../../rtl/if/sam_bufport_if.sv
../../../rtl/ram/sam_ram_sp.sv
../../../rtl/ram/models/sam_ram_macro_model.sv
../../../rtl/ram/models/fakeram7_64x256.sv
../../../rtl/out/sam_out_queue.sv
../../../rtl/out/sam_out_pack.sv
../../../rtl/out/sam_out.sv
../../../rtl/out/sam_out_checker.sv
../../../rtl/out/sam_out_queue_checker.sv
../sam_unit_pkg.sv
tb.sv

../../model/sam_model_pkg.sv
../../model/sam_gf.c
../../model/sam_codec.c
../../model/sam_channel.c
../../model/sam_decoder.c
../../model/sam_dtd.c
../../../rtl/pkg/sam_gf_tables_pkg.sv
../../../rtl/pkg/sam_pkg.sv
../../../rtl/if/sam_cfg_if.sv
../../../rtl/if/sam_wrow_if.sv
../../../rtl/if/sam_stat_if.sv
../../../rtl/ram/sam_ram_sp.sv
../../../rtl/ram/models/fakeram7_64x256.sv
../../../rtl/enc/sam_enc_pack.sv
../../../rtl/enc/sam_enc_c1.sv
../../../rtl/enc/sam_enc_c2.sv
../../../rtl/enc/sam_enc_state.sv
../../../rtl/enc/sam_enc_queue.sv
../../../rtl/enc/sam_enc.sv
../../../rtl/enc/sam_enc_checker.sv
../sam_unit_pkg.sv
tb.sv

+incdir+../buf
../../../rtl/pkg/sam_gf_tables_pkg.sv
../../../rtl/pkg/sam_pkg.sv
../../../rtl/if/sam_bufport_if.sv
../../../rtl/if/sam_corr_if.sv
../../../rtl/if/sam_bufstat_if.sv
../../../rtl/if/sam_cfg_if.sv
../../../rtl/if/sam_desc_if.sv
../../../rtl/if/sam_stat_if.sv
../../../rtl/if/sam_wrow_if.sv
../../../rtl/ram/models/fakeram_256x128.sv
../../../rtl/ram/models/fakeram7_2048x39.sv
../../../rtl/ram/sam_ram_sp.sv
../../../rtl/buf/sam_buf_corr.sv
../../../rtl/buf/sam_buf_skid.sv
../../../rtl/buf/sam_buf_bank.sv
../../../rtl/buf/sam_buf.sv
../../../rtl/buf/sam_buf_checker.sv
../../../rtl/buf/sam_buf_bank_checker.sv
../../../rtl/buf/sam_buf_corr_checker.sv
../../../rtl/ing/sam_ing_syn.sv
../../../rtl/fmt/sam_fmt_vfy.sv
../../../rtl/fmt/sam_fmt_send.sv
../../../rtl/fmt/sam_fmt_rwq.sv
../../../rtl/fmt/sam_fmt_close.sv
../../../rtl/fmt/sam_fmt_table.sv
../../../rtl/fmt/sam_fmt.sv
../../../rtl/fmt/sam_fmt_checker.sv
../../model/sam_model_pkg.sv
../sam_unit_pkg.sv
tb.sv
../../model/sam_gf.c
../../model/sam_codec.c
../../model/sam_channel.c
../../model/sam_decoder.c
../../model/sam_dtd.c

../../model/sam_model_pkg.sv
../../../rtl/pkg/sam_gf_tables_pkg.sv
../../../rtl/pkg/sam_pkg.sv
../sam_unit_pkg.sv
tb.sv
../../model/sam_gf.c
../../model/sam_codec.c
../../model/sam_channel.c
../../model/sam_decoder.c
../../model/sam_dtd.c
dpi_check.cpp

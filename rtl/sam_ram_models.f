rtl/ram/models/sam_ram_macro_model.sv
rtl/ram/models/fakeram_256x128.sv
rtl/ram/models/fakeram7_256x256.sv
rtl/ram/models/fakeram7_64x256.sv
rtl/ram/models/fakeram7_2048x39.sv

# Port ownership: buffer grants, responses, descriptors and slot releases reach only the selected path, proved by induction

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top sam_port_owner_formal sam_gf_tables_pkg.sv sam_pkg.sv sam_bufport_if.sv sam_desc_if.sv sam_bufport_mux.sv sam_desc_mux.sv sam_port_owner_formal.sv
prep -top sam_port_owner_formal
flatten
setundef -undriven -anyseq
setundef -anyseq
opt -fast

[files]
../rtl/pkg/sam_gf_tables_pkg.sv
../rtl/pkg/sam_pkg.sv
../rtl/if/sam_bufport_if.sv
../rtl/if/sam_desc_if.sv
../rtl/top/sam_bufport_mux.sv
../rtl/top/sam_desc_mux.sv
sam_port_owner_formal.sv

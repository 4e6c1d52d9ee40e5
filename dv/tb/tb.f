+incdir+.
+incdir+../unit/buf
../model/sam_model_pkg.sv
../checkers/sam_check_pkg.sv
../checkers/sam_axis_checker.sv
../checkers/sam_apb_checker.sv
../checkers/sam_block_checker.sv
../checkers/sam_checkers_bind.sv
sam_tb_if.sv
sam_tb_pkg.sv
sam_tb_probe.sv
sam_tb_cover.sv
sam_tb_front_cover.sv
sam_tb_combine_cover.sv
sam_tb_ctx_cover.sv
sam_tb_acc_cover.sv
sam_tb_bind.sv
sam_tb_retain_tap.sv
sam_tb_corr_tap.sv
tb.sv

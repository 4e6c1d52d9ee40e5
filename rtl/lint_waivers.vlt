`verilator_config
// Waivers for Verilator -Wall, each with its reason
// package constants are shared by all units and not every unit uses each
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/sam_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/sam_gf_tables_pkg.sv"
// slot and release flags read only by the bound sequencer checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/sam_seq_slots.sv" -match "*redo_state*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/sam_seq_hold.sv" -match "*release_wait*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/sam_seq.sv" -match "*'filling'*"
// rows fed to the solver cores, read only by the bound solver checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/kes/sam_kes.sv" -match "*front_row*"
// accumulator state flags read only by the bound accumulator checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/csyn/sam_csyn_acc_ctrl.sv" -match "*'acc_free'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csyn/sam_csyn_acc_ctrl.sv" -match "*'acc_open'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csyn/sam_csyn_acc_ctrl.sv" -match "*'acc_closed'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csyn/sam_csyn_acc_ctrl.sv" -match "*'acc_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csyn/sam_csyn_acc_ctrl.sv" -match "*'acc_handover'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csyn/sam_csyn_acc_ctrl.sv" -match "*'acc_drain'*"

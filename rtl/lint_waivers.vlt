`verilator_config
// Waivers for Verilator -Wall, each with its reason
// package constants are shared by all units and not every unit uses each
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/sam_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/sam_gf_tables_pkg.sv"
// slot and release flags read only by the bound sequencer checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/sam_seq_slots.sv" -match "*redo_state*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/sam_seq_hold.sv" -match "*release_wait*"
// rows fed to the solver cores, read only by the bound solver checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/kes/sam_kes.sv" -match "*front_row*"
// Accumulation fields whose other end (sequencer, registers, ingest and the pass side of the
// hand-over) is not connected yet. Remove each line once both ends are in the tree.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_synpass_if.sv" -match "*accum_pending*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_synpass_if.sv" -match "*accum_ready*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_synpass_if.sv" -match "*start_accum*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_cfg_if.sv" -match "*accum_enable*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_stat_if.sv" -match "*acc_fb_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_accho_if.sv" -match "*rd_data*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_accho_if.sv" -match "*mask*"
// accumulator state flags read only by the bound accumulator checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/csyn/sam_csyn_acc_ctrl.sv" -match "*'acc_free'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csyn/sam_csyn_acc_ctrl.sv" -match "*'acc_open'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csyn/sam_csyn_acc_ctrl.sv" -match "*'acc_closed'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csyn/sam_csyn_acc_ctrl.sv" -match "*'acc_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csyn/sam_csyn_acc_ctrl.sv" -match "*'acc_handover'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csyn/sam_csyn_acc_ctrl.sv" -match "*'acc_drain'*"

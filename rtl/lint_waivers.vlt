`verilator_config
// Waivers for Verilator -Wall, each with its reason
// package constants are shared by all units and not every unit uses each
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/sam_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/sam_gf_tables_pkg.sv"
// interface signals of the write path and of the re-decode whose driver or reader is still a
// skeleton, or is not yet wired in the top (staged rows and row syndrome write-back); remove
// each waiver once its units use the signal
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_cfg_if.sv" -match "*: 'mode_pending'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_cfg_if.sv" -match "*: 'wr_block'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_cfg_if.sv" -match "*: 'wr_block_we'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_cfg_if.sv" -match "*: 'retry_limit'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_cfg_if.sv" -match "*: 'vfy_timeout'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_cfg_if.sv" -match "*: 'hold_cycles'"
lint_off -rule UNDRIVEN -file "*rtl/if/sam_stat_if.sv" -match "*: 'rd_discard'"
lint_off -rule UNDRIVEN -file "*rtl/if/sam_stat_if.sv" -match "*: 'rd_idle'"
lint_off -rule UNDRIVEN -file "*rtl/if/sam_stat_if.sv" -match "*: 'staged'"
lint_off -rule UNDRIVEN -file "*rtl/if/sam_stat_if.sv" -match "*: 'redecoded'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_slot_if.sv" -match "*: 'stage_open'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_slot_if.sv" -match "*: 'stage_block'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_slot_if.sv" -match "*: 'release_valid'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_slot_if.sv" -match "*: 'release_slot'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_slot_if.sv" -match "*: 'newest_valid'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_slot_if.sv" -match "*: 'newest_block'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_synpass_if.sv" -match "*: 'start_redo'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_synpass_if.sv" -match "*: 'start_exact'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_synpass_if.sv" -match "*: 'done_redo'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_synpass_if.sv" -match "*: 'done_replaced'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_stage_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sam_rstwr_if.sv"

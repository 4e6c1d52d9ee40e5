// Configuration from the registers

interface sam_cfg_if;
  import sam_pkg::*;

  logic                         mode_write;
  hcount_t                      cap;
  logic        [DEADLINE_W-1:0] deadline;
  logic        [           8:0] vote_thr;
  logic        [     DTD_W-1:0] dtd_window;
  logic        [     DTD_W-1:0] dtd_dead_thr;
  logic        [     DTD_W-1:0] dtd_live_thr;
  logic                         flush;
  logic                         dtd_restart;
  logic                         mode_pending;
  blk_t                         wr_block;
  logic                         wr_block_we;
  retry_t                       retry_limit;
  logic        [DEADLINE_W-1:0] vfy_timeout;
  logic        [DEADLINE_W-1:0] hold_cycles;
  flag_limit_t                  flag_limit;
  logic                         retain_enable;
  logic                         retain_arm;
  logic                         retain_release;
  logic                         two_contexts;
  logic                         accum_enable;

  modport source(
      output mode_write,
      output cap,
      output deadline,
      output vote_thr,
      output dtd_window,
      output dtd_dead_thr,
      output dtd_live_thr,
      output flush,
      output dtd_restart,
      output mode_pending,
      output wr_block,
      output wr_block_we,
      output retry_limit,
      output vfy_timeout,
      output hold_cycles,
      output flag_limit,
      output retain_enable,
      output retain_arm,
      output retain_release,
      output two_contexts,
      output accum_enable
  );
  modport sink(
      input mode_write,
      input cap,
      input deadline,
      input vote_thr,
      input dtd_window,
      input dtd_dead_thr,
      input dtd_live_thr,
      input flush,
      input dtd_restart,
      input mode_pending,
      input wr_block,
      input wr_block_we,
      input retry_limit,
      input vfy_timeout,
      input hold_cycles,
      input flag_limit,
      input retain_enable,
      input retain_arm,
      input retain_release,
      input two_contexts,
      input accum_enable
  );
endinterface

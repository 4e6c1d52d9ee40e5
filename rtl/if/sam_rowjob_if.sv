// Row job, sequencer to row unit, with the row unit's pass-static inputs

interface sam_rowjob_if;
  import sam_pkg::*;

  logic      valid;
  logic      ready;
  row_t      row;
  slot_t     slot;
  ctx_t      ctx;
  row_mode_e mode;
  col_map_t  anchor;
  col_map_t  judged;
  logic [1:0] stall_num;
  col_t      stall_col0;
  col_t      stall_col1;
  logic      load_start;
  logic      load_done;
  ctx_t      load_ctx;
  slot_t     load_slot;

  modport source(
      output valid,
      output row,
      output slot,
      output ctx,
      output mode,
      output anchor,
      output judged,
      output stall_num,
      output stall_col0,
      output stall_col1,
      output load_start,
      output load_ctx,
      output load_slot,
      input ready,
      input load_done
  );
  modport sink(
      input valid,
      input row,
      input slot,
      input ctx,
      input mode,
      input anchor,
      input judged,
      input stall_num,
      input stall_col0,
      input stall_col1,
      input load_start,
      input load_ctx,
      input load_slot,
      output ready,
      output load_done
  );
endinterface

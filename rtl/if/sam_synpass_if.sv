// Syndrome pass control and column syndrome state, sequencer and syndrome store

interface sam_synpass_if;
  import sam_pkg::*;

  logic        start_valid;
  logic        start_ready;
  slot_t       start_slot;
  bank_t       start_bank;
  row_map_t    start_missing;
  logic        start_redo;
  row_map_t    start_exact;
  logic        start_combine;
  slot_t       start_src_slot;
  row_map_t    start_take;
  logic        start_accum;
  logic        done;
  bank_t       done_bank;
  logic        done_redo;
  row_map_t    done_replaced;
  row_map_t    done_taken;
  flag_count_t done_flagged;
  col_map_t    col_nz        [NUM_BANKS];
  logic        upd_busy      [NUM_BANKS];
  logic        accum_pending [NUM_SLOTS];
  logic        accum_ready   [NUM_SLOTS];

  modport control(
      output start_valid,
      output start_slot,
      output start_bank,
      output start_missing,
      output start_redo,
      output start_exact,
      output start_combine,
      output start_src_slot,
      output start_take,
      output start_accum,
      input start_ready,
      input done,
      input done_bank,
      input done_redo,
      input done_replaced,
      input done_taken,
      input done_flagged,
      input col_nz,
      input upd_busy,
      input accum_pending,
      input accum_ready
  );
  modport store(
      input start_valid,
      input start_slot,
      input start_bank,
      input start_missing,
      input start_redo,
      input start_exact,
      input start_combine,
      input start_src_slot,
      input start_take,
      input start_accum,
      output start_ready,
      output done,
      output done_bank,
      output done_redo,
      output done_replaced,
      output done_taken,
      output done_flagged,
      output col_nz,
      output upd_busy,
      output accum_pending,
      output accum_ready
  );
endinterface

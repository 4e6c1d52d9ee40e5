// Syndrome pass control and column syndrome state, sequencer and syndrome store

interface sam_synpass_if;
  import sam_pkg::*;

  logic     start_valid;
  logic     start_ready;
  slot_t    start_slot;
  bank_t    start_bank;
  row_map_t start_missing;
  logic     done;
  bank_t    done_bank;
  col_map_t col_nz [NUM_BANKS];
  logic     upd_busy;

  modport control(
      output start_valid,
      output start_slot,
      output start_bank,
      output start_missing,
      input start_ready,
      input done,
      input done_bank,
      input col_nz,
      input upd_busy
  );
  modport store(
      input start_valid,
      input start_slot,
      input start_bank,
      input start_missing,
      output start_ready,
      output done,
      output done_bank,
      output col_nz,
      output upd_busy
  );
endinterface

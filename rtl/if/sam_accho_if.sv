// Accumulator hand-over, syndrome pass to the accumulators

interface sam_accho_if;
  import sam_pkg::*;

  logic                       pending  [NUM_SLOTS];
  logic                       ready    [NUM_SLOTS];
  logic                       start;
  slot_t                      start_slot;
  logic                       rd_valid;
  slice_t                     rd_slice;
  csyn_vec_t                  rd_data  [SLICE_COLS];
  logic      [FLAG_WORDS-1:0] mask     [NUM_ROWS];
  logic                       finish;

  modport pass(
      input pending,
      input ready,
      output start,
      output start_slot,
      output rd_valid,
      output rd_slice,
      input rd_data,
      input mask,
      output finish
  );
  modport accum(
      output pending,
      output ready,
      input start,
      input start_slot,
      input rd_valid,
      input rd_slice,
      output rd_data,
      output mask,
      input finish
  );
endinterface

// Decode contexts

interface sam_blkctx_if;
  import sam_pkg::*;

  logic        active      [NUM_CTX];
  slot_t       slot        [NUM_CTX];
  bank_t       bank        [NUM_CTX];
  eps_t        eps         [NUM_CTX];
  erase_list_t erase_row   [NUM_CTX];
  row_map_t    erase_map   [NUM_CTX];
  row_map_t    missing_map [NUM_CTX];
  logic        four_track  [NUM_CTX];
  logic        flags_en    [NUM_CTX];
  flag_limit_t flag_limit  [NUM_CTX];
  ctx_t        prio;

  modport source(
      output active,
      output slot,
      output bank,
      output eps,
      output erase_row,
      output erase_map,
      output missing_map,
      output four_track,
      output flags_en,
      output flag_limit,
      output prio
  );
  modport sink(
      input active,
      input slot,
      input bank,
      input eps,
      input erase_row,
      input erase_map,
      input missing_map,
      input four_track,
      input flags_en,
      input flag_limit,
      input prio
  );
endinterface

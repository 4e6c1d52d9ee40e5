// Context of the block in the decoder, held static while it decodes

interface sam_blkctx_if;
  import sam_pkg::*;

  logic        active;
  slot_t       slot;
  bank_t       bank;
  eps_t        eps;
  erase_list_t erase_row;
  row_map_t    erase_map;
  row_map_t    missing_map;
  logic        four_track;
  logic        flags_en;
  flag_limit_t flag_limit;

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
      output flag_limit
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
      input flag_limit
  );
endinterface

// Slot allocation and block close, ingest to sequencer

interface sam_slot_if;
  import sam_pkg::*;

  logic                       free_ok;
  slot_t                      free_slot;
  logic                       alloc;
  blk_t                       alloc_block;
  logic                       drop;
  blk_t                       drop_block;
  logic                       open_jump;
  logic       [NUM_SLOTS-1:0] closing;
  logic                       close_valid;
  slot_t                      close_slot;
  blk_t                       close_block;
  row_map_t                   close_arrived;
  row_map_t                   close_exact;
  track_map_t                 close_mask;
  logic                       close_erase_off;
  logic                       stage_open      [NUM_SLOTS];
  blk_t                       stage_block     [NUM_SLOTS];
  logic                       release_valid;
  slot_t                      release_slot;
  logic                       newest_valid;
  blk_t                       newest_block;

  modport ingest(
      input free_ok,
      input free_slot,
      output alloc,
      output alloc_block,
      output drop,
      output drop_block,
      output open_jump,
      output closing,
      output close_valid,
      output close_slot,
      output close_block,
      output close_arrived,
      output close_exact,
      output close_mask,
      output close_erase_off,
      input stage_open,
      input stage_block,
      input release_valid,
      input release_slot,
      output newest_valid,
      output newest_block
  );
  modport sequencer(
      output free_ok,
      output free_slot,
      input alloc,
      input alloc_block,
      input drop,
      input drop_block,
      input open_jump,
      input closing,
      input close_valid,
      input close_slot,
      input close_block,
      input close_arrived,
      input close_exact,
      input close_mask,
      input close_erase_off,
      output stage_open,
      output stage_block,
      output release_valid,
      output release_slot,
      input newest_valid,
      input newest_block
  );
endinterface

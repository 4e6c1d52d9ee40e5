// Accumulation events, ingest to the syndrome store

interface sam_accin_if;
  import sam_pkg::*;

  // block opened into a slot, with ACCUM.ENABLE as sampled at the open
  logic      open_valid;
  slot_t     open_slot;
  logic      open_enable;
  // beat of a row of an open slot-holding block
  logic      beat_valid;
  slot_t     beat_slot;
  row_t      beat_row;
  slice_t    beat_slice;
  word_t     beat_data;
  lane_map_t beat_flags;
  // end of that row
  logic      end_valid;
  slot_t     end_slot;
  logic      end_accept;
  logic      end_duplicate;
  // block closed
  logic      close_valid;
  slot_t     close_slot;

  modport ingest(
      output open_valid,
      output open_slot,
      output open_enable,
      output beat_valid,
      output beat_slot,
      output beat_row,
      output beat_slice,
      output beat_data,
      output beat_flags,
      output end_valid,
      output end_slot,
      output end_accept,
      output end_duplicate,
      output close_valid,
      output close_slot
  );
  modport store(
      input open_valid,
      input open_slot,
      input open_enable,
      input beat_valid,
      input beat_slot,
      input beat_row,
      input beat_slice,
      input beat_data,
      input beat_flags,
      input end_valid,
      input end_slot,
      input end_accept,
      input end_duplicate,
      input close_valid,
      input close_slot
  );
  modport monitor(
      input open_valid,
      input open_slot,
      input open_enable,
      input beat_valid,
      input beat_slot,
      input beat_row,
      input beat_slice,
      input beat_data,
      input beat_flags,
      input end_valid,
      input end_slot,
      input end_accept,
      input end_duplicate,
      input close_valid,
      input close_slot
  );
endinterface

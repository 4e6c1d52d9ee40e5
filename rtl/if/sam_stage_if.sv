// Staged late rows, ingest to the syndrome pass

interface sam_stage_if;
  import sam_pkg::*;

  logic       tag_valid [STAGE_ROWS];
  slot_t      tag_slot  [STAGE_ROWS];
  row_t       tag_row   [STAGE_ROWS];
  logic       rd_valid;
  logic       rd_ready;
  stage_idx_t rd_index;
  slice_t     rd_slice;
  logic       rsp_valid;
  word_t      rsp_data;
  flag_word_t rsp_flags;

  modport server(
      output tag_valid,
      output tag_slot,
      output tag_row,
      input rd_valid,
      input rd_index,
      input rd_slice,
      output rd_ready,
      output rsp_valid,
      output rsp_data,
      output rsp_flags
  );
  modport client(
      input tag_valid,
      input tag_slot,
      input tag_row,
      output rd_valid,
      output rd_index,
      output rd_slice,
      input rd_ready,
      input rsp_valid,
      input rsp_data,
      input rsp_flags
  );
endinterface

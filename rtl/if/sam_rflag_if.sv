// Row flag words, ingest to the syndrome pass

interface sam_rflag_if;
  import sam_pkg::*;

  // read port of the syndrome pass, response RFLAG_RD_LAT cycles after the request
  logic                       rd_valid;
  logic                       rd_ready;
  slot_t                      rd_slot;
  row_t                       rd_row;
  flag_idx_t                  rd_word;
  logic                       rsp_valid;
  flag_word_t                 rsp_flags;

  // write port of the re-pass copy
  logic                       wr_valid;
  logic                       wr_ready;
  slot_t                      wr_slot;
  row_t                       wr_row;
  flag_idx_t                  wr_word;
  flag_word_t                 wr_flags;

  // ingest flag writes of a slot not yet in its table
  logic       [NUM_SLOTS-1:0] wr_busy;

  modport server(
      input rd_valid,
      input rd_slot,
      input rd_row,
      input rd_word,
      output rd_ready,
      output rsp_valid,
      output rsp_flags,
      input wr_valid,
      input wr_slot,
      input wr_row,
      input wr_word,
      input wr_flags,
      output wr_ready,
      output wr_busy
  );
  modport client(
      output rd_valid,
      output rd_slot,
      output rd_row,
      output rd_word,
      input rd_ready,
      input rsp_valid,
      input rsp_flags,
      output wr_valid,
      output wr_slot,
      output wr_row,
      output wr_word,
      output wr_flags,
      input wr_ready,
      input wr_busy
  );
endinterface

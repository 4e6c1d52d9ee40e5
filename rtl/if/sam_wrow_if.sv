// Encoded row beats, encoder to formatter

interface sam_wrow_if;
  import sam_pkg::*;

  logic        valid;
  logic        ready;
  word_t       data;
  row_t        row;
  slice_t      slice;
  logic        block_first;
  logic        block_last;
  host_flags_t host_flags;

  modport source(
      output valid,
      output data,
      output row,
      output slice,
      output block_first,
      output block_last,
      output host_flags,
      input ready
  );
  modport sink(
      input valid,
      input data,
      input row,
      input slice,
      input block_first,
      input block_last,
      input host_flags,
      output ready
  );
  modport monitor(
      input valid,
      input data,
      input row,
      input slice,
      input block_first,
      input block_last,
      input host_flags,
      input ready
  );
endinterface

// Row result, row unit to sequencer

interface sam_rowres_if;
  import sam_pkg::*;

  logic valid;
  row_t row;
  slot_t slot;
  ctx_t  ctx;
  logic failing;
  logic located;
  col_t col;
  logic applied;
  row_map_t row_nz [NUM_CTX];

  modport source(output valid, output row, output slot, output ctx, output failing, output located, output col, output applied, output row_nz);
  modport sink(input valid, input row, input slot, input ctx, input failing, input located, input col, input applied, input row_nz);
endinterface

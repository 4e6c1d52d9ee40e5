// Byte correction stream

interface sam_corr_if;
  import sam_pkg::*;

  logic  valid;
  logic  ready;
  slot_t slot;
  ctx_t  ctx;
  row_t  row;
  col_t  col;
  gf_t   value;

  modport source(output valid, output slot, output ctx, output row, output col, output value, input ready);
  modport sink(input valid, input slot, input ctx, input row, input col, input value, output ready);
  modport monitor(input valid, input slot, input ctx, input row, input col, input value, input ready);
endinterface

// Column job with its syndromes, syndrome store to solvers

interface sam_coljob_if;
  import sam_pkg::*;

  logic      valid;
  logic      ready;
  col_t      col;
  csyn_vec_t syn;
  row_map_t  flags;
  slot_t     slot;
  ctx_t      ctx;

  modport source(output valid, output col, output syn, output flags, output slot, output ctx, input ready);
  modport sink(input valid, input col, input syn, input flags, input slot, input ctx, output ready);
  modport monitor(input valid, input col, input syn, input flags, input slot, input ctx, input ready);
endinterface

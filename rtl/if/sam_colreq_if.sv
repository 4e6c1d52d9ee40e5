// Column job request, sequencer to syndrome store

interface sam_colreq_if;
  import sam_pkg::*;

  logic  valid;
  logic  ready;
  col_t  col;
  slot_t slot;
  ctx_t  ctx;

  modport source(output valid, output col, output slot, output ctx, input ready);
  modport sink(input valid, input col, input slot, input ctx, output ready);
  modport monitor(input valid, input col, input slot, input ctx, input ready);
endinterface

// Column job request, sequencer to syndrome store

interface sam_colreq_if;
  import sam_pkg::*;

  logic  valid;
  logic  ready;
  col_t  col;
  slot_t slot;

  modport source(output valid, output col, output slot, input ready);
  modport sink(input valid, input col, input slot, output ready);
  modport monitor(input valid, input col, input slot, input ready);
endinterface

// Column job request, sequencer to syndrome store

interface sam_colreq_if;
  import sam_pkg::*;

  logic valid;
  logic ready;
  col_t col;

  modport source(output valid, output col, input ready);
  modport sink(input valid, input col, output ready);
  modport monitor(input valid, input col, input ready);
endinterface

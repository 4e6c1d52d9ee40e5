// Column job with its syndromes, syndrome store to solvers

interface sam_coljob_if;
  import sam_pkg::*;

  logic      valid;
  logic      ready;
  col_t      col;
  csyn_vec_t syn;

  modport source(output valid, output col, output syn, input ready);
  modport sink(input valid, input col, input syn, output ready);
  modport monitor(input valid, input col, input syn, input ready);
endinterface

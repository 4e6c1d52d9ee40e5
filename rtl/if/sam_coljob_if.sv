// Column job with its syndromes, syndrome store to solvers

interface sam_coljob_if;
  import sam_pkg::*;

  logic      valid;
  logic      ready;
  col_t      col;
  csyn_vec_t syn;
  row_map_t  flags;

  modport source(output valid, output col, output syn, output flags, input ready);
  modport sink(input valid, input col, input syn, input flags, output ready);
  modport monitor(input valid, input col, input syn, input flags, input ready);
endinterface

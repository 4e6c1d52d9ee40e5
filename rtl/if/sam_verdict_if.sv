// Column verdict, Chien-Forney to sequencer and syndrome store

interface sam_verdict_if;
  import sam_pkg::*;

  logic       valid;
  col_t       col;
  logic       ok;
  logic [5:0] num_corr;

  modport source(output valid, output col, output ok, output num_corr);
  modport sink(input valid, input col, input ok, input num_corr);
endinterface

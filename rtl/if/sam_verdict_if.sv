// Column verdict, Chien-Forney to sequencer and syndrome store

interface sam_verdict_if;
  import sam_pkg::*;

  logic       valid;
  col_t       col;
  logic       ok;
  logic [5:0] num_corr;
  logic       dropped;
  slot_t      slot;
  ctx_t       ctx;

  modport source(output valid, output col, output ok, output num_corr, output dropped,
                 output slot, output ctx);
  modport sink(input valid, input col, input ok, input num_corr, input dropped,
               input slot, input ctx);
endinterface

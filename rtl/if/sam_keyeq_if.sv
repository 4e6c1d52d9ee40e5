// Key equation result, solvers to Chien-Forney

interface sam_keyeq_if;
  import sam_pkg::*;

  logic    valid;
  logic    ready;
  col_t    col;
  lambda_t lambda;
  omega_t  omega;
  len_t    len;
  gf_t     s0;
  eps_t    eps;
  logic    dropped;
  slot_t   slot;
  ctx_t    ctx;

  modport source(
      output valid,
      output col,
      output lambda,
      output omega,
      output len,
      output s0,
      output eps,
      output dropped,
      output slot, output ctx,
      input ready
  );
  modport sink(
      input valid,
      input col,
      input lambda,
      input omega,
      input len,
      input s0,
      input eps,
      input dropped,
      input slot, input ctx,
      output ready
  );
  modport monitor(
      input valid,
      input col,
      input lambda,
      input omega,
      input len,
      input s0,
      input eps,
      input dropped,
      input slot, input ctx,
      input ready
  );
endinterface

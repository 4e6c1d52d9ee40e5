// Row syndrome write-back into the row status table

interface sam_rstwr_if;
  import sam_pkg::*;

  logic  req_valid;
  logic  req_ready;
  slot_t req_slot;
  row_t  req_row;
  gf_t   req_s1;
  gf_t   req_s2;

  modport client(output req_valid, output req_slot, output req_row, output req_s1, output req_s2, input req_ready);
  modport server(input req_valid, input req_slot, input req_row, input req_s1, input req_s2, output req_ready);
endinterface

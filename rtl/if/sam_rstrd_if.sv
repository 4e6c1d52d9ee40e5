// Row status table read port

interface sam_rstrd_if;
  import sam_pkg::*;

  logic  req_valid;
  logic  req_ready;
  slot_t req_slot;
  row_t  req_row;
  logic  rsp_valid;
  gf_t   rsp_s1;
  gf_t   rsp_s2;

  modport client(output req_valid, output req_slot, output req_row, input req_ready, input rsp_valid, input rsp_s1, input rsp_s2);
  modport server(input req_valid, input req_slot, input req_row, output req_ready, output rsp_valid, output rsp_s1, output rsp_s2);
endinterface

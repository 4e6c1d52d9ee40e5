// Block buffer client port

interface sam_bufport_if;
  import sam_pkg::*;

  logic   req_valid;
  logic   req_ready;
  logic   req_write;
  slot_t  req_slot;
  slice_t req_slice;
  row_t   req_row;
  word_t  req_wdata;
  logic   rsp_valid;
  word_t  rsp_rdata;

  modport client(
      output req_valid,
      output req_write,
      output req_slot,
      output req_slice,
      output req_row,
      output req_wdata,
      input req_ready,
      input rsp_valid,
      input rsp_rdata
  );

  modport buffer(
      input req_valid,
      input req_write,
      input req_slot,
      input req_slice,
      input req_row,
      input req_wdata,
      output req_ready,
      output rsp_valid,
      output rsp_rdata
  );

  modport monitor(
      input req_valid,
      input req_write,
      input req_slot,
      input req_slice,
      input req_row,
      input req_wdata,
      input req_ready,
      input rsp_valid,
      input rsp_rdata
  );
endinterface

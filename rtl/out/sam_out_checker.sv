// Drain assertions

module sam_out_checker
  import sam_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          desc_valid,
    input logic          desc_ready,
    input logic          desc_is_drop,
    input slot_t         desc_slot,
    input logic          req_valid,
    input logic          req_ready,
    input logic          req_write,
    input slice_t        req_slice,
    input row_t          req_row,
    input logic          rsp_valid,
    input logic          hout_tvalid,
    input logic          hout_tready,
    input word_t         hout_tdata,
    input logic   [15:0] hout_tkeep,
    input logic          hout_tlast,
    input logic          sts_tvalid,
    input logic          sts_tready,
    input logic   [63:0] sts_tdata,
    input logic          sts_tlast
);

  logic [BUF_RD_LAT-1:0] read_delay;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_delay <= '0;
    end else begin
      read_delay <= {read_delay[BUF_RD_LAT-2:0], req_valid && req_ready};
    end
  end

  // buffer reads
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid == read_delay[BUF_RD_LAT-1]);

  a_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !req_write);

  a_read_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> req_row < row_t'(NUM_DATA_ROWS) && req_slice < slice_t'(NUM_SLICES));

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req_row
  ) && $stable(
      req_slice
  ));

  // descriptor hand-off
  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && !desc_ready |=> desc_valid && $stable(
      desc_is_drop
  ) && $stable(
      desc_slot
  ));

  // AXI4-Stream rules
  a_hout_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hout_tvalid && !hout_tready |=> hout_tvalid && $stable(
      hout_tdata
  ) && $stable(
      hout_tlast
  ));

  a_hout_keep :
  assert property (@(posedge clk) disable iff (!rst_n) hout_tvalid |-> hout_tkeep == 16'hffff);

  a_sts_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_tvalid && !sts_tready |=> sts_tvalid && $stable(
      sts_tdata
  ) && $stable(
      sts_tlast
  ));

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !hout_tvalid && !sts_tvalid && !req_valid);

endmodule

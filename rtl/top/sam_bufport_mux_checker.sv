// Buffer port mux assertions

module sam_bufport_mux_checker
  import sam_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic select_write,
    input logic read_valid,
    input logic read_ready,
    input logic read_write,
    input logic read_rsp_valid,
    input logic write_valid,
    input logic write_ready,
    input logic write_write,
    input logic write_rsp_valid,
    input logic buffer_valid,
    input logic buffer_ready,
    input logic buffer_write,
    input logic buffer_rsp_valid
);

  logic                  read_accept;
  logic                  read_issued;
  logic                  write_issued;
  logic [BUF_RD_LAT-1:0] read_due;
  logic [BUF_RD_LAT-1:0] write_due;

  assign read_accept  = buffer_valid && buffer_ready && !buffer_write;
  assign read_issued  = read_valid && read_ready && !read_write;
  assign write_issued = write_valid && write_ready && !write_write;

  // track the reads each client saw accepted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_due  <= '0;
      write_due <= '0;
    end else begin
      read_due  <= {read_due[BUF_RD_LAT-2:0], read_issued};
      write_due <= {write_due[BUF_RD_LAT-2:0], write_issued};
    end
  end

  // the client that is not selected never requests
  a_read_quiet_in_write :
  assert property (@(posedge clk) disable iff (!rst_n) select_write |-> !read_valid);

  a_write_quiet_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) !select_write |-> !write_valid);

  // the client that is not selected sees no grant and no response
  a_read_unselected :
  assert property (@(posedge clk) disable iff (!rst_n) select_write |-> !read_ready && !read_rsp_valid);

  a_write_unselected :
  assert property (@(posedge clk) disable iff (!rst_n)
      !select_write |-> !write_ready && !write_rsp_valid);

  // a response goes to the client that issued the read
  a_read_response_owner :
  assert property (@(posedge clk) disable iff (!rst_n) read_rsp_valid == read_due[BUF_RD_LAT-1]);

  a_write_response_owner :
  assert property (@(posedge clk) disable iff (!rst_n) write_rsp_valid == write_due[BUF_RD_LAT-1]);

  a_response_delivered :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_rsp_valid |-> read_rsp_valid || write_rsp_valid);

  // no read response is due when the owner changes
  // The sampled rst_n of this edge and the last is compared, because the disable condition
  // is off at the edge that ends reset, and a one-cycle reset leaves an earlier sample.
  for (genvar d = 1; d <= BUF_RD_LAT; d++) begin : g_latency
    a_switch_no_response :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && $past(rst_n) && $changed(select_write) |-> !$past(read_accept, d));
  end

endmodule

bind sam_top sam_bufport_mux_checker u_ingest_mux_checker (
    .clk(clk),
    .rst_n(rst_n),
    .select_write(cfg.mode_write),
    .read_valid(ing_buf.req_valid),
    .read_ready(ing_buf.req_ready),
    .read_write(ing_buf.req_write),
    .read_rsp_valid(ing_buf.rsp_valid),
    .write_valid(fmt_buf_wr.req_valid),
    .write_ready(fmt_buf_wr.req_ready),
    .write_write(fmt_buf_wr.req_write),
    .write_rsp_valid(fmt_buf_wr.rsp_valid),
    .buffer_valid(buf_ingest.req_valid),
    .buffer_ready(buf_ingest.req_ready),
    .buffer_write(buf_ingest.req_write),
    .buffer_rsp_valid(buf_ingest.rsp_valid)
);

bind sam_top sam_bufport_mux_checker u_drain_mux_checker (
    .clk(clk),
    .rst_n(rst_n),
    .select_write(cfg.mode_write),
    .read_valid(drain_buf.req_valid),
    .read_ready(drain_buf.req_ready),
    .read_write(drain_buf.req_write),
    .read_rsp_valid(drain_buf.rsp_valid),
    .write_valid(fmt_buf_rd.req_valid),
    .write_ready(fmt_buf_rd.req_ready),
    .write_write(fmt_buf_rd.req_write),
    .write_rsp_valid(fmt_buf_rd.rsp_valid),
    .buffer_valid(buf_drain.req_valid),
    .buffer_ready(buf_drain.req_ready),
    .buffer_write(buf_drain.req_write),
    .buffer_rsp_valid(buf_drain.rsp_valid)
);

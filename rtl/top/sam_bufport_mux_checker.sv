// Buffer port mux assertions

module sam_bufport_mux_checker
  import sam_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic select_write,
    input logic read_valid,
    input logic write_valid,
    input logic buffer_valid,
    input logic buffer_ready,
    input logic buffer_write
);

  logic read_accept;
  assign read_accept = buffer_valid && buffer_ready && !buffer_write;

  // the client that is not selected never requests
  a_read_quiet_in_write :
  assert property (@(posedge clk) disable iff (!rst_n) select_write |-> !read_valid);

  a_write_quiet_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) !select_write |-> !write_valid);

  // no read response is due when the owner changes
  for (genvar d = 1; d <= BUF_RD_LAT; d++) begin : g_latency
    a_switch_no_response :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(select_write) |-> !$past(
        read_accept, d
    ));
  end

endmodule

bind sam_top sam_bufport_mux_checker u_ingest_mux_checker (
    .clk(clk),
    .rst_n(rst_n),
    .select_write(cfg.mode_write),
    .read_valid(ing_buf.req_valid),
    .write_valid(fmt_buf_wr.req_valid),
    .buffer_valid(buf_ingest.req_valid),
    .buffer_ready(buf_ingest.req_ready),
    .buffer_write(buf_ingest.req_write)
);

bind sam_top sam_bufport_mux_checker u_drain_mux_checker (
    .clk(clk),
    .rst_n(rst_n),
    .select_write(cfg.mode_write),
    .read_valid(drain_buf.req_valid),
    .write_valid(fmt_buf_rd.req_valid),
    .buffer_valid(buf_drain.req_valid),
    .buffer_ready(buf_drain.req_ready),
    .buffer_write(buf_drain.req_write)
);

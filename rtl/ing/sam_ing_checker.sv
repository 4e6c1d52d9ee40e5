// Ingest assertions

module sam_ing_checker
  import sam_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         rd_tready,
    input logic         buf_valid,
    input logic         buf_ready,
    input logic         buf_write,
    input slot_t        buf_slot,
    input slice_t       buf_slice,
    input logic         free_ok,
    input logic         alloc,
    input logic         drop,
    input logic         close_valid,
    input slot_t        close_slot,
    input logic         row_valid,
    input logic         miss_valid,
    input logic         rst_valid,
    input logic         rst_ready,
    input logic         rst_rsp_valid,
    input logic   [1:0] pre_close,
    input logic         post_close,
    input logic         open_event,
    input logic         new_pos,
    input logic   [1:0] open_live,
    input logic   [1:0] head_close,
    input logic         mode_write,
    input logic         rd_discard,
    input logic         rd_idle,
    input logic         rst_wr_ready,
    input logic         rst_write,
    input slot_t        free_slot,
    input logic         flag_write,
    input slot_t        flag_slot,
    input logic         flag_arrived
);

  localparam int MARGIN = 6;

  logic                  rst_fire;
  logic  [NUM_SLOTS-1:0] slot_closed;
  logic  [   MARGIN-2:0] recent_write;
  slot_t                 recent_slot  [MARGIN-1];

  assign rst_fire = rst_valid && rst_ready;

  // the read port is never back-pressured and quiet in reset
  a_ready :
  assert property (@(posedge clk) rd_tready == rst_n);

  // buffer writes are never refused and stay in range
  a_buf_ready :
  assert property (@(posedge clk) disable iff (!rst_n) buf_valid |-> buf_ready);

  a_buf_write :
  assert property (@(posedge clk) disable iff (!rst_n) buf_valid |->
      buf_write && buf_slot < slot_t'(NUM_SLOTS) && buf_slice < slice_t'(NUM_SLICES));

  // slot requests
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> free_ok && !drop);

  a_close_slot :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> close_slot < slot_t'(NUM_SLOTS));

  // one report kind per cycle
  a_report_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(row_valid && miss_valid));

  // row table answers after exactly RST_RD_LAT cycles
  a_rst_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rst_fire |-> ##RST_RD_LAT rst_rsp_valid);

  a_rst_response :
  assert property (@(posedge clk) disable iff (!rst_n) rst_rsp_valid |-> $past(
      rst_fire, RST_RD_LAT
  ));

  // write mode opens nothing and leaves the buffer port to the write path
  a_write_no_block :
  assert property (@(posedge clk) disable iff (!rst_n) mode_write |-> !alloc && !drop);

  a_write_no_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) mode_write && $past(
      mode_write
  ) |-> !buf_valid);

  a_discard_mode :
  assert property (@(posedge clk) disable iff (!rst_n) rd_discard |-> $past(mode_write));

  // idle means no block open
  a_idle_closed :
  assert property (@(posedge clk) disable iff (!rst_n) rd_idle |-> open_live == 2'b00);

  // write-backs never displace an ingest table write
  a_rst_wr_priority :
  assert property (@(posedge clk) disable iff (!rst_n) rst_write |-> !rst_wr_ready);

  a_rst_wr_reset :
  assert property (@(posedge clk) !rst_n |-> !rst_wr_ready);

  // no flag write reaches the table of a block once its close is reported
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_closed <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (close_valid && close_slot == slot_t'(s)) begin
          slot_closed[s] <= 1'b1;
        end else if (alloc && free_slot == slot_t'(s)) begin
          slot_closed[s] <= 1'b0;
        end
      end
    end
  end

  a_flag_closed :
  assert property (@(posedge clk) disable iff (!rst_n) flag_write |->
      flag_slot < slot_t'(NUM_SLOTS) && !slot_closed[flag_slot] &&
      !(close_valid && close_slot == flag_slot));

  // The close of a block is reported six or more cycles after the last flag write of a row
  // that arrived. A malformed row that closes its block comes with no row report, so its close
  // may follow its last word by five cycles, and a missing row's flags are never read.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_write <= '0;
    end else begin
      recent_write <= {recent_write[MARGIN-3:0], flag_write && flag_arrived};
    end
  end

  always_ff @(posedge clk) begin
    recent_slot[0] <= flag_slot;
    for (int k = 1; k < MARGIN - 1; k++) begin
      recent_slot[k] <= recent_slot[k-1];
    end
  end

  for (genvar k = 0; k < MARGIN - 1; k++) begin : g_close_margin
    a_close_margin :
    assert property (@(posedge clk) disable iff (!rst_n) close_valid |->
        !(recent_write[k] && recent_slot[k] == close_slot));
  end

  // a beat never closes blocks both before and after itself
  a_close_order :
  assert property (@(posedge clk) disable iff (!rst_n) !(pre_close != 2'b00 && post_close));

  // a block opens into a free position
  a_open_position :
  assert property (@(posedge clk) disable iff (!rst_n) open_event |->
      !(open_live[new_pos] && !head_close[new_pos]));

endmodule

bind sam_ing sam_ing_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rd_tready(rd_tready),
    .buf_valid(buf_port.req_valid),
    .buf_ready(buf_port.req_ready),
    .buf_write(buf_port.req_write),
    .buf_slot(buf_port.req_slot),
    .buf_slice(buf_port.req_slice),
    .free_ok(slot.free_ok),
    .alloc(slot.alloc),
    .drop(slot.drop),
    .close_valid(slot.close_valid),
    .close_slot(slot.close_slot),
    .row_valid(dtd.row_valid),
    .miss_valid(dtd.miss_valid),
    .rst_valid(rst_rd.req_valid),
    .rst_ready(rst_rd.req_ready),
    .rst_rsp_valid(rst_rd.rsp_valid),
    .pre_close(pre_close),
    .post_close(post_close),
    .open_event(open_event),
    .new_pos(new_pos),
    .open_live(open_live),
    .head_close(head_close),
    .mode_write(cfg.mode_write),
    .rd_discard(stat.rd_discard),
    .rd_idle(stat.rd_idle),
    .rst_wr_ready(rst_wr.req_ready),
    .rst_write(report && ev3.store),
    .free_slot(slot.free_slot),
    .flag_write(flag_write),
    .flag_slot(buf_port.req_slot),
    .flag_arrived(ev1.row_end && ev1.well_formed)
);

// Formatter assertions

module sam_fmt_checker
  import sam_pkg::*;
#(
    parameter int RWQ_PTR_W = $clog2(RWQ_DEPTH)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     mode_write,
    input logic                     wrow_valid,
    input logic                     wrow_ready,
    input logic                     wr_tvalid,
    input logic                     wr_tready,
    input word_t                    wr_tdata,
    input logic     [         15:0] wr_tkeep,
    input logic                     wr_tlast,
    input logic     [  TUSER_W-1:0] wr_tuser,
    input logic                     vfy_tready,
    input logic                     buf_wr_valid,
    input logic                     buf_wr_ready,
    input logic                     buf_wr_write,
    input logic                     buf_rd_valid,
    input logic                     buf_rd_ready,
    input logic                     buf_rd_write,
    input slot_t                    buf_rd_slot,
    input slice_t                   buf_rd_slice,
    input row_t                     buf_rd_row,
    input logic                     buf_rd_rsp_valid,
    input logic                     desc_valid,
    input logic                     desc_ready,
    input logic                     desc_is_drop,
    input slot_t                    desc_slot,
    input desc_t                    desc_desc,
    input logic     [NUM_SLOTS-1:0] free_map,
    input logic                     alloc,
    input slot_t                    alloc_slot,
    input logic                     push,
    input slot_t                    push_slot,
    input logic                     rwq_full,
    input logic                     rwq_empty,
    input logic     [NUM_SLOTS-1:0] purge,
    input logic     [  RWQ_PTR_W:0] rwq_write_ptr,
    input logic     [  RWQ_PTR_W:0] rwq_read_ptr,
    input logic     [RWQ_DEPTH-1:0] rwq_live,
    input logic                     pop,
    input logic                     pop_allow,
    input logic                     head_valid,
    input slot_t                    head_slot,
    input blk_t                     head_block,
    input logic     [NUM_SLOTS-1:0] held,
    input blk_t                     block_of        [NUM_SLOTS],
    input logic                     wr_idle,
    input logic     [          2:0] out_count,
    input logic     [          2:0] reserved,
    input logic                     rewrite_active,
    input logic     [          3:0] order_count,
    input logic     [NUM_SLOTS-1:0] close_busy,
    input row_map_t                 close_pending   [NUM_SLOTS],
    input row_map_t                 queued          [NUM_SLOTS]
);

  logic [BUF_RD_LAT-1:0] read_delay;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_delay <= '0;
    end else begin
      read_delay <= {read_delay[BUF_RD_LAT-2:0], buf_rd_valid && buf_rd_ready};
    end
  end

  // nothing moves in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !vfy_tready && !wrow_ready);

  // Registered outputs are cleared by the first edge in reset, so their check starts at the
  // second. It uses the sampled rst_n of both edges, because checker state would start unknown.
  a_reset_quiet_registered :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !wr_tvalid && !buf_wr_valid);

  // write channel, AXI4-Stream
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_tvalid && !wr_tready |=> wr_tvalid && $stable(
      wr_tdata
  ) && $stable(
      wr_tuser
  ) && $stable(
      wr_tlast
  ));

  a_wr_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_tvalid |-> wr_tkeep == (wr_tlast ? 16'h7fff : 16'hffff));

  a_wr_track :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_tvalid |-> wr_tuser[TU_TRACK_LSB+:5] == wr_tuser[TU_ROW_LSB+:5]);

  a_wr_idle :
  assert property (@(posedge clk) disable iff (!rst_n) wr_idle |-> !wr_tvalid);

  // verify port is never back-pressured in write mode
  a_vfy_ready :
  assert property (@(posedge clk) disable iff (!rst_n) vfy_tready == mode_write);

  // buffer ports
  a_buf_wr_write :
  assert property (@(posedge clk) disable iff (!rst_n) buf_wr_valid |-> buf_wr_write && buf_wr_ready);

  a_buf_rd_read :
  assert property (@(posedge clk) disable iff (!rst_n) buf_rd_valid |-> !buf_rd_write);

  a_buf_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_rd_valid && !buf_rd_ready |=> buf_rd_valid && $stable(
      buf_rd_slot
  ) && $stable(
      buf_rd_slice
  ) && $stable(
      buf_rd_row
  ));

  a_buf_rd_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_rd_rsp_valid == read_delay[BUF_RD_LAT-1]);

  a_buf_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n) buf_rd_valid |-> held[buf_rd_slot]);

  // descriptor hand-off
  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && !desc_ready |=> desc_valid && $stable(
      desc_slot
  ) && $stable(
      desc_desc
  ));

  a_desc_drop :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> desc_is_drop);

  a_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> held[desc_slot]);

  // slots
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> free_map[alloc_slot]);

  // slot numbers index six-entry tables
  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc |-> alloc_slot < slot_t'(NUM_SLOTS)) and (desc_valid |-> desc_slot < slot_t'(NUM_SLOTS))
      and (head_valid |-> head_slot < slot_t'(NUM_SLOTS)));

  a_free_map :
  assert property (@(posedge clk) disable iff (!rst_n) free_map == ~held);

  // rewrite queue
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !rwq_full);

  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid && pop_allow);

  a_pop_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> held[head_slot] && block_of[head_slot] == head_block);

  // rewrite queue reference: each accepted push gets the next sequence number and stays
  // pending until it is popped or its slot is purged
  logic                  rwq_accept;
  logic                  rwq_taken;
  logic  [RWQ_PTR_W-1:0] rwq_read_index;
  logic  [RWQ_PTR_W-1:0] rwq_write_index;
  logic  [RWQ_DEPTH-1:0] ref_pending;
  slot_t                 ref_slot        [RWQ_DEPTH];
  logic  [         31:0] ref_seq         [RWQ_DEPTH];
  logic  [         31:0] next_seq;
  logic  [         31:0] oldest_seq;
  logic                  refused;
  logic  [  RWQ_PTR_W:0] refused_ptr;

  assign rwq_accept = push && !rwq_full;
  assign rwq_taken = pop && head_valid;
  assign rwq_read_index = rwq_read_ptr[RWQ_PTR_W-1:0];
  assign rwq_write_index = rwq_write_ptr[RWQ_PTR_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_pending <= '0;
      next_seq <= '0;
      refused <= 1'b0;
    end else begin
      for (int index = 0; index < RWQ_DEPTH; index++) begin
        if (purge[ref_slot[index]]) begin
          ref_pending[index] <= 1'b0;
        end
      end
      if (rwq_taken) begin
        ref_pending[rwq_read_index] <= 1'b0;
      end
      if (rwq_accept) begin
        ref_pending[rwq_write_index] <= !purge[push_slot];
        ref_slot[rwq_write_index] <= push_slot;
        ref_seq[rwq_write_index] <= next_seq;
        next_seq <= next_seq + 1'b1;
      end
      refused <= push && rwq_full;
    end
    refused_ptr <= rwq_write_ptr;
  end

  always_comb begin
    oldest_seq = '1;
    for (int index = 0; index < RWQ_DEPTH; index++) begin
      if (ref_pending[index] && ref_seq[index] < oldest_seq) begin
        oldest_seq = ref_seq[index];
      end
    end
  end

  // a push is never taken while the queue reports full
  a_rwq_full_refused :
  assert property (@(posedge clk) disable iff (!rst_n) refused |-> rwq_write_ptr == refused_ptr);

  // live entries are exactly the pushes not yet popped or purged
  a_rwq_live :
  assert property (@(posedge clk) disable iff (!rst_n) rwq_live == ref_pending);

  a_rwq_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rwq_empty |-> ref_pending == '0);

  // the head is valid only inside the queue, because its empty test was left out
  a_rwq_head_inside :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> !rwq_empty);

  // a pop takes a pending entry, the oldest one
  a_rwq_pop_pending :
  assert property (@(posedge clk) disable iff (!rst_n) rwq_taken |-> ref_pending[rwq_read_index]);

  a_rwq_pop_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rwq_taken |-> ref_seq[rwq_read_index] == oldest_seq);

  // output queue of the distributor and hand-off order
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= 3'd4 && reserved <= 3'd4);

  a_out_credit :
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= reserved);

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) order_count <= 4'(NUM_SLOTS));

  a_order_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> order_count < 4'(NUM_SLOTS));

  // rows of a close are queued from the close cycle until their entries are pushed
  logic pending_unqueued;

  always_comb begin
    pending_unqueued = 1'b0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      pending_unqueued |= (close_pending[slot] & ~queued[slot]) != '0;
    end
  end

  a_close_queued :
  assert property (@(posedge clk) disable iff (!rst_n) !pending_unqueued);

  // a descriptor leaves only once every row of its closes is counted
  a_desc_close :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> !close_busy[desc_slot]);

  // encoder beats are taken only in write mode
  a_wrow_mode :
  assert property (@(posedge clk) disable iff (!rst_n) wrow_valid && wrow_ready |-> mode_write);

  // the distributor picks its issued beat by the rewrite state, so no new beat joins a rewrite
  a_wrow_rewrite :
  assert property (@(posedge clk) disable iff (!rst_n) wrow_valid && wrow_ready |-> !rewrite_active);

endmodule

bind sam_fmt sam_fmt_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .mode_write(cfg.mode_write),
    .wrow_valid(wrow.valid),
    .wrow_ready(wrow.ready),
    .wr_tvalid(wr_tvalid),
    .wr_tready(wr_tready),
    .wr_tdata(wr_tdata),
    .wr_tkeep(wr_tkeep),
    .wr_tlast(wr_tlast),
    .wr_tuser(wr_tuser),
    .vfy_tready(vfy_tready),
    .buf_wr_valid(buf_wr.req_valid),
    .buf_wr_ready(buf_wr.req_ready),
    .buf_wr_write(buf_wr.req_write),
    .buf_rd_valid(buf_rd.req_valid),
    .buf_rd_ready(buf_rd.req_ready),
    .buf_rd_write(buf_rd.req_write),
    .buf_rd_slot(buf_rd.req_slot),
    .buf_rd_slice(buf_rd.req_slice),
    .buf_rd_row(buf_rd.req_row),
    .buf_rd_rsp_valid(buf_rd.rsp_valid),
    .desc_valid(desc.valid),
    .desc_ready(desc.ready),
    .desc_is_drop(desc.is_drop),
    .desc_slot(desc.slot),
    .desc_desc(desc.desc),
    .free_map(free_map),
    .alloc(alloc),
    .alloc_slot(alloc_slot),
    .push(push),
    .push_slot(push_slot),
    .rwq_full(rwq_full),
    .rwq_empty(rwq_empty),
    .purge(purge),
    .rwq_write_ptr(u_rwq.write_ptr),
    .rwq_read_ptr(u_rwq.read_ptr),
    .rwq_live(u_rwq.live),
    .pop(pop),
    .pop_allow(pop_allow),
    .head_valid(head_valid),
    .head_slot(head_slot),
    .head_block(head_block),
    .held(u_table.held),
    .block_of(u_table.block_of),
    .wr_idle(stat.wr_idle),
    .out_count(u_send.out_count),
    .reserved(u_send.reserved),
    .rewrite_active(u_send.rewrite_active),
    .order_count(u_table.order_count),
    .close_busy(u_table.close_busy),
    .close_pending(u_table.u_close.pending),
    .queued(u_table.queued)
);

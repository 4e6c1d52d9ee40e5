// Accumulator pool assertions

module sam_csyn_acc_checker
  import sam_pkg::*;
#(
    parameter int TERM_LATENCY = 2
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              open_valid,
    input slot_t                             open_slot,
    input logic                              open_enable,
    input logic                              beat_valid,
    input slot_t                             beat_slot,
    input row_t                              beat_row,
    input logic                              end_valid,
    input slot_t                             end_slot,
    input logic                              end_accept,
    input logic                              ho_start,
    input slot_t                             ho_start_slot,
    input logic                              ho_finish,
    input logic                              pending      [NUM_SLOTS],
    input logic                              ready        [NUM_SLOTS],
    input logic                              stage_write  [  NUM_ACC],
    input logic                              add_valid    [  NUM_ACC],
    input slot_t                             add_slot,
    input row_t                              add_row,
    input slice_t                            add_slice,
    input logic                              fb_dup,
    input logic                              fb_ovf,
    input logic                              acc_free     [  NUM_ACC],
    input logic                              acc_open     [  NUM_ACC],
    input logic                              acc_closed   [  NUM_ACC],
    input logic                              acc_ready    [  NUM_ACC],
    input logic                              acc_handover [  NUM_ACC],
    input logic                              acc_drain    [  NUM_ACC],
    input slot_t                             holder_q     [  NUM_ACC],
    input logic                              waiter_q     [  NUM_ACC],
    input slot_t                             waiter_slot_q[  NUM_ACC],
    input logic   [$clog2(ACC_STAGE_ROWS):0] head_q       [  NUM_ACC],
    input logic   [$clog2(ACC_STAGE_ROWS):0] tail_q       [  NUM_ACC],
    input logic   [$clog2(ACC_STAGE_ROWS):0] boundary_q   [  NUM_ACC],
    input logic                              collecting_q [  NUM_ACC],
    input logic                              add_busy_q,
    input acc_t                              add_acc_q
);

  localparam int PTR_W = $clog2(ACC_STAGE_ROWS) + 1;
  localparam int DRAIN_BOUND = NUM_SLICES + TERM_LATENCY + 4;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [NUM_SLICES-1:0] slice_map_t;

  // references per slot: rows accepted since the open, and slices added per row
  row_map_t   accepted    [NUM_SLOTS];
  slice_map_t added       [NUM_SLOTS] [NUM_ROWS];
  row_t       beat_row_of [NUM_SLOTS];
  logic       add_ok;
  logic       complete    [NUM_SLOTS];
  logic       refs_ok;
  int         drain_cycles[  NUM_ACC];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= '{default: '0};
      added <= '{default: '{default: '0}};
    end else begin
      if (end_valid && end_accept) accepted[end_slot][beat_row_of[end_slot]] <= 1'b1;
      if (beat_valid) beat_row_of[beat_slot] <= beat_row;
      for (int a = 0; a < NUM_ACC; a++) begin
        if (add_valid[a] && add_slice < slice_t'(NUM_SLICES)) begin
          added[add_slot][add_row][add_slice] <= 1'b1;
        end
      end
      if (open_valid) begin
        accepted[open_slot] <= '0;
        added[open_slot] <= '{default: '0};
      end
    end
  end

  always_comb begin
    add_ok = 1'b1;
    for (int a = 0; a < NUM_ACC; a++) begin
      if (add_valid[a]) begin
        add_ok &= accepted[add_slot][add_row] && add_slice < slice_t'(NUM_SLICES) &&
            !added[add_slot][add_row][add_slice];
      end
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      complete[s] = 1'b1;
      for (int row = 0; row < NUM_ROWS; row++) begin
        if (accepted[s][row] && added[s][row] != '1) complete[s] = 1'b0;
      end
    end
  end

  // a slot is held by at most one accumulator, as holder or as waiter
  always_comb begin
    refs_ok = 1'b1;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      int refs;
      refs = 0;
      for (int a = 0; a < NUM_ACC; a++) begin
        if (!acc_free[a] && holder_q[a] == slot_t'(s)) refs++;
        if (waiter_q[a] && waiter_slot_q[a] == slot_t'(s)) refs++;
      end
      if (refs > 1) refs_ok = 1'b0;
    end
  end

  // last cycle's status and requests
  logic  pending_q       [NUM_SLOTS];
  logic  ready_q         [NUM_SLOTS];
  logic  open_q          [NUM_SLOTS];
  logic  start_q         [NUM_SLOTS];
  logic  finish_q        [  NUM_ACC];
  logic  waiter_prev     [  NUM_ACC];
  slot_t waiter_slot_prev[  NUM_ACC];

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      pending_q[s] <= rst_n && pending[s];
      ready_q[s] <= rst_n && ready[s];
      open_q[s] <= rst_n && open_valid && open_enable && open_slot == slot_t'(s);
      start_q[s] <= rst_n && ho_start && ho_start_slot == slot_t'(s);
    end
    for (int a = 0; a < NUM_ACC; a++) begin
      finish_q[a] <= rst_n && ho_finish && acc_handover[a];
      waiter_prev[a] <= waiter_q[a];
      waiter_slot_prev[a] <= waiter_slot_q[a];
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < NUM_ACC; a++) begin
      if (!rst_n || !acc_drain[a]) begin
        drain_cycles[a] <= 0;
      end else begin
        drain_cycles[a] <= drain_cycles[a] + 1;
      end
    end
  end

  a_one_holder :
  assert property (@(posedge clk) disable iff (!rst_n) refs_ok);

  // a row is added at most once per slice and only after its accept
  a_add_once_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) add_ok);

  a_open_unheld :
  assert property (@(posedge clk) disable iff (!rst_n) open_valid |-> !pending[open_slot] &&
                   !ready[open_slot]);

  // only the holder of an open or closed block adds
  a_add_busy_state :
  assert property (@(posedge clk) disable iff (!rst_n) add_busy_q |->
                   !acc_free[add_acc_q] && !acc_ready[add_acc_q] && !acc_handover[add_acc_q]);

  for (genvar a = 0; a < NUM_ACC; a++) begin : g_acc
    ptr_t count;
    ptr_t holder_rows;

    assign count = tail_q[a] - head_q[a];
    assign holder_rows = (waiter_q[a] ? boundary_q[a] : tail_q[a]) - head_q[a];

    // stage bounds
    a_stage_bound :
    assert property (@(posedge clk) disable iff (!rst_n) count <= ptr_t'(ACC_STAGE_ROWS) &&
                     holder_rows <= count);

    a_collect_room :
    assert property (@(posedge clk) disable iff (!rst_n) collecting_q[a] |->
                     count < ptr_t'(ACC_STAGE_ROWS));

    a_pop_has_row :
    assert property (@(posedge clk) disable iff (!rst_n) add_busy_q && add_acc_q == acc_t'(a) |->
                     holder_rows >= ptr_t'(1));

    a_write_collecting :
    assert property (@(posedge clk) disable iff (!rst_n) stage_write[a] |=> collecting_q[a]);

    a_free_empty :
    assert property (@(posedge clk) disable iff (!rst_n) acc_free[a] |->
                     count == '0 && !waiter_q[a] && !collecting_q[a]);

    // a waiter only on a closed block
    a_waiter_closed :
    assert property (@(posedge clk) disable iff (!rst_n) waiter_q[a] |->
                     acc_closed[a] || acc_ready[a] || acc_handover[a]);

    // freed on every path: hand-over end, fallback drain, reset
    a_finish_frees :
    assert property (@(posedge clk) disable iff (!rst_n) finish_q[a] |->
                     acc_free[a] || ((acc_open[a] || acc_closed[a]) && !waiter_q[a] &&
                     waiter_prev[a] && holder_q[a] == waiter_slot_prev[a]));

    a_drain_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) drain_cycles[a] <= DRAIN_BOUND);

    a_reset_frees :
    assert property (@(posedge clk) $rose(rst_n) |-> acc_free[a]);
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    a_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n) !(pending[s] && ready[s]));

    a_pending_from_open :
    assert property (@(posedge clk) disable iff (!rst_n) pending[s] && !pending_q[s] |-> open_q[s]);

    a_pending_ends :
    assert property (@(posedge clk) disable iff (!rst_n) !pending[s] && pending_q[s] |->
                     ready[s] || fb_dup || fb_ovf);

    a_ready_from_pending :
    assert property (@(posedge clk) disable iff (!rst_n) ready[s] && !ready_q[s] |-> pending_q[s]);

    a_ready_complete :
    assert property (@(posedge clk) disable iff (!rst_n) ready[s] && !ready_q[s] |-> complete[s]);

    a_ready_ends :
    assert property (@(posedge clk) disable iff (!rst_n) !ready[s] && ready_q[s] |-> start_q[s]);
  end

  // hand-over requests
  a_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ho_start |-> ready[ho_start_slot]);

  a_start_alone :
  assert property (@(posedge clk) disable iff (!rst_n) ho_start |->
                   !acc_handover[0] && !acc_handover[1]);

  a_finish_in_handover :
  assert property (@(posedge clk) disable iff (!rst_n) ho_finish |->
                   acc_handover[0] || acc_handover[1]);

endmodule

bind sam_csyn_acc_ctrl sam_csyn_acc_checker #(
    .TERM_LATENCY(TERM_LATENCY)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .open_valid(open_valid),
    .open_slot(open_slot),
    .open_enable(open_enable),
    .beat_valid(beat_valid),
    .beat_slot(beat_slot),
    .beat_row(beat_row),
    .end_valid(end_valid),
    .end_slot(end_slot),
    .end_accept(end_accept),
    .ho_start(ho_start),
    .ho_start_slot(ho_start_slot),
    .ho_finish(ho_finish),
    .pending(pending),
    .ready(ready),
    .stage_write(stage_write),
    .add_valid(add_valid),
    .add_slot(add_slot),
    .add_row(add_row),
    .add_slice(add_slice),
    .fb_dup(fb_dup),
    .fb_ovf(fb_ovf),
    .acc_free(acc_free),
    .acc_open(acc_open),
    .acc_closed(acc_closed),
    .acc_ready(acc_ready),
    .acc_handover(acc_handover),
    .acc_drain(acc_drain),
    .holder_q(holder_q),
    .waiter_q(waiter_q),
    .waiter_slot_q(waiter_slot_q),
    .head_q(head_q),
    .tail_q(tail_q),
    .boundary_q(boundary_q),
    .collecting_q(collecting_q),
    .add_busy_q(add_busy_q),
    .add_acc_q(add_acc_q)
);

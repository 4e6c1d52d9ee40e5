// Accumulator pool and stage control

module sam_csyn_acc_ctrl
  import sam_pkg::*;
#(
    parameter int TERM_LATENCY = 2
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                open_valid,
    input  slot_t                               open_slot,
    input  logic                                open_enable,
    input  logic                                beat_valid,
    input  slot_t                               beat_slot,
    input  row_t                                beat_row,
    input  logic                                end_valid,
    input  slot_t                               end_slot,
    input  logic                                end_accept,
    input  logic                                end_duplicate,
    input  logic                                close_valid,
    input  slot_t                               close_slot,
    input  logic                                ho_start,
    input  slot_t                               ho_start_slot,
    input  logic                                ho_finish,
    output acc_t                                ho_acc,
    output logic                                pending          [NUM_SLOTS],
    output logic                                ready            [NUM_SLOTS],
    output logic                                slot_held        [NUM_SLOTS],
    output logic                                stage_write      [  NUM_ACC],
    output logic   [$clog2(ACC_STAGE_ROWS)-1:0] stage_write_entry[  NUM_ACC],
    output logic                                stage_read       [  NUM_ACC],
    output logic   [$clog2(ACC_STAGE_ROWS)-1:0] stage_read_entry,
    output slice_t                              stage_read_slice,
    output acc_t                                term_acc,
    output row_t                                term_row,
    output logic                                add_valid        [  NUM_ACC],
    output slot_t                               add_slot,
    output row_t                                add_row,
    output slice_t                              add_slice,
    output logic                                take             [  NUM_ACC],
    output logic                                fb_disabled,
    output logic                                fb_none,
    output logic                                fb_dup,
    output logic                                fb_ovf
);

  localparam int ENTRY_W = $clog2(ACC_STAGE_ROWS);
  localparam int PTR_W = ENTRY_W + 1;
  localparam int PIPE_DEPTH = 1 + TERM_LATENCY;
  localparam slice_t LAST_SLICE = slice_t'(NUM_SLICES - 1);

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [PTR_W-1:0] ptr_t;

  typedef enum logic [2:0] {
    ACC_FREE     = 3'd0,
    ACC_OPEN     = 3'd1,
    ACC_CLOSED   = 3'd2,
    ACC_READY    = 3'd3,
    ACC_HANDOVER = 3'd4,
    ACC_DRAIN    = 3'd5
  } acc_state_e;

  acc_state_e state_q        [   NUM_ACC];
  acc_state_e state_n        [   NUM_ACC];
  slot_t      holder_q       [   NUM_ACC];
  slot_t      holder_n       [   NUM_ACC];
  logic       waiter_q       [   NUM_ACC];
  logic       waiter_n       [   NUM_ACC];
  slot_t      waiter_slot_q  [   NUM_ACC];
  slot_t      waiter_slot_n  [   NUM_ACC];
  logic       waiter_closed_q[   NUM_ACC];
  logic       waiter_closed_n[   NUM_ACC];
  ptr_t       head_q         [   NUM_ACC];
  ptr_t       head_n         [   NUM_ACC];
  ptr_t       tail_q         [   NUM_ACC];
  ptr_t       tail_n         [   NUM_ACC];
  ptr_t       boundary_q     [   NUM_ACC];
  ptr_t       boundary_n     [   NUM_ACC];
  logic       collecting_q   [   NUM_ACC];
  logic       collecting_n   [   NUM_ACC];
  logic       row_start      [   NUM_ACC];
  row_t       entry_row_q    [   NUM_ACC] [ACC_STAGE_ROWS];
  acc_t       last_opened_q;
  acc_t       last_opened_n;

  logic       add_busy_q;
  logic       add_busy_n;
  acc_t       add_acc_q;
  acc_t       add_acc_n;
  logic       adding_q       [   NUM_ACC];
  logic       adding_n       [   NUM_ACC];
  acc_t       turn_q;
  acc_t       turn_n;
  slice_t     add_slice_q;
  slice_t     add_slice_n;
  logic       pipe_valid_q   [PIPE_DEPTH];
  acc_t       pipe_acc_q     [PIPE_DEPTH];
  slot_t      pipe_slot_q    [PIPE_DEPTH];
  row_t       pipe_row_q     [PIPE_DEPTH];
  slice_t     pipe_slice_q   [PIPE_DEPTH];

  acc_t       ho_acc_q;
  acc_t       ho_acc_n;
  logic       take_q         [   NUM_ACC];
  logic       take_n         [   NUM_ACC];
  logic       fb_disabled_n;
  logic       fb_none_n;
  logic       fb_dup_n;
  logic       fb_ovf_n;

  ptr_t       holder_rows    [   NUM_ACC];
  logic       inflight       [   NUM_ACC];
  logic       avail          [   NUM_ACC];
  logic       finishing      [   NUM_ACC];
  ptr_t       drop_tail      [   NUM_ACC];
  ptr_t       rows_n         [   NUM_ACC];
  logic       eligible       [   NUM_ACC];
  logic       last_slice;
  logic       can_pick;
  logic       pick;
  acc_t       picked;
  logic       free_found;
  acc_t       free_acc;

  // flag each state for the bound checker
  logic       acc_free       [   NUM_ACC];
  logic       acc_open       [   NUM_ACC];
  logic       acc_closed     [   NUM_ACC];
  logic       acc_ready      [   NUM_ACC];
  logic       acc_handover   [   NUM_ACC];
  logic       acc_drain      [   NUM_ACC];

  for (genvar a = 0; a < NUM_ACC; a++) begin : g_state_flags
    assign acc_free[a]     = state_q[a] == ACC_FREE;
    assign acc_open[a]     = state_q[a] == ACC_OPEN;
    assign acc_closed[a]   = state_q[a] == ACC_CLOSED;
    assign acc_ready[a]    = state_q[a] == ACC_READY;
    assign acc_handover[a] = state_q[a] == ACC_HANDOVER;
    assign acc_drain[a]    = state_q[a] == ACC_DRAIN;
  end

  // The entry of a beat is the tail after this cycle's end, which the pool's other events
  // cannot change while the beat is written. Computing it from the registers keeps the hand-over
  // finish off the entry path.
  ptr_t entry_base[NUM_ACC];
  logic row_start_q[NUM_ACC];
  row_t row_start_row_q;
  logic [ENTRY_W-1:0] row_start_entry_q[NUM_ACC];

  always_comb begin
    for (int a = 0; a < NUM_ACC; a++) begin
      logic holder_end;
      logic waiter_end;
      holder_end = end_valid && state_q[a] == ACC_OPEN && holder_q[a] == end_slot;
      waiter_end = end_valid && waiter_q[a] && !waiter_closed_q[a] && waiter_slot_q[a] == end_slot;

      // A waiting block that falls back at its end leaves the tail at the boundary, where a
      // block that opens in the same cycle puts its first row.
      if (waiter_end && end_duplicate) begin
        entry_base[a] = boundary_q[a];
      end else begin
        entry_base[a] = tail_q[a] +
            ptr_t'((holder_end || waiter_end) && !end_duplicate && end_accept && collecting_q[a]);
      end
      stage_write_entry[a] = entry_base[a][ENTRY_W-1:0];
    end
  end

  // derive each accumulator's status from its registers
  // The pool takes the adder's accumulator from adding_q, one flop per accumulator, because
  // add_acc_q also selects the stage read and the sideband of every add and drives a large load.
  assign last_slice = add_slice_q == LAST_SLICE;

  always_comb begin
    for (int a = 0; a < NUM_ACC; a++) begin
      holder_rows[a] = (waiter_q[a] ? boundary_q[a] : tail_q[a]) - head_q[a];
      finishing[a] = adding_q[a] && last_slice;
      inflight[a] = adding_q[a];
      for (int k = 0; k < PIPE_DEPTH; k++) begin
        inflight[a] |= pipe_valid_q[k] && pipe_acc_q[k] == acc_t'(a);
      end
      avail[a] = (state_q[a] == ACC_OPEN || state_q[a] == ACC_CLOSED) &&
          holder_rows[a] > ptr_t'(adding_q[a]);
    end
  end

  // The two stages take turns when both have rows, so a stage that waits for a hand-over
  // never holds back the other. turn_q names the stage not picked last.
  always_comb begin
    can_pick = !add_busy_q || last_slice;
    pick = can_pick && (avail[0] || avail[1]);
    picked = (avail[0] && avail[1]) ? turn_q : acc_t'(avail[1]);
    for (int a = 0; a < NUM_ACC; a++) begin
      adding_n[a] = pick ? picked == acc_t'(a) : adding_q[a] && !last_slice;
    end
  end

  // A stage that falls back keeps only the row that the adder holds in the next cycle.
  always_comb begin
    for (int a = 0; a < NUM_ACC; a++) begin
      drop_tail[a] = head_q[a] + ptr_t'(finishing[a]) + ptr_t'(adding_n[a]);
    end
  end

  always_comb begin
    state_n = state_q;
    holder_n = holder_q;
    waiter_n = waiter_q;
    waiter_slot_n = waiter_slot_q;
    waiter_closed_n = waiter_closed_q;
    head_n = head_q;
    tail_n = tail_q;
    boundary_n = boundary_q;
    collecting_n = collecting_q;
    last_opened_n = last_opened_q;
    add_busy_n = add_busy_q;
    add_acc_n = add_acc_q;
    turn_n = turn_q;
    add_slice_n = add_slice_q;
    ho_acc_n = ho_acc_q;
    fb_disabled_n = 1'b0;
    fb_none_n = 1'b0;
    fb_dup_n = 1'b0;
    fb_ovf_n = 1'b0;
    free_found = 1'b0;
    free_acc = '0;
    eligible = '{default: 1'b0};
    take_n = '{default: 1'b0};
    row_start = '{default: 1'b0};
    stage_write = '{default: 1'b0};

    // step the adder one beat, and pick the next row when a row ends
    stage_read_entry = head_q[add_acc_q][ENTRY_W-1:0];
    stage_read_slice = add_slice_q;
    for (int a = 0; a < NUM_ACC; a++) begin
      stage_read[a] = adding_q[a];
      head_n[a] = head_q[a] + ptr_t'(finishing[a]);
    end
    if (add_busy_q) begin
      if (last_slice) begin
        add_busy_n = 1'b0;
      end else begin
        add_slice_n = add_slice_q + slice_t'(1);
      end
    end
    if (pick) begin
      add_busy_n  = 1'b1;
      add_slice_n = '0;
      add_acc_n   = picked;
      turn_n      = acc_t'(!picked);
    end

    // count each stage's rows after its row end
    // A duplicate end drops its stage to at most the adder's row, so the count takes 0 there,
    // which keeps the pick off the overflow check.
    for (int a = 0; a < NUM_ACC; a++) begin
      rows_n[a] = tail_q[a] - head_n[a];
    end

    // retire closed blocks, hand-overs and drains
    for (int a = 0; a < NUM_ACC; a++) begin
      case (state_q[a])
        ACC_CLOSED: begin
          if (holder_rows[a] == '0 && !inflight[a]) state_n[a] = ACC_READY;
        end
        ACC_READY: begin
          if (ho_start && ho_start_slot == holder_q[a]) begin
            state_n[a] = ACC_HANDOVER;
            ho_acc_n   = acc_t'(a);
          end
        end
        ACC_HANDOVER: begin
          if (ho_finish) begin
            if (waiter_q[a]) begin
              state_n[a]  = waiter_closed_q[a] ? ACC_CLOSED : ACC_OPEN;
              holder_n[a] = waiter_slot_q[a];
              waiter_n[a] = 1'b0;
              take_n[a]   = 1'b1;
            end else begin
              state_n[a] = ACC_FREE;
            end
          end
        end
        ACC_DRAIN: begin
          if (tail_q[a] == head_q[a] && !inflight[a]) state_n[a] = ACC_FREE;
        end
        default: begin
        end
      endcase
    end

    // apply row ends
    if (end_valid) begin
      for (int a = 0; a < NUM_ACC; a++) begin
        if (state_n[a] == ACC_OPEN && holder_n[a] == end_slot) begin
          if (end_duplicate) begin
            state_n[a] = ACC_DRAIN;
            collecting_n[a] = 1'b0;
            tail_n[a] = drop_tail[a];
            rows_n[a] = '0;
            fb_dup_n = 1'b1;
          end else if (collecting_n[a]) begin
            collecting_n[a] = 1'b0;
            if (end_accept) begin
              tail_n[a] = tail_n[a] + ptr_t'(1);
              rows_n[a] = rows_n[a] + ptr_t'(1);
            end
          end
        end else if (waiter_n[a] && !waiter_closed_n[a] && waiter_slot_n[a] == end_slot) begin
          if (end_duplicate) begin
            waiter_n[a] = 1'b0;
            collecting_n[a] = 1'b0;
            tail_n[a] = boundary_n[a];
            rows_n[a] = boundary_n[a] - head_n[a];
            fb_dup_n = 1'b1;
          end else if (collecting_n[a]) begin
            collecting_n[a] = 1'b0;
            if (end_accept) begin
              tail_n[a] = tail_n[a] + ptr_t'(1);
              rows_n[a] = rows_n[a] + ptr_t'(1);
            end
          end
        end
      end
    end

    // apply closes, which drop a row that never ended
    if (close_valid) begin
      for (int a = 0; a < NUM_ACC; a++) begin
        if (state_n[a] == ACC_OPEN && holder_n[a] == close_slot) begin
          state_n[a] = ACC_CLOSED;
          collecting_n[a] = 1'b0;
        end else if (waiter_n[a] && waiter_slot_n[a] == close_slot) begin
          waiter_closed_n[a] = 1'b1;
          collecting_n[a] = 1'b0;
        end
      end
    end

    // assign opens, a free accumulator first, else one whose block closed
    if (open_valid) begin
      if (!open_enable) begin
        fb_disabled_n = 1'b1;
      end else begin
        for (int a = NUM_ACC - 1; a >= 0; a--) begin
          if (state_n[a] == ACC_FREE) begin
            free_found = 1'b1;
            free_acc   = acc_t'(a);
          end
          eligible[a] = !waiter_n[a] && (state_n[a] == ACC_CLOSED || state_n[a] == ACC_READY ||
                                         state_n[a] == ACC_HANDOVER);
        end
        if (free_found) begin
          state_n[free_acc]  = ACC_OPEN;
          holder_n[free_acc] = open_slot;
          take_n[free_acc]   = 1'b1;
          last_opened_n      = free_acc;
        end else if (eligible[0] || eligible[1]) begin
          // Wait on the accumulator whose block opened first. Its hand-over comes first, because
          // first passes run in open order.
          free_acc = (eligible[0] && eligible[1]) ? !last_opened_n : acc_t'(eligible[1]);
          last_opened_n = free_acc;
          waiter_n[free_acc] = 1'b1;
          waiter_slot_n[free_acc] = open_slot;
          waiter_closed_n[free_acc] = 1'b0;
          boundary_n[free_acc] = tail_n[free_acc];
        end else begin
          fb_none_n = 1'b1;
        end
      end
    end

    // collect beats, a row's first beat taking a stage entry
    if (beat_valid) begin
      for (int a = 0; a < NUM_ACC; a++) begin
        if (state_n[a] == ACC_OPEN && holder_n[a] == beat_slot) begin
          if (!collecting_n[a]) begin
            if (rows_n[a] >= ptr_t'(ACC_STAGE_ROWS)) begin
              state_n[a] = ACC_DRAIN;
              tail_n[a]  = drop_tail[a];
              fb_ovf_n   = 1'b1;
            end else begin
              collecting_n[a] = 1'b1;
              row_start[a] = 1'b1;
            end
          end
          stage_write[a] = collecting_n[a];
        end else if (waiter_n[a] && !waiter_closed_n[a] && waiter_slot_n[a] == beat_slot) begin
          if (!collecting_n[a]) begin
            if (rows_n[a] >= ptr_t'(ACC_STAGE_ROWS)) begin
              waiter_n[a] = 1'b0;
              tail_n[a]   = boundary_n[a];
              fb_ovf_n    = 1'b1;
            end else begin
              collecting_n[a] = 1'b1;
              row_start[a] = 1'b1;
            end
          end
          stage_write[a] = collecting_n[a];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= '{default: ACC_FREE};
      holder_q <= '{default: '0};
      waiter_q <= '{default: 1'b0};
      waiter_slot_q <= '{default: '0};
      waiter_closed_q <= '{default: 1'b0};
      head_q <= '{default: '0};
      tail_q <= '{default: '0};
      boundary_q <= '{default: '0};
      collecting_q <= '{default: 1'b0};
      last_opened_q <= '0;
      add_busy_q <= 1'b0;
      add_acc_q <= '0;
      adding_q <= '{default: 1'b0};
      turn_q <= acc_t'(1);
      add_slice_q <= '0;
      pipe_valid_q <= '{default: 1'b0};
      ho_acc_q <= '0;
      take_q <= '{default: 1'b0};
      fb_disabled <= 1'b0;
      fb_none <= 1'b0;
      fb_dup <= 1'b0;
      fb_ovf <= 1'b0;
    end else begin
      state_q <= state_n;
      holder_q <= holder_n;
      waiter_q <= waiter_n;
      waiter_slot_q <= waiter_slot_n;
      waiter_closed_q <= waiter_closed_n;
      head_q <= head_n;
      tail_q <= tail_n;
      boundary_q <= boundary_n;
      collecting_q <= collecting_n;
      last_opened_q <= last_opened_n;
      add_busy_q <= add_busy_n;
      add_acc_q <= add_acc_n;
      adding_q <= adding_n;
      turn_q <= turn_n;
      add_slice_q <= add_slice_n;
      pipe_valid_q[0] <= add_busy_q;
      for (int k = 1; k < PIPE_DEPTH; k++) pipe_valid_q[k] <= pipe_valid_q[k-1];
      ho_acc_q <= ho_acc_n;
      take_q <= take_n;
      fb_disabled <= fb_disabled_n;
      fb_none <= fb_none_n;
      fb_dup <= fb_dup_n;
      fb_ovf <= fb_ovf_n;
    end
  end

  // write the row numbers of new entries a cycle late, like the beats, and carry the sideband
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_start_q <= '{default: 1'b0};
    end else begin
      row_start_q <= row_start;
    end
  end

  always_ff @(posedge clk) begin
    row_start_row_q   <= beat_row;
    row_start_entry_q <= stage_write_entry;
    for (int a = 0; a < NUM_ACC; a++) begin
      if (row_start_q[a]) entry_row_q[a][row_start_entry_q[a]] <= row_start_row_q;
    end
    pipe_acc_q[0]   <= add_acc_q;
    pipe_slot_q[0]  <= holder_q[add_acc_q];
    pipe_row_q[0]   <= entry_row_q[add_acc_q][head_q[add_acc_q][ENTRY_W-1:0]];
    pipe_slice_q[0] <= add_slice_q;
    for (int k = 1; k < PIPE_DEPTH; k++) begin
      pipe_acc_q[k]   <= pipe_acc_q[k-1];
      pipe_slot_q[k]  <= pipe_slot_q[k-1];
      pipe_row_q[k]   <= pipe_row_q[k-1];
      pipe_slice_q[k] <= pipe_slice_q[k-1];
    end
  end

  // drive the slot status and the adds
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      pending[s]   = 1'b0;
      ready[s]     = 1'b0;
      slot_held[s] = 1'b0;
      for (int a = 0; a < NUM_ACC; a++) begin
        if (holder_q[a] == slot_t'(s)) begin
          pending[s] |= state_q[a] == ACC_OPEN || state_q[a] == ACC_CLOSED;
          ready[s] |= state_q[a] == ACC_READY;
          slot_held[s] |= state_q[a] != ACC_FREE;
        end
        if (waiter_q[a] && waiter_slot_q[a] == slot_t'(s)) begin
          pending[s]   = 1'b1;
          slot_held[s] = 1'b1;
        end
      end
    end
    for (int a = 0; a < NUM_ACC; a++) begin
      add_valid[a] = pipe_valid_q[PIPE_DEPTH-1] && pipe_acc_q[PIPE_DEPTH-1] == acc_t'(a);
    end
  end

  assign ho_acc = ho_acc_n;
  assign take = take_q;
  assign term_acc = pipe_acc_q[0];
  assign term_row = pipe_row_q[0];
  assign add_slot = pipe_slot_q[PIPE_DEPTH-1];
  assign add_row = pipe_row_q[PIPE_DEPTH-1];
  assign add_slice = pipe_slice_q[PIPE_DEPTH-1];

endmodule

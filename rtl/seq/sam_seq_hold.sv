// Staging windows and holds of failed blocks

module sam_seq_hold
  import sam_pkg::*;
  import sam_seq_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // configuration
    input  logic     [DEADLINE_W-1:0] hold_cycles,
    input  logic                      flush,
    input  logic                      mode_pending,
    // ingest
    input  logic                      newest_valid,
    input  blk_t                      newest_block,
    input  logic                      alloc,
    input  slot_t                     alloc_slot,
    input  blk_t                      alloc_block,
    input  logic     [ NUM_SLOTS-1:0] closing,
    output logic                      stage_open   [NUM_SLOTS],
    output blk_t                      stage_block  [NUM_SLOTS],
    output logic                      release_valid,
    output slot_t                     release_slot,
    // slots
    input  logic                      held         [NUM_SLOTS],
    input  logic     [           2:0] free_count,
    output logic                      window       [NUM_SLOTS],
    output logic                      eligible     [NUM_SLOTS],
    // decode end and re-pass
    input  logic                      dec_finish,
    input  slot_t                     fin_slot,
    input  slot_t                     ctx_slot       [NUM_CTX],
    input  logic                      fin_failed,
    input  logic                      fin_early,
    input  logic                      fin_redecoded,
    input  logic                      redo_done,
    input  slot_t                     redo_slot,
    input  row_map_t                  redo_replaced,
    output logic     [           6:0] ctx_replaced   [NUM_CTX]
);

  localparam int GROUPS = 16;
  localparam int GROUP_BITS = 16;
  localparam int PART_W = 5;
  localparam int COUNT_W = 7;

  typedef logic signed [15:0] distance_t;

  logic                   window_q       [NUM_SLOTS];
  logic                   eligible_q     [NUM_SLOTS];
  blk_t                   block_q        [NUM_SLOTS];
  logic  [DEADLINE_W-1:0] held_for_q     [NUM_SLOTS];
  logic                   pending_q      [NUM_SLOTS];
  logic  [   COUNT_W-1:0] replaced_q     [NUM_SLOTS];
  logic                   release_q;
  slot_t                  release_slot_q;

  // replaced row count, two stages
  logic                   count_valid_q;
  slot_t                  count_slot_q;
  logic  [    PART_W-1:0] part_q         [   GROUPS];

  logic                   hold_on;
  logic                   few_free;
  logic                   fin_release;
  logic                   late           [NUM_SLOTS];
  logic                   timed_out      [NUM_SLOTS];
  logic                   pick_valid;
  slot_t                  pick_slot;
  logic  [   COUNT_W-1:0] part_sum;
  logic                   release_wait   [NUM_SLOTS];
  logic                   fin_eligible;

  assign hold_on = (hold_cycles != '0);
  assign few_free = (free_count < 3'd2);

  // A block whose decode ends clean, ends early or ends a second decode gives its staged rows
  // back at once. A failed first decode keeps them for its re-pass.
  assign fin_release = dec_finish && fin_eligible && (!fin_failed || fin_early || fin_redecoded);

  // window close events per slot
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      late[s] = newest_valid && (distance_t'(newest_block - block_q[s]) >= distance_t'(LATE_WINDOW));
      timed_out[s] = held[s] && (held_for_q[s] >= hold_cycles);
    end
  end

  // next release, lowest slot first
  always_comb begin
    pick_valid = 1'b0;
    pick_slot  = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (pending_q[s]) begin
        pick_valid = 1'b1;
        pick_slot  = slot_t'(s);
      end
    end
  end

  always_comb begin
    part_sum = '0;
    for (int g = 0; g < GROUPS; g++) begin
      part_sum = part_sum + COUNT_W'(part_q[g]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        window_q[s] <= 1'b0;
        eligible_q[s] <= 1'b0;
        block_q[s] <= '0;
        held_for_q[s] <= '0;
        pending_q[s] <= 1'b0;
        replaced_q[s] <= '0;
      end
      release_q <= 1'b0;
      release_slot_q <= '0;
      count_valid_q <= 1'b0;
      count_slot_q <= '0;
      for (int g = 0; g < GROUPS; g++) begin
        part_q[g] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        // take the block number at the open
        if (alloc && (alloc_slot == slot_t'(s))) begin
          block_q[s] <= alloc_block;
        end

        // Open at the closing beat that ingest names, so that a late row on the next beat finds
        // the window open. The close record of the walk comes several cycles later and leaves
        // the window alone. A flush names no slot.
        if (closing[s]) begin
          window_q[s] <= hold_on && !flush && !mode_pending;
          eligible_q[s] <= hold_on && !flush && !mode_pending;
          replaced_q[s] <= '0;
        end else if (flush || mode_pending || late[s] || timed_out[s] || (held[s] && few_free)) begin
          window_q[s] <= 1'b0;
        end

        // count hold cycles
        if (held[s]) begin
          if (held_for_q[s] != '1) begin
            held_for_q[s] <= held_for_q[s] + DEADLINE_W'(1);
          end
        end else begin
          held_for_q[s] <= '0;
        end
      end

      // give staged rows back at the decode end or at the re-pass, one slot per cycle
      release_q <= pick_valid;
      release_slot_q <= pick_slot;
      if (pick_valid) begin
        pending_q[pick_slot] <= 1'b0;
      end
      if (fin_release) begin
        window_q[fin_slot]   <= 1'b0;
        eligible_q[fin_slot] <= 1'b0;
        pending_q[fin_slot]  <= 1'b1;
      end
      // A re-pass owes ingest a release only when its block had a staging window. A combined
      // re-read closed with HOLD = 0, in a flush or with a mode change pending never had one.
      // Compare per slot, because the slot number can name an entry past the sixth.
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (redo_done && (redo_slot == slot_t'(s)) && eligible_q[s]) begin
          eligible_q[s] <= 1'b0;
          pending_q[s]  <= 1'b1;
        end
      end

      // count the replaced rows
      count_valid_q <= redo_done;
      if (redo_done) begin
        count_slot_q <= redo_slot;
        for (int g = 0; g < GROUPS; g++) begin
          part_q[g] <= count16(redo_replaced[g*GROUP_BITS+:GROUP_BITS]);
        end
      end
      if (count_valid_q) begin
        replaced_q[count_slot_q] <= part_sum;
      end
    end
  end

  // outputs per slot
  always_comb begin
    fin_eligible = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      stage_open[s] = window_q[s] && hold_on;
      stage_block[s] = block_q[s];
      window[s] = window_q[s];
      release_wait[s] = pending_q[s] || (release_q && (release_slot_q == slot_t'(s)));
      eligible[s] = eligible_q[s];
      if (fin_slot == slot_t'(s)) begin
        fin_eligible = eligible_q[s];
      end
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_replaced[c] = '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (ctx_slot[c] == slot_t'(s)) begin
          ctx_replaced[c] = replaced_q[s];
        end
      end
    end
  end

  assign release_valid = release_q;
  assign release_slot  = release_slot_q;

endmodule

// Rewrite queue proof harness

module sam_fmt_rwq_formal
  import sam_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push,
    input slot_t                  push_slot,
    input blk_t                   push_block,
    input row_t                   push_row,
    input retry_t                 push_count,
    input logic   [NUM_SLOTS-1:0] purge,
    input logic                   pop,
    input blk_t                   first_block_in,
    input row_t                   first_row_in,
    input blk_t                   second_block_in,
    input row_t                   second_row_in
);

  localparam int PW = $clog2(RWQ_DEPTH);
  localparam int CW = PW + 1;

  logic   full;
  logic   head_valid;
  slot_t  head_slot;
  blk_t   head_block;
  row_t   head_row;
  retry_t head_count;
  logic   empty;

  sam_fmt_rwq u_rwq (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_slot(push_slot),
      .push_block(push_block),
      .push_row(push_row),
      .push_count(push_count),
      .full(full),
      .purge(purge),
      .head_valid(head_valid),
      .head_slot(head_slot),
      .head_block(head_block),
      .head_row(head_row),
      .head_count(head_count),
      .pop(pop),
      .empty(empty)
  );

  logic [1:0] cycle = 2'd0;

  always_ff @(posedge clk) begin
    if (cycle != 2'd3) begin
      cycle <= cycle + 2'd1;
    end
  end

  // Two tracked entries, named by a block and row that no other push carries
  blk_t first_block;
  row_t first_row;
  blk_t second_block;
  row_t second_row;

  always_ff @(posedge clk) begin
    first_block  <= first_block_in;
    first_row    <= first_row_in;
    second_block <= second_block_in;
    second_row   <= second_row_in;
  end

  logic accept;
  logic taken;
  logic push_first;
  logic push_second;
  logic pop_first;
  logic pop_second;

  assign accept = push && !full;
  assign taken = pop && head_valid;
  assign push_first = accept && push_block == first_block_in && push_row == first_row_in;
  assign push_second = accept && push_block == second_block_in && push_row == second_row_in;
  assign pop_first = taken && head_block == first_block_in && head_row == first_row_in;
  assign pop_second = taken && head_block == second_block_in && head_row == second_row_in;

  // Follow each tracked entry from its push to its pop or purge
  logic          first_seen;
  logic          first_pending;
  logic          first_popped;
  logic          first_purged;
  logic   [PW:0] first_ptr;
  slot_t         first_slot;
  retry_t        first_count;
  logic          second_seen;
  logic          second_pending;
  logic          second_popped;
  logic          second_purged;
  logic   [PW:0] second_ptr;
  slot_t         second_slot;
  retry_t        second_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_seen     <= 1'b0;
      first_pending  <= 1'b0;
      first_popped   <= 1'b0;
      first_purged   <= 1'b0;
      first_ptr      <= '0;
      first_slot     <= '0;
      first_count    <= '0;
      second_seen    <= 1'b0;
      second_pending <= 1'b0;
      second_popped  <= 1'b0;
      second_purged  <= 1'b0;
      second_ptr     <= '0;
      second_slot    <= '0;
      second_count   <= '0;
    end else begin
      if (push_first) begin
        first_seen    <= 1'b1;
        first_pending <= !purge[push_slot];
        first_purged  <= purge[push_slot];
        first_ptr     <= u_rwq.write_ptr;
        first_slot    <= push_slot;
        first_count   <= push_count;
      end else if (first_pending && purge[first_slot]) begin
        first_pending <= 1'b0;
        first_purged  <= 1'b1;
      end else if (pop_first) begin
        first_pending <= 1'b0;
        first_popped  <= 1'b1;
      end
      if (push_second) begin
        second_seen    <= 1'b1;
        second_pending <= !purge[push_slot];
        second_purged  <= purge[push_slot];
        second_ptr     <= u_rwq.write_ptr;
        second_slot    <= push_slot;
        second_count   <= push_count;
      end else if (second_pending && purge[second_slot]) begin
        second_pending <= 1'b0;
        second_purged  <= 1'b1;
      end else if (pop_second) begin
        second_pending <= 1'b0;
        second_popped  <= 1'b1;
      end
    end
  end

  // Places between the head and the tail
  logic [PW:0] places;
  logic [PW:0] first_offset;
  logic [PW:0] second_offset;
  logic [PW:0] entry_offset  [RWQ_DEPTH];

  assign places = u_rwq.write_ptr - u_rwq.read_ptr;
  assign first_offset = first_ptr - u_rwq.read_ptr;
  assign second_offset = second_ptr - u_rwq.read_ptr;

  always_comb begin
    for (int e = 0; e < RWQ_DEPTH; e++) begin
      entry_offset[e] = {1'b0, PW'(e) - u_rwq.read_ptr[PW-1:0]};
    end
  end

  // A refused push leaves the tail
  logic        refused;
  logic [PW:0] refused_ptr;

  always_ff @(posedge clk) begin
    refused     <= rst_n && push && full;
    refused_ptr <= u_rwq.write_ptr;
  end

  // Reset first, then the formatter's slot range, a tracked block and row pushed
  // at most once each, and the first tracked entry ahead of the second
  always_comb begin
    if (cycle == 2'd0) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (first_block_in == first_block && first_row_in == first_row);
      assume (second_block_in == second_block && second_row_in == second_row);
    end
    assume (first_block_in != second_block_in || first_row_in != second_row_in);
    assume (push_slot < slot_t'(NUM_SLOTS));
    assume (!(push_first && first_seen));
    assume (!(push_second && (second_seen || !first_seen)));
  end

  always_comb begin
    if (cycle != 2'd0) begin
      // a push is never taken while the queue reports full
      assert (places <= CW'(RWQ_DEPTH));
      assert (full == (places == CW'(RWQ_DEPTH)));
      assert (empty == (places == '0));
      if (refused) begin
        assert (u_rwq.write_ptr == refused_ptr);
      end

      // live entries lie between the head and the tail, on a slot in range
      for (int e = 0; e < RWQ_DEPTH; e++) begin
        if (u_rwq.live[e]) begin
          assert (entry_offset[e] < places);
          assert (u_rwq.entry_slot[e] < slot_t'(NUM_SLOTS));
          if (u_rwq.entry_block[e] == first_block && u_rwq.entry_row[e] == first_row) begin
            assert (first_pending && first_ptr[PW-1:0] == PW'(e));
          end
          if (u_rwq.entry_block[e] == second_block && u_rwq.entry_row[e] == second_row) begin
            assert (second_pending && second_ptr[PW-1:0] == PW'(e));
          end
        end
      end

      // the head registers hold the entry at the read pointer while it is live
      assert (u_rwq.head_live == u_rwq.live[u_rwq.read_index]);
      if (u_rwq.head_live) begin
        assert (!empty);
      end
      if (u_rwq.head_live) begin
        assert (head_slot == u_rwq.entry_slot[u_rwq.read_index]);
        assert (head_block == u_rwq.entry_block[u_rwq.read_index]);
        assert (head_row == u_rwq.entry_row[u_rwq.read_index]);
        assert (head_count == u_rwq.entry_count[u_rwq.read_index]);
        assert (u_rwq.head_select == NUM_SLOTS'(1) << head_slot);
      end

      // a tracked entry is popped only while pending, so once, never after its purge
      if (pop_first) begin
        assert (first_pending);
        assert (head_slot == first_slot && head_count == first_count);
      end
      if (pop_second) begin
        assert (second_pending);
        assert (head_slot == second_slot && head_count == second_count);
      end

      // push order
      if (pop_second) begin
        assert (!first_pending);
      end

      // a pending entry stays queued and live, so the head reaches it
      assert (!(first_pending && (first_popped || first_purged)));
      assert (!(first_popped && first_purged));
      assert (!(second_pending && (second_popped || second_purged)));
      assert (!(second_popped && second_purged));
      assert (first_seen == (first_pending || first_popped || first_purged));
      assert (second_seen == (second_pending || second_popped || second_purged));
      if (second_seen) begin
        assert (first_seen);
      end
      if (first_pending) begin
        assert (first_offset < places);
        assert (u_rwq.live[first_ptr[PW-1:0]]);
        assert (u_rwq.entry_block[first_ptr[PW-1:0]] == first_block);
        assert (u_rwq.entry_row[first_ptr[PW-1:0]] == first_row);
        assert (u_rwq.entry_slot[first_ptr[PW-1:0]] == first_slot);
        assert (u_rwq.entry_count[first_ptr[PW-1:0]] == first_count);
      end
      if (second_pending) begin
        assert (second_offset < places);
        assert (u_rwq.live[second_ptr[PW-1:0]]);
        assert (u_rwq.entry_block[second_ptr[PW-1:0]] == second_block);
        assert (u_rwq.entry_row[second_ptr[PW-1:0]] == second_row);
        assert (u_rwq.entry_slot[second_ptr[PW-1:0]] == second_slot);
        assert (u_rwq.entry_count[second_ptr[PW-1:0]] == second_count);
      end
      if (first_pending && second_pending) begin
        assert (first_offset < second_offset);
      end
    end
  end

endmodule

// Rewrite queue

module sam_fmt_rwq
  import sam_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   push,
    input  slot_t                  push_slot,
    input  blk_t                   push_block,
    input  row_t                   push_row,
    input  retry_t                 push_count,
    output logic                   full,
    input  logic   [NUM_SLOTS-1:0] purge,
    output logic                   head_valid,
    output slot_t                  head_slot,
    output blk_t                   head_block,
    output row_t                   head_row,
    output retry_t                 head_count,
    input  logic                   pop,
    output logic                   empty
);

  localparam int PW = $clog2(RWQ_DEPTH);

  typedef struct packed {
    slot_t  slot;
    blk_t   block;
    row_t   row;
    retry_t count;
  } entry_t;

  logic   [         PW:0] write_ptr;
  logic   [         PW:0] read_ptr;
  logic   [       PW-1:0] write_index;
  logic   [       PW-1:0] read_index;
  logic   [       PW-1:0] follow_index;
  logic                   head_taken;
  logic                   skip;
  logic   [          7:0] purge_code;
  logic                   accept;
  logic                   push_live;
  logic                   push_follow;
  logic                   push_stay;
  logic                   head_live;
  logic                   follow_live;
  logic                   stay_live;
  entry_t                 follow_entry;
  entry_t                 stay_entry;
  logic   [NUM_SLOTS-1:0] head_select;
  logic   [NUM_SLOTS-1:0] follow_select;
  logic   [NUM_SLOTS-1:0] stay_select;

  logic   [RWQ_DEPTH-1:0] live;
  slot_t                  entry_slot    [RWQ_DEPTH];
  blk_t                   entry_block   [RWQ_DEPTH];
  row_t                   entry_row     [RWQ_DEPTH];
  retry_t                 entry_count   [RWQ_DEPTH];

  assign write_index = write_ptr[PW-1:0];
  assign read_index = read_ptr[PW-1:0];

  // A purged entry keeps its place until the head passes it, so fullness counts places.
  assign empty = write_ptr == read_ptr;
  assign full = (write_ptr - read_ptr) == (PW + 1)'(RWQ_DEPTH);

  // Leave the empty test out, because a live head entry always lies between the pointers. The
  // purge test reads a one-hot copy of the head slot, so that it starts at a register rather
  // than behind the slot decode that the table's pop update also loads.
  assign head_valid = head_live && (head_select & purge) == '0;

  assign purge_code = 8'(purge);
  assign accept = push && !full;
  assign push_live = !purge_code[push_slot];

  // Skip purged entries at the head, one per cycle, or all of them once no entry is live.
  assign skip = !empty && !head_valid;
  assign head_taken = (pop && head_valid) || skip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
    end else begin
      if (accept) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (live == '0) begin
        read_ptr <= write_ptr;
      end else if (head_taken) begin
        read_ptr <= read_ptr + 1'b1;
      end
    end
  end

  // remove every entry of a purged slot, and the taken head
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
    end else begin
      for (int index = 0; index < RWQ_DEPTH; index++) begin
        if (purge_code[entry_slot[index]]) begin
          live[index] <= 1'b0;
        end
      end
      if (head_taken) begin
        live[read_index] <= 1'b0;
      end
      if (accept) begin
        live[write_index] <= push_live;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      entry_slot[write_index]  <= push_slot;
      entry_block[write_index] <= push_block;
      entry_row[write_index]   <= push_row;
      entry_count[write_index] <= push_count;
    end
  end

  // Keep the head entry and its live bit in registers, loaded from the entry that the read
  // pointer moves to, so that the distributor's choice between a rewrite and a new row does not
  // wait for a read of the queue. A push to that entry in the same cycle goes straight in.
  assign follow_index = read_index + 1'b1;
  assign push_follow = accept && (live == '0 || write_index == follow_index);
  assign push_stay = accept && (live == '0 || write_index == read_index);

  // Prepare the head for a taken and a kept head, so that the late pop only selects one.
  always_comb begin
    if (push_follow) begin
      follow_live  = push_live;
      follow_entry = '{slot: push_slot, block: push_block, row: push_row, count: push_count};
    end else begin
      follow_live = live != '0 && live[follow_index] && !purge_code[entry_slot[follow_index]];
      follow_entry = '{
          slot: entry_slot[follow_index],
          block: entry_block[follow_index],
          row: entry_row[follow_index],
          count: entry_count[follow_index]
      };
    end
    if (push_stay) begin
      stay_live  = push_live;
      stay_entry = '{slot: push_slot, block: push_block, row: push_row, count: push_count};
    end else begin
      stay_live  = live != '0 && head_valid;
      stay_entry = '{slot: head_slot, block: head_block, row: head_row, count: head_count};
    end

    // decode the slot of each candidate head
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      follow_select[slot] = follow_entry.slot == slot_t'(slot);
      stay_select[slot]   = push_stay ? push_slot == slot_t'(slot) : head_select[slot];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_live <= 1'b0;
    end else begin
      head_live <= head_taken ? follow_live : stay_live;
    end
  end

  always_ff @(posedge clk) begin
    if (head_taken) begin
      {head_slot, head_block, head_row, head_count} <= follow_entry;
      head_select <= follow_select;
    end else begin
      {head_slot, head_block, head_row, head_count} <= stay_entry;
      head_select <= stay_select;
    end
  end

endmodule

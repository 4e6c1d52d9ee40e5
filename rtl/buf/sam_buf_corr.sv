// Buffer bank correction engine

module sam_buf_corr
  import sam_pkg::*;
#(
    parameter int DEPTH = 32
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  push,
    input  slot_t push_slot,
    input  row_t  push_row,
    input  lane_t push_lane,
    input  gf_t   push_value,
    output logic  full,
    output logic  [NUM_SLOTS-1:0] slot_busy,
    output logic  op_valid,
    output logic  op_write,
    output slot_t op_slot,
    output row_t  op_row,
    output word_t op_wdata,
    input  logic  op_grant,
    input  word_t rdata     [NUM_SLOTS]
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int WRITE_DEPTH = 2;
  localparam int PENDING_W = $clog2(DEPTH + WRITE_DEPTH + 2);

  typedef struct packed {
    slot_t slot;
    row_t  row;
    lane_t lane;
    gf_t   value;
  } entry_t;

  typedef struct packed {
    slot_t slot;
    row_t  row;
    word_t data;
  } pending_t;

  entry_t                     queue            [      DEPTH];
  logic     [      PTR_W-1:0] write_ptr;
  logic     [      PTR_W-1:0] read_ptr;
  logic     [        PTR_W:0] count;

  entry_t                     head;
  logic                       head_valid;
  word_t                      head_mask;

  logic                       read_valid;
  pending_t                   read_entry;
  logic     [WRITE_DEPTH-1:0] write_valid;
  pending_t                   write_entry      [WRITE_DEPTH];

  logic                       match_read;
  logic     [WRITE_DEPTH-1:0] match_write;
  logic                       merge;
  logic                       pop;
  logic                       read_issue;
  logic                       write_done;
  word_t                      read_word;
  word_t                      captured;
  logic     [WRITE_DEPTH-1:0] write_valid_next;
  pending_t                   write_entry_next [WRITE_DEPTH];

  // corrections per slot in the queue, the read and the write buffer
  logic     [  PENDING_W-1:0] pending          [  NUM_SLOTS];

  // queue head and its byte mask
  assign head = queue[read_ptr];
  assign head_valid = count != '0;
  assign full = count == (PTR_W + 1)'(DEPTH);

  for (genvar lane = 0; lane < SLICE_COLS; lane++) begin : g_mask
    assign head_mask[8*lane+:8] = (head.lane == lane_t'(lane)) ? head.value : 8'h00;
  end

  // match the head against words already in flight
  assign match_read = read_valid && read_entry.slot == head.slot && read_entry.row == head.row;

  for (genvar i = 0; i < WRITE_DEPTH; i++) begin : g_match
    assign match_write[i] = write_valid[i] && write_entry[i].slot == head.slot &&
        write_entry[i].row == head.row;
  end

  assign merge = head_valid && (match_read || (match_write != '0));

  // one macro operation per cycle, pending writes first
  // A read is issued only with no write pending, which bounds the write buffer at two entries.
  assign op_valid = write_valid[0] || (head_valid && !merge);
  assign op_write = write_valid[0];
  assign op_slot = write_valid[0] ? write_entry[0].slot : head.slot;
  assign op_row = write_valid[0] ? write_entry[0].row : head.row;
  assign op_wdata = write_entry[0].data ^ ((head_valid && match_write[0]) ? head_mask : '0);

  assign write_done = write_valid[0] && op_grant;
  assign read_issue = !write_valid[0] && head_valid && !merge && op_grant;
  assign pop = merge || read_issue;

  // select the slot that was read
  always_comb begin
    read_word = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (read_entry.slot == slot_t'(slot)) begin
        read_word = rdata[slot];
      end
    end
  end

  // merge the read data with its bytes and any head that hits it
  assign captured = read_word ^ read_entry.data ^ ((head_valid && match_read) ? head_mask : '0);

  // merge, retire, then append the capture
  always_comb begin
    for (int i = 0; i < WRITE_DEPTH; i++) begin
      write_entry_next[i] = write_entry[i];
      if (head_valid && match_write[i]) begin
        write_entry_next[i].data = write_entry[i].data ^ head_mask;
      end
    end
    write_valid_next = write_valid;

    if (write_done) begin
      write_entry_next[0] = write_entry_next[1];
      write_valid_next = {1'b0, write_valid[1]};
    end

    if (read_valid) begin
      if (!write_valid_next[0]) begin
        write_entry_next[0] = '{slot: read_entry.slot, row: read_entry.row, data: captured};
        write_valid_next[0] = 1'b1;
      end else begin
        write_entry_next[1] = '{slot: read_entry.slot, row: read_entry.row, data: captured};
        write_valid_next[1] = 1'b1;
      end
    end
  end

  // queue pointers and control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
      read_valid <= 1'b0;
      write_valid <= '0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      count <= count + (PTR_W + 1)'(push) - (PTR_W + 1)'(pop);
      read_valid <= read_issue;
      write_valid <= write_valid_next;
    end
  end

  // queue storage and in-flight data
  always_ff @(posedge clk) begin
    if (push) begin
      queue[write_ptr] <= '{slot: push_slot, row: push_row, lane: push_lane, value: push_value};
    end
    if (read_issue) begin
      read_entry <= '{slot: head.slot, row: head.row, data: head_mask};
    end
    write_entry <= write_entry_next;
  end

  // Count a word in flight once per slot. A merge retires its correction into a word already
  // counted, and a write retires the word.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        pending[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        pending[slot] <= pending[slot] + PENDING_W'(push && push_slot == slot_t'(slot))
            - PENDING_W'(merge && head.slot == slot_t'(slot))
            - PENDING_W'(write_done && write_entry[0].slot == slot_t'(slot));
      end
    end
  end

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_busy
    assign slot_busy[slot] = pending[slot] != '0;
  end

endmodule

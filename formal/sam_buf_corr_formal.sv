// Correction engine proof harness

module sam_buf_corr_formal
  import sam_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  push,
    input slot_t push_slot,
    input row_t  push_row,
    input lane_t push_lane,
    input logic  push_mark,
    input logic  op_grant,
    input slot_t watch_slot_in,
    input row_t  watch_row_in,
    input word_t base_word_in
);

  localparam int DEPTH = 4;
  localparam int SIZE = 2;

  // The datapath is linear over GF(2) and its control ignores the values, so one marked
  // correction of value 1 against zero-valued ones, over a base word, covers every value.
  // Two slots, rows and lanes keep the proof small and make pushes meet on one word often.
  localparam word_t BASE_MASK = word_t'(16'h0101);

  logic  full;
  logic  [NUM_SLOTS-1:0] slot_busy;
  logic  op_valid;
  logic  op_write;
  slot_t op_slot;
  row_t  op_row;
  word_t op_wdata;
  word_t rdata       [NUM_SLOTS];
  logic  marked;
  logic  marked_done;
  gf_t   push_value;

  assign marked = push && push_mark && !marked_done;
  assign push_value = marked ? 8'h01 : 8'h00;

  sam_buf_corr #(
      .DEPTH(DEPTH)
  ) u_corr (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_slot(push_slot),
      .push_row(push_row),
      .push_lane(push_lane),
      .push_value(push_value),
      .full(full),
      .slot_busy(slot_busy),
      .op_valid(op_valid),
      .op_write(op_write),
      .op_slot(op_slot),
      .op_row(op_row),
      .op_wdata(op_wdata),
      .op_grant(op_grant),
      .rdata(rdata)
  );

  // Pick the watched word and its base content in the reset cycle
  slot_t watch_slot;
  row_t watch_row;
  word_t base_word;
  logic [1:0] cycle = 2'd0;

  always_ff @(posedge clk) begin
    if (cycle != 2'd3) begin
      cycle <= cycle + 2'd1;
    end
    if (cycle == 2'd0) begin
      watch_slot <= watch_slot_in;
      watch_row  <= watch_row_in;
      base_word  <= base_word_in & BASE_MASK;
    end
  end

  // Reset first, then legal pushes only
  always_comb begin
    if (cycle == 2'd0) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    assume (!(push && (full || !rst_n)));
    assume (push_slot < slot_t'(SIZE));
    assume (push_row < row_t'(SIZE));
    assume (push_lane < lane_t'(SIZE));
    assume (watch_slot_in < slot_t'(SIZE));
    assume (watch_row_in < row_t'(SIZE));
  end

  // Macro model of the watched word, read data valid in the next cycle
  word_t memory_word;
  word_t read_data;
  logic  read_watch;
  logic  hit;

  assign hit = op_slot == watch_slot && op_row == watch_row && cycle != 2'd0;

  always_ff @(posedge clk) begin
    if (cycle == 2'd0) begin
      memory_word <= base_word_in & BASE_MASK;
    end else if (op_valid && op_write && op_grant && hit) begin
      memory_word <= op_wdata;
    end
    read_watch <= rst_n && op_valid && !op_write && op_grant && hit;
    read_data  <= memory_word;
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      rdata[s] = (read_watch && slot_t'(s) == watch_slot) ? read_data : '0;
    end
  end

  // Expected content: the base word plus the marked correction if it went to this word
  word_t expected;
  word_t mark_mask;

  always_comb begin
    for (int lane = 0; lane < SLICE_COLS; lane++) begin
      mark_mask[8*lane+:8] = (push_lane == lane_t'(lane)) ? 8'h01 : 8'h00;
    end
  end

  always_ff @(posedge clk) begin
    if (cycle == 2'd0) begin
      marked_done <= 1'b0;
      expected <= base_word_in & BASE_MASK;
    end else if (marked) begin
      marked_done <= 1'b1;
      if (push_slot == watch_slot && push_row == watch_row) begin
        expected <= expected ^ mark_mask;
      end
    end
  end

  // Once the watched slot has nothing pending, whatever other slots hold, the marked correction
  // was applied exactly once and nothing else changed
  always_comb begin
    if (cycle != 2'd0 && !slot_busy[watch_slot]) begin
      assert (memory_word == expected);
    end
  end

endmodule

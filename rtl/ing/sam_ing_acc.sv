// Accumulation events

module sam_ing_acc
  import sam_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      enable,
    // block opens and closes as ingest decides them
    input logic                      open_valid,
    input slot_t                     open_slot,
    input logic                      flush,
    input logic               [ 1:0] pre_close,
    input logic                      older_pos,
    input logic               [ 1:0] pos_store,
    input slot_t                     pos_slot   [2],
    input logic                      post_close,
    // handled beat taken into a slot-holding block
    input logic                      take_valid,
    input logic                      take_first,
    input logic                      take_last,
    input logic                      take_bad,
    input logic                      take_dup,
    input slot_t                     take_slot,
    input logic               [15:0] take_keep,
    input lane_map_t                 take_flags,
    // its buffer write, one cycle later
    input logic                      write_valid,
    input slot_t                     write_slot,
    input row_t                      write_row,
    input slice_t                    write_slice,
    input word_t                     write_data,
          sam_accin_if.ingest        acc_out
);

  localparam int CLOSE_DEPTH = 4;
  localparam int CLOSE_INPUTS = 3;
  localparam int LIST_LEN = CLOSE_DEPTH + CLOSE_INPUTS;
  localparam int LIST_W = $clog2(LIST_LEN + 1);
  localparam logic [15:0] KEEP_LAST = 16'h7fff;

  typedef logic [LIST_W-1:0] list_count_t;

  // row in progress
  logic                           row_live;
  logic                           row_dup;
  slot_t                          row_slot;
  logic                           dup_now;

  // first stage
  logic                           open1_valid;
  slot_t                          open1_slot;
  logic                           open1_enable;
  logic        [            15:0] keep1;
  lane_map_t                      flags1;
  logic                           cut1_valid;
  slot_t                          cut1_slot;
  logic                           cut1_dup;
  logic                           end1_valid;
  slot_t                          end1_slot;
  logic                           end1_accept;
  logic                           end1_dup;
  logic                           post1_valid;
  logic        [             1:0] pre1_valid;
  slot_t                          pre1_slot    [           2];

  // second stage
  logic                           end2_valid;
  slot_t                          end2_slot;
  logic                           end2_accept;
  logic                           end2_dup;
  logic                           post2_valid;
  slot_t                          post2_slot;

  // close queue
  logic        [CLOSE_INPUTS-1:0] push_valid;
  slot_t                          push_slot    [CLOSE_INPUTS];
  slot_t                          held_slot    [ CLOSE_DEPTH];
  list_count_t                    held_count;
  slot_t                          list_slot    [    LIST_LEN];
  list_count_t                    list_count;
  logic                           first_pos;
  lane_map_t                      lane_keep;

  assign dup_now = take_first ? take_dup : row_dup;

  // track the row whose beats are sent
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_live <= 1'b0;
    end else if (take_valid) begin
      row_live <= !take_last;
    end else if (flush) begin
      row_live <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take_valid && take_first) begin
      row_dup  <= take_dup;
      row_slot <= take_slot;
    end
  end

  // A flush cuts the row in flight. Its last beat went out a cycle ago, so the end can follow
  // one stage after the decision, beside the closes of the flush.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open1_valid <= 1'b0;
      cut1_valid  <= 1'b0;
      end1_valid  <= 1'b0;
      post1_valid <= 1'b0;
      pre1_valid  <= '0;
      end2_valid  <= 1'b0;
      post2_valid <= 1'b0;
    end else begin
      open1_valid <= open_valid;
      cut1_valid  <= flush && row_live;
      end1_valid  <= take_valid && take_last;
      post1_valid <= post_close && take_valid;
      pre1_valid  <= '0;
      if (pre_close != 2'b00) begin
        pre1_valid[0] <= (pre_close[first_pos] && pos_store[first_pos]) ||
            (pre_close[!first_pos] && pos_store[!first_pos]);
        pre1_valid[1] <= pre_close == 2'b11 && pos_store == 2'b11;
      end
      end2_valid  <= end1_valid;
      post2_valid <= post1_valid;
    end
  end

  // close the older block first, as the close walk does
  assign first_pos = (pre_close == 2'b11) ? older_pos : pre_close[1];

  always_ff @(posedge clk) begin
    open1_slot   <= open_slot;
    open1_enable <= enable;
    cut1_slot    <= row_slot;
    cut1_dup     <= row_dup;
    end1_slot    <= take_slot;
    end1_accept  <= !take_bad && !dup_now;
    end1_dup     <= dup_now;
    if (pre_close[first_pos] && pos_store[first_pos]) begin
      pre1_slot[0] <= pos_slot[first_pos];
    end else begin
      pre1_slot[0] <= pos_slot[!first_pos];
    end
    pre1_slot[1] <= pos_slot[!first_pos];
    end2_slot    <= end1_slot;
    end2_accept  <= end1_accept;
    end2_dup     <= end1_dup;
    post2_slot   <= end1_slot;
    if (take_valid) begin
      keep1  <= take_keep;
      flags1 <= take_flags;
    end
  end

  // open and beats
  assign lane_keep = (write_slice == slice_t'(NUM_SLICES - 1)) ? keep1 & KEEP_LAST : keep1;

  assign acc_out.open_valid = open1_valid;
  assign acc_out.open_slot = open1_slot;
  assign acc_out.open_enable = open1_enable;
  assign acc_out.beat_valid = write_valid;
  assign acc_out.beat_slot = write_slot;
  assign acc_out.beat_row = write_row;
  assign acc_out.beat_slice = write_slice;
  assign acc_out.beat_flags = flags1 & lane_keep;

  for (genvar k = 0; k < SLICE_COLS; k++) begin : g_lane
    assign acc_out.beat_data[8*k+:8] = lane_keep[k] ? write_data[8*k+:8] : 8'h00;
  end

  // row ends, cut rows one stage ahead of the others
  assign acc_out.end_valid = cut1_valid || end2_valid;
  assign acc_out.end_slot = cut1_valid ? cut1_slot : end2_slot;
  assign acc_out.end_accept = !cut1_valid && end2_accept;
  assign acc_out.end_duplicate = cut1_valid ? cut1_dup : end2_dup;

  // Queue the closes in stream order, the closes of an earlier row end ahead of those of the
  // next first beat. The head leaves in the cycle it arrives, which keeps every close ahead of
  // its close walk by four cycles or more.
  assign push_valid = {pre1_valid[1], pre1_valid[0], post2_valid};
  assign push_slot[0] = post2_slot;
  assign push_slot[1] = pre1_slot[0];
  assign push_slot[2] = pre1_slot[1];

  always_comb begin
    list_count = held_count;
    for (int i = 0; i < CLOSE_DEPTH; i++) begin
      list_slot[i] = held_slot[i];
    end
    for (int i = CLOSE_DEPTH; i < LIST_LEN; i++) begin
      list_slot[i] = '0;
    end
    for (int k = 0; k < CLOSE_INPUTS; k++) begin
      if (push_valid[k]) begin
        list_slot[list_count] = push_slot[k];
        list_count = list_count + list_count_t'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count <= '0;
    end else if (list_count != '0) begin
      held_count <= list_count - list_count_t'(1);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < CLOSE_DEPTH; i++) begin
      held_slot[i] <= list_slot[i+1];
    end
  end

  assign acc_out.close_valid = list_count != '0;
  assign acc_out.close_slot  = list_slot[0];

endmodule

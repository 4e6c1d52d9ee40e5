// Descriptor queue assertions

module sam_out_queue_checker
  import sam_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          in_valid,
    input logic          in_ready,
    input logic          in_is_drop,
    input slot_t         in_slot,
    input desc_t         in_desc,
    input logic          head_valid,
    input logic          head_is_drop,
    input slot_t         head_slot,
    input logic          pop,
    input logic          read_valid,
    input logic  [  1:0] read_word,
    input logic          read_ready,
    input logic  [255:0] read_data
);

  localparam int DEPTH = 16;
  localparam int COMMIT_DELAY = DESC_W / 256 - 1;

  typedef struct {
    logic  is_drop;
    slot_t slot;
    desc_t desc;
  } entry_t;

  // reference queue in push order, visible once the last word is written
  entry_t                  queue               [$];
  entry_t                  staged;
  logic   [COMMIT_DELAY:0] in_flight;
  logic                    read_taken;
  logic   [         255:0] read_expected;
  logic                    head_expected_valid;
  logic                    head_match;
  logic                    queue_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue.delete();
      in_flight  <= '0;
      read_taken <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        staged <= '{is_drop: in_is_drop, slot: in_slot, desc: in_desc};
      end
      in_flight <= {in_flight[COMMIT_DELAY-1:0], in_valid && in_ready};
      if (pop && queue.size() != 0) begin
        void'(queue.pop_front());
      end
      if (in_flight[COMMIT_DELAY-1]) begin
        queue.push_back(staged);
      end
      read_taken <= read_valid && read_ready;
      if (read_valid && read_ready && queue.size() != 0) begin
        read_expected <= queue[0].desc[read_word*256+:256];
      end
    end
  end

  always_comb begin
    head_expected_valid = queue.size() != 0;
    head_match = 1'b0;
    queue_full = queue.size() >= DEPTH;
    if (head_expected_valid) begin
      head_match = head_is_drop == queue[0].is_drop && head_slot == queue[0].slot;
    end
  end

  // descriptors leave in push order, each with its own fields and words
  a_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid == head_expected_valid);

  a_head_order :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> head_match);

  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n) read_taken |-> read_data == read_expected);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready |-> !queue_full);

endmodule

bind sam_out_queue sam_out_queue_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_is_drop(in_is_drop),
    .in_slot(in_slot),
    .in_desc(in_desc),
    .head_valid(head_valid),
    .head_is_drop(head_is_drop),
    .head_slot(head_slot),
    .pop(pop),
    .read_valid(read_valid),
    .read_word(read_word),
    .read_ready(read_ready),
    .read_data(read_data)
);

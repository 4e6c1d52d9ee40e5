// Drain descriptor queue proof harness

module sam_out_queue_formal
  import sam_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        in_valid,
    input logic        in_is_drop,
    input slot_t       in_slot,
    input desc_t       in_desc_free,
    input logic        pop,
    input logic        read_valid,
    input logic  [1:0] read_word
);

  localparam int DEPTH = 16;
  localparam int WORDS = DESC_W / 256;

  // Each word of a descriptor carries its push number and word index in its low byte, so a
  // read shows which descriptor and which word it came from.
  typedef logic [5:0] number_t;

  logic            in_ready;
  logic            head_valid;
  logic            head_is_drop;
  slot_t           head_slot;
  logic            read_ready;
  logic    [255:0] read_data;
  desc_t           in_desc;
  number_t         pushed;
  number_t         popped;

  always_comb begin
    in_desc = in_desc_free;
    for (int word = 0; word < WORDS; word++) begin
      in_desc[word*256+:8] = {pushed, 2'(word)};
    end
  end

  sam_out_queue u_queue (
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

  // reset first, then the drain's rules: read and pop only a queued descriptor
  logic [1:0] cycle = 2'd0;

  always_ff @(posedge clk) begin
    if (cycle != 2'd3) begin
      cycle <= cycle + 2'd1;
    end
  end

  always_comb begin
    if (cycle == 2'd0) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    assume (!pop || head_valid);
    assume (!read_valid || head_valid);
  end

  // reference queue of side-band fields, by push number
  logic          in_fire;
  logic          drop_ref          [DEPTH];
  slot_t         slot_ref          [DEPTH];
  number_t       committed;
  logic          read_taken;
  logic    [1:0] read_word_taken;
  number_t       read_number_taken;

  // a descriptor is visible once its last word is written, three cycles after it is taken
  logic          committing;
  logic    [2:0] in_flight;

  assign in_fire = in_valid && in_ready;
  assign committing = in_flight[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
      pushed    <= '0;
      popped    <= '0;
      committed <= '0;
    end else begin
      in_flight <= {in_flight[1:0], in_fire};
      if (in_fire) begin
        pushed <= pushed + 1'b1;
      end
      if (pop) begin
        popped <= popped + 1'b1;
      end
      if (committing) begin
        committed <= committed + 1'b1;
      end
    end
    if (in_fire) begin
      drop_ref[pushed[3:0]] <= in_is_drop;
      slot_ref[pushed[3:0]] <= in_slot;
    end
    read_taken        <= rst_n && read_valid && read_ready;
    read_word_taken   <= read_word;
    read_number_taken <= popped;
  end

  // order: the head is the oldest descriptor not popped, with its fields and words
  always_comb begin
    if (cycle != 2'd0 && rst_n) begin
      assert (head_valid == (committed != popped));
      assert (number_t'(committed - popped) <= number_t'(DEPTH));
      assert (number_t'(pushed - committed) <= number_t'(1));
      if (head_valid) begin
        assert (head_is_drop == drop_ref[popped[3:0]]);
        assert (head_slot == slot_ref[popped[3:0]]);
      end
      if (read_taken) begin
        assert (read_data[7:0] == {read_number_taken, read_word_taken});
      end
    end
  end

  // reach a read of a later descriptor's last word and a push behind a pop
  always_comb begin
    if (cycle != 2'd0 && rst_n) begin
      cover (read_taken && read_word_taken == 2'd3 && read_number_taken == number_t'(2));
      cover (pop && in_fire && committed != popped + 1'b1);
    end
  end

endmodule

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

  // Invariants for induction: pointers and staging follow the counts, and every queued or
  // staged word holds its own number in the RAM
  logic [3:0] window;
  logic [3:0] written;
  logic [3:0] entry_offset;
  number_t    entry_number;

  assign window = committed[3:0] - popped[3:0];

  always_comb begin
    written = '0;
    if (in_flight[0]) begin
      written = 4'd1;
    end
    if (in_flight[1]) begin
      written = 4'd2;
    end
    if (in_flight[2]) begin
      written = 4'd3;
    end
  end

  always_comb begin
    if (cycle != 2'd0 && rst_n) begin
      assert (u_queue.write_ptr == committed[3:0]);
      assert (u_queue.read_ptr == popped[3:0]);
      assert (u_queue.count == 5'(committed - popped));
      assert ((in_flight & (in_flight - 3'd1)) == '0);
      assert (u_queue.stage_busy == (in_flight != '0));
      assert (pushed == committed + number_t'(in_flight != '0));
      if (in_flight[0]) begin
        assert (u_queue.stage_word == 2'd1);
        assert (u_queue.stage_data[7:0] == {committed, 2'd1});
        assert (u_queue.stage_data[263:256] == {committed, 2'd2});
        assert (u_queue.stage_data[519:512] == {committed, 2'd3});
      end
      if (in_flight[1]) begin
        assert (u_queue.stage_word == 2'd2);
        assert (u_queue.stage_data[7:0] == {committed, 2'd2});
        assert (u_queue.stage_data[263:256] == {committed, 2'd3});
      end
      if (in_flight[2]) begin
        assert (u_queue.stage_word == 2'd3);
        assert (u_queue.stage_data[7:0] == {committed, 2'd3});
      end
      for (int e = 0; e < DEPTH; e++) begin
        entry_offset = 4'(e) - popped[3:0];
        entry_number = popped + number_t'(entry_offset);
        if ((u_queue.count == 5'd16) || (entry_offset < window)) begin
          assert (u_queue.drop_flag[e] == drop_ref[e]);
          assert (u_queue.slot_entry[e] == slot_ref[e]);
          for (int w = 0; w < WORDS; w++) begin
            assert (u_queue.u_ram.g_64x256.u_macro.u_model.mem[e*WORDS+w][7:0] ==
                    {entry_number, 2'(w)});
          end
        end
        if ((in_flight != '0) && (4'(e) == committed[3:0])) begin
          assert (u_queue.drop_flag[e] == drop_ref[e]);
          assert (u_queue.slot_entry[e] == slot_ref[e]);
          for (int w = 0; w < WORDS; w++) begin
            if (4'(w) < written) begin
              assert (u_queue.u_ram.g_64x256.u_macro.u_model.mem[e*WORDS+w][7:0] ==
                      {committed, 2'(w)});
            end
          end
        end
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

// Slot ownership and block order proof harness

module sam_seq_slots_formal
  import sam_pkg::*;
  import sam_seq_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       alloc_try,
    input logic       drop_try,
    input blk_t       open_block,
    input logic       flush,
    input logic       close_try,
    input slot_t      close_slot,
    input blk_t       close_block,
    input row_map_t   close_arrived,
    input row_map_t   close_exact,
    input track_map_t close_mask,
    input logic       close_erase_off,
    input logic       start_try,
    input logic       done_try,
    input logic       take_try,
    input logic       end_try,
    input logic       finish_try,
    input logic       hand_try,
    input logic       free_try,
    input slot_t      free_slot_ret,
    input logic [5:0] window_in,
    input logic [5:0] eligible_in,
    input logic [5:0] slot_idle_in,
    input logic       fin_failed,
    input logic       fin_early,
    input logic       replaced_in
);

  `include "sam_seq_slots_harness.svh"

  // Ingest opens a block in a free slot or drops it
  assign alloc = rst_n && alloc_try && free_ok;
  assign drop = rst_n && drop_try && !alloc_try && !free_ok;

  // One block in the decoder at a time
  logic  [1:0] decoder;
  slot_t       taken_slot;
  bank_t       taken_bank;
  logic        dec_end;

  assign dec_take = rst_n && take_try && decoder == 2'd0 && dec_avail;
  assign dec_end = rst_n && end_try && decoder == 2'd1 && bank_done[taken_bank];
  assign dec_finish = rst_n && finish_try && decoder == 2'd2;
  assign ctx_slot = taken_slot;
  assign ctx_bank = taken_bank;

  // The decoder model is context 0, and context 1 stays free.
  assign ctx_end[0] = dec_end;
  assign ctx_end[1] = 1'b0;
  assign ctx_busy[0] = decoder != 2'd0;
  assign ctx_busy[1] = 1'b0;
  assign ctx_slots[0] = taken_slot;
  assign ctx_slots[1] = '0;

  // The drain takes the head once its block has ended
  assign hand = rst_n && hand_try && head_valid && (head_drop || head_ended);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoder <= 2'd0;
      taken_slot <= '0;
      taken_bank <= '0;
    end else if (dec_take) begin
      decoder <= 2'd1;
      taken_slot <= dec_slot;
      taken_bank <= dec_bank;
    end else if (dec_end) begin
      decoder <= 2'd2;
    end else if (dec_finish) begin
      decoder <= 2'd0;
    end
  end

  // Live entries lie between the head and the tail
  logic [  PTR_W:0] used;
  logic [  PTR_W:0] to_dec;
  logic [  PTR_W:0] to_pass;
  logic [      3:0] owners  [NUM_SLOTS];
  logic [PTR_W-1:0] offset;

  assign used = u_slots.tail_q - u_slots.head_q;
  assign to_dec = u_slots.dec_ptr_q - u_slots.head_q;
  assign to_pass = u_slots.pass_ptr_q - u_slots.head_q;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      owners[s] = '0;
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        offset = PTR_W'(e) - u_slots.head_q[PTR_W-1:0];
        if ({1'b0, offset} < used && !u_slots.entry_drop_q[e] &&
            u_slots.entry_slot_q[e] == slot_t'(s)) begin
          owners[s] = owners[s] + 4'd1;
        end
      end
    end
  end

  // Every dropped block is counted once: handed on, in a queued drop record, or in the spill.
  // Counts are compared modulo 32, which the depth of the proof cannot wrap.
  typedef logic [4:0] tally_t;
  tally_t dropped;
  tally_t reported;
  tally_t queued;
  logic [PTR_W-1:0] drop_offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropped  <= '0;
      reported <= '0;
    end else begin
      dropped <= dropped + tally_t'(drop);
      if (hand && head_drop) begin
        reported <= reported + tally_t'(head_count);
      end
    end
  end

  always_comb begin
    queued = u_slots.spill_valid_q ? tally_t'(u_slots.spill_count_q) : '0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      drop_offset = PTR_W'(e) - u_slots.head_q[PTR_W-1:0];
      if ({1'b0, drop_offset} < used && u_slots.entry_drop_q[e]) begin
        queued = queued + tally_t'(u_slots.entry_count_q[e]);
      end
    end
  end

  // Pointers keep their order, and a slot belongs to exactly one queued block until it is handed
  always_comb begin
    if (cycle != 2'd0) begin
      assert (used <= (PTR_W + 1)'(QUEUE_DEPTH));
      assert (dropped == reported + queued);
      assert (!free_ok || (used < (PTR_W + 1)'(QUEUE_DEPTH) && !u_slots.spill_valid_q));
      assert (to_dec <= to_pass && to_pass <= used);
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (u_slots.state_q[s] == SLOT_FREE || u_slots.state_q[s] == SLOT_HANDED) begin
          assert (owners[s] == 4'd0);
        end else begin
          assert (owners[s] == 4'd1);
        end
      end
    end
  end

endmodule

// Bank and slot ownership with two decode contexts, proof harness

module sam_seq_owner_formal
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
    input logic       end_try1,
    input logic       finish_try,
    input logic       finish_pick,
    input logic       take_second,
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

  // Two decode contexts, each taking an offered block while free, ending once its bank is
  // done and finishing in its own cycle. Both may end in one cycle, and either may take.
  logic  [1:0] decoder    [NUM_CTX];
  slot_t       taken_slot [NUM_CTX];
  bank_t       taken_bank [NUM_CTX];
  ctx_t        take_ctx;
  ctx_t        fin_ctx;
  logic        end_want   [NUM_CTX];
  logic        ctx_take   [NUM_CTX];

  assign end_want[0] = end_try;
  assign end_want[1] = end_try1;
  assign take_ctx = (decoder[0] != 2'd0) ? ctx_t'(1) :
      ((decoder[1] != 2'd0) ? ctx_t'(0) : ctx_t'(take_second));
  assign dec_take = rst_n && take_try && dec_avail &&
      ((decoder[0] == 2'd0) || (decoder[1] == 2'd0));
  assign fin_ctx = ctx_t'(finish_pick);
  assign dec_finish = rst_n && finish_try && decoder[fin_ctx] == 2'd2;
  assign ctx_slot = taken_slot[fin_ctx];
  assign ctx_bank = taken_bank[fin_ctx];

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_end[c] = rst_n && end_want[c] && decoder[c] == 2'd1 && bank_done[taken_bank[c]];
      ctx_busy[c] = decoder[c] != 2'd0;
      ctx_slots[c] = taken_slot[c];
      ctx_take[c] = dec_take && (take_ctx == ctx_t'(c));
    end
  end

  // The drain takes the head once its block has ended
  assign hand = rst_n && hand_try && head_valid && (head_drop || head_ended);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        decoder[c] <= 2'd0;
        taken_slot[c] <= '0;
        taken_bank[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_take[c]) begin
          decoder[c] <= 2'd1;
          taken_slot[c] <= dec_slot;
          taken_bank[c] <= dec_bank;
        end else if (ctx_end[c]) begin
          decoder[c] <= 2'd2;
        end else if (dec_finish && (fin_ctx == ctx_t'(c))) begin
          decoder[c] <= 2'd0;
        end
      end
    end
  end

  // The ownership properties of the sequencer's context checker, with no jobs or loads
  hcount_t no_h [NUM_CTX];

  assign no_h[0] = '0;
  assign no_h[1] = '0;

  sam_seq_ctx_checker #(
      .IMMEDIATE(1'b1)
  ) u_checker (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_active(ctx_busy),
      .ctx_slot(ctx_slots),
      .ctx_bank(taken_bank),
      .ctx_h(no_h),
      .start_valid(start_valid),
      .start_ready(start_ready),
      .start_slot(start_slot),
      .start_bank(start_bank),
      .pass_done(pass_done),
      .pass_done_bank(pass_done_bank),
      .colreq_valid(1'b0),
      .colreq_ready(1'b0),
      .colreq_slot('0),
      .colreq_ctx('0),
      .rowjob_valid(1'b0),
      .rowjob_ready(1'b0),
      .rowjob_slot('0),
      .rowjob_ctx('0),
      .verdict_valid(1'b0),
      .verdict_slot('0),
      .verdict_ctx('0),
      .rowres_valid(1'b0),
      .rowres_slot('0),
      .rowres_ctx('0),
      .load_start(1'b0),
      .load_ctx('0),
      .load_slot('0),
      .load_done(1'b0)
  );

  // A block offered to the contexts is in neither of them.
  always_comb begin
    if (cycle != 2'd0) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        assert (!(dec_avail && ctx_busy[c] && (dec_slot == ctx_slots[c])));
      end
    end
  end

  // reach both contexts busy beside a pass, and two ends in one cycle
  always_comb begin
    if (cycle != 2'd0) begin
      cover (ctx_busy[0] && ctx_busy[1] && pass_running);
      cover (ctx_end[0] && ctx_end[1]);
    end
  end

endmodule

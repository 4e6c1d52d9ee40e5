// Retained read and its release beside a mutant

module sam_seq_retain_equiv_top
  import sam_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic retain_enable,
    input logic retain_arm,
    input logic retain_release,
    input logic flush,
    input logic mode_pending,
    input logic alloc,
    input blk_t alloc_block,
    input logic drop,
    input blk_t drop_block,
    input logic open_jump,
    input slot_t free_slot,
    input logic out_valid,
    input logic out_drop,
    input slot_t out_slot,
    input desc_t out_desc,
    input logic hand,
    input row_map_t out_missing,
    input logic out_redo,
    input logic dec_finish,
    input slot_t ctx_slot,
    input logic fin_failed,
    input logic fin_early,
    input logic ctx_redecoded,
    input logic plain_free,
    input logic combine_done,
    input row_map_t done_taken
);

  logic product_keep_valid;
  logic mutant_keep_valid;
  slot_t product_keep_slot;
  slot_t mutant_keep_slot;
  logic product_keep_owned;
  logic mutant_keep_owned;
  logic product_keep_start;
  logic mutant_keep_start;
  logic [NUM_SLOTS-1:0] product_await_decision;
  logic [NUM_SLOTS-1:0] mutant_await_decision;
  logic product_discard;
  logic mutant_discard;
  logic product_map_done;
  logic mutant_map_done;
  slot_t product_map_slot;
  slot_t mutant_map_slot;
  row_map_t product_keep_arrived;
  row_map_t mutant_keep_arrived;
  row_map_t product_keep_exact;
  row_map_t mutant_keep_exact;
  row_map_t product_keep_zero;
  row_map_t mutant_keep_zero;
  track_map_t product_keep_mask;
  track_map_t mutant_keep_mask;
  logic product_keep_decoded;
  logic mutant_keep_decoded;
  logic product_retain_take;
  logic mutant_retain_take;
  taken_count_t product_taken_count;
  taken_count_t mutant_taken_count;
  logic product_armed;
  logic mutant_armed;
  blk_t product_keep_block;
  blk_t mutant_keep_block;
  logic product_released;
  logic mutant_released;

  sam_seq_retain u_product (
      .clk(clk),
      .rst_n(rst_n),
      .retain_enable(retain_enable),
      .retain_arm(retain_arm),
      .retain_release(retain_release),
      .flush(flush),
      .mode_pending(mode_pending),
      .alloc(alloc),
      .alloc_block(alloc_block),
      .drop(drop),
      .drop_block(drop_block),
      .open_jump(open_jump),
      .free_slot(free_slot),
      .out_valid(out_valid),
      .out_drop(out_drop),
      .out_slot(out_slot),
      .out_desc(out_desc),
      .hand(hand),
      .out_missing(out_missing),
      .out_redo(out_redo),
      .dec_finish(dec_finish),
      .ctx_slot(ctx_slot),
      .fin_failed(fin_failed),
      .fin_early(fin_early),
      .ctx_redecoded(ctx_redecoded),
      .plain_free(plain_free),
      .combine_done(combine_done),
      .done_taken(done_taken),
      .keep_valid(product_keep_valid),
      .keep_slot(product_keep_slot),
      .keep_owned(product_keep_owned),
      .keep_start(product_keep_start),
      .await_decision(product_await_decision),
      .discard(product_discard),
      .map_done(product_map_done),
      .map_slot(product_map_slot),
      .keep_arrived(product_keep_arrived),
      .keep_exact(product_keep_exact),
      .keep_zero(product_keep_zero),
      .keep_mask(product_keep_mask),
      .keep_decoded(product_keep_decoded),
      .retain_take(product_retain_take),
      .taken_count(product_taken_count),
      .armed(product_armed),
      .keep_block(product_keep_block),
      .released(product_released)
  );

  sam_seq_retain_mutant u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .retain_enable(retain_enable),
      .retain_arm(retain_arm),
      .retain_release(retain_release),
      .flush(flush),
      .mode_pending(mode_pending),
      .alloc(alloc),
      .alloc_block(alloc_block),
      .drop(drop),
      .drop_block(drop_block),
      .open_jump(open_jump),
      .free_slot(free_slot),
      .out_valid(out_valid),
      .out_drop(out_drop),
      .out_slot(out_slot),
      .out_desc(out_desc),
      .hand(hand),
      .out_missing(out_missing),
      .out_redo(out_redo),
      .dec_finish(dec_finish),
      .ctx_slot(ctx_slot),
      .fin_failed(fin_failed),
      .fin_early(fin_early),
      .ctx_redecoded(ctx_redecoded),
      .plain_free(plain_free),
      .combine_done(combine_done),
      .done_taken(done_taken),
      .keep_valid(mutant_keep_valid),
      .keep_slot(mutant_keep_slot),
      .keep_owned(mutant_keep_owned),
      .keep_start(mutant_keep_start),
      .await_decision(mutant_await_decision),
      .discard(mutant_discard),
      .map_done(mutant_map_done),
      .map_slot(mutant_map_slot),
      .keep_arrived(mutant_keep_arrived),
      .keep_exact(mutant_keep_exact),
      .keep_zero(mutant_keep_zero),
      .keep_mask(mutant_keep_mask),
      .keep_decoded(mutant_keep_decoded),
      .retain_take(mutant_retain_take),
      .taken_count(mutant_taken_count),
      .armed(mutant_armed),
      .keep_block(mutant_keep_block),
      .released(mutant_released)
  );
  logic started = 1'b0;
  logic taken = 1'b0;

  // note the first copy taken since reset, which loads every field of the copy
  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      taken <= 1'b0;
    end else if (hand && product_retain_take) begin
      taken <= 1'b1;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ports agree, and the exact map once a copy has been taken
  always_comb begin
    if (started) begin
      assert (product_keep_valid == mutant_keep_valid);
      assert (product_keep_slot == mutant_keep_slot);
      assert (product_keep_owned == mutant_keep_owned);
      assert (product_keep_start == mutant_keep_start);
      assert (product_await_decision == mutant_await_decision);
      assert (product_discard == mutant_discard);
      assert (product_map_done == mutant_map_done);
      assert (product_map_slot == mutant_map_slot);
      assert (product_keep_arrived == mutant_keep_arrived);
      assert (!taken || product_keep_exact == mutant_keep_exact);
      assert (product_keep_zero == mutant_keep_zero);
      assert (product_keep_mask == mutant_keep_mask);
      assert (product_keep_decoded == mutant_keep_decoded);
      assert (product_retain_take == mutant_retain_take);
      assert (product_taken_count == mutant_taken_count);
      assert (product_armed == mutant_armed);
      assert (product_keep_block == mutant_keep_block);
      assert (product_released == mutant_released);
    end
  end

  // Registers agree, except the block number and exact map before the first copy. The
  // block number is compared only while the copy is armed, so arming must imply a copy.
  always_comb begin
    if (started) begin
      assert (!u_product.armed_q || u_product.valid_q);
      assert (!taken || u_product.block_q == u_mutant.block_q);
      assert (!taken || u_product.exact_q == u_mutant.exact_q);
      assert (!u_product.valid_q || taken);
      assert (u_product.valid_q == u_mutant.valid_q);
      assert (u_product.armed_q == u_mutant.armed_q);
      assert (u_product.owned_q == u_mutant.owned_q);
      assert (u_product.seen_q == u_mutant.seen_q);
      assert (u_product.flushed_q == u_mutant.flushed_q);
      assert (u_product.clean_q == u_mutant.clean_q);
      assert (u_product.slot_q == u_mutant.slot_q);
      assert (u_product.arrived_q == u_mutant.arrived_q);
      assert (u_product.zero_q == u_mutant.zero_q);
      assert (u_product.mask_q == u_mutant.mask_q);
      assert (u_product.decoded_q == u_mutant.decoded_q);
      assert (u_product.reread_q == u_mutant.reread_q);
      assert (u_product.await_q == u_mutant.await_q);
      assert (u_product.map_q == u_mutant.map_q);
      assert (u_product.map_slot_q == u_mutant.map_slot_q);
      assert (u_product.count_valid_q == u_mutant.count_valid_q);
      assert (u_product.taken_q == u_mutant.taken_q);
    end
  end

  for (genvar g = 0; g < 16; g++) begin : g_part
    always_comb begin
      if (started) begin
        assert (u_product.part_q[g] == u_mutant.part_q[g]);
      end
    end
  end

endmodule

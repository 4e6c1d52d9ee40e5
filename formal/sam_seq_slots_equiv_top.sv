// Sequencer slots beside a mutant

module sam_seq_slots_equiv_top
  import sam_pkg::*;
  import sam_seq_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 alloc,
    input logic                 drop,
    input blk_t                 drop_block,
    input logic                 flush,
    input logic                 close_valid,
    input slot_t                close_slot,
    input blk_t                 close_block,
    input row_map_t             close_arrived,
    input row_map_t             close_exact,
    input track_map_t           close_mask,
    input logic                 close_erase_off,
    input logic [NUM_SLOTS-1:0] window_in,
    input logic [NUM_SLOTS-1:0] eligible_in,
    input logic                 start_ready,
    input logic                 pass_done,
    input bank_t                pass_done_bank,
    input logic                 pass_done_redo,
    input logic                 pass_hold,
    input logic                 pass_accum,
    input row_map_t             pass_done_replaced,
    input row_map_t             pass_done_taken,
    input logic                 keep_valid,
    input slot_t                keep_slot,
    input logic                 keep_owned,
    input logic                 keep_start,
    input row_map_t             keep_exact,
    input logic [NUM_SLOTS-1:0] await_decision,
    input logic [NUM_SLOTS-1:0] slot_idle,
    input logic                 map_done,
    input slot_t                map_slot,
    input row_map_t             map_missing,
    input track_map_t           map_mask,
    input logic                 map_erase_off,
    input slot_t                sel_slot,
    input logic                 dec_take,
    input logic [NUM_CTX-1:0]   dec_end_in,
    input logic                 dec_finish,
    input slot_t                fin_slot,
    input bank_t                fin_bank,
    input logic                 fin_failed,
    input logic                 fin_early,
    input logic [NUM_CTX-1:0]   ctx_busy_in,
    input slot_t [NUM_CTX-1:0]  ctx_slot_in,
    input logic                 hand,
    input logic                 free_valid,
    input slot_t                free_slot_ret
);

  typedef struct packed {
    logic                 free_ok;
    slot_t                free_slot;
    logic [NUM_SLOTS-1:0] held;
    logic [NUM_SLOTS-1:0] filling;
    logic                 redo_done;
    slot_t                redo_slot;
    logic                 start_valid;
    slot_t                start_slot;
    bank_t                start_bank;
    row_map_t             start_missing;
    logic                 start_redo;
    logic                 start_accum;
    slot_t                pass_head;
    row_map_t             start_exact;
    logic [NUM_BANKS-1:0] bank_done;
    logic                 start_combine;
    logic                 plain_free;
    logic                 combine_done;
    row_map_t             sel_missing;
    logic                 sel_redo;
    logic [NUM_CTX-1:0]   ctx_combined;
    logic [NUM_CTX-1:0]   take_older;
    logic                 dec_avail;
    slot_t                dec_slot;
    bank_t                dec_bank;
    logic                 dec_redo;
    row_map_t [NUM_CTX-1:0] ctx_missing;
    track_map_t [NUM_CTX-1:0] ctx_mask;
    logic [NUM_CTX-1:0]   ctx_erase_off;
    blk_t [NUM_CTX-1:0]   ctx_block;
    row_map_t [NUM_CTX-1:0] ctx_exact;
    logic [NUM_CTX-1:0]   ctx_redecoded;
    logic [NUM_CTX-1:0]   preempt_req;
    logic                 head_valid;
    logic                 head_drop;
    slot_t                head_slot;
    blk_t                 head_block;
    blk_t                 head_count;
    logic                 head_ended;
    logic [2:0]           free_slots;
    logic                 idle;
  } outputs_t;

  logic     window   [NUM_SLOTS];
  logic     eligible [NUM_SLOTS];
  outputs_t product;
  outputs_t mutant;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      window[s]   = window_in[s];
      eligible[s] = eligible_in[s];
    end
  end

  // same inputs into both copies
  `define SLOTS_PORTS(OUT) \
      .clk(clk), \
      .rst_n(rst_n), \
      .free_ok(OUT.free_ok), \
      .free_slot(OUT.free_slot), \
      .alloc(alloc), \
      .drop(drop), \
      .drop_block(drop_block), \
      .flush(flush), \
      .close_valid(close_valid), \
      .close_slot(close_slot), \
      .close_block(close_block), \
      .close_arrived(close_arrived), \
      .close_exact(close_exact), \
      .close_mask(close_mask), \
      .close_erase_off(close_erase_off), \
      .window(window), \
      .eligible(eligible), \
      .held(OUT``_held), \
      .filling(OUT``_filling), \
      .redo_done(OUT.redo_done), \
      .redo_slot(OUT.redo_slot), \
      .start_valid(OUT.start_valid), \
      .start_slot(OUT.start_slot), \
      .start_bank(OUT.start_bank), \
      .start_missing(OUT.start_missing), \
      .start_redo(OUT.start_redo), \
      .start_exact(OUT.start_exact), \
      .start_ready(start_ready), \
      .start_accum(OUT.start_accum), \
      .pass_head(OUT.pass_head), \
      .pass_hold(pass_hold), \
      .pass_accum(pass_accum), \
      .pass_done(pass_done), \
      .pass_done_bank(pass_done_bank), \
      .pass_done_redo(pass_done_redo), \
      .pass_done_replaced(pass_done_replaced), \
      .pass_done_taken(pass_done_taken), \
      .bank_done(OUT``_bank_done), \
      .start_combine(OUT.start_combine), \
      .keep_valid(keep_valid), \
      .keep_slot(keep_slot), \
      .keep_owned(keep_owned), \
      .keep_start(keep_start), \
      .keep_exact(keep_exact), \
      .await_decision(await_decision), \
      .slot_idle(slot_idle), \
      .map_done(map_done), \
      .map_slot(map_slot), \
      .map_missing(map_missing), \
      .map_mask(map_mask), \
      .map_erase_off(map_erase_off), \
      .plain_free(OUT.plain_free), \
      .combine_done(OUT.combine_done), \
      .sel_slot(sel_slot), \
      .sel_missing(OUT.sel_missing), \
      .sel_redo(OUT.sel_redo), \
      .dec_avail(OUT.dec_avail), \
      .dec_slot(OUT.dec_slot), \
      .dec_bank(OUT.dec_bank), \
      .dec_redo(OUT.dec_redo), \
      .dec_take(dec_take), \
      .take_older(OUT``_take_older), \
      .dec_end(dec_end), \
      .dec_finish(dec_finish), \
      .fin_slot(fin_slot), \
      .fin_bank(fin_bank), \
      .fin_failed(fin_failed), \
      .fin_early(fin_early), \
      .ctx_busy(ctx_busy), \
      .ctx_slot(ctx_slot), \
      .ctx_missing(OUT``_ctx_missing), \
      .ctx_mask(OUT``_ctx_mask), \
      .ctx_erase_off(OUT``_ctx_erase_off), \
      .ctx_block(OUT``_ctx_block), \
      .ctx_exact(OUT``_ctx_exact), \
      .ctx_redecoded(OUT``_ctx_redecoded), \
      .ctx_combined(OUT``_ctx_combined), \
      .preempt_req(OUT``_preempt_req), \
      .head_valid(OUT.head_valid), \
      .head_drop(OUT.head_drop), \
      .head_slot(OUT.head_slot), \
      .head_block(OUT.head_block), \
      .head_count(OUT.head_count), \
      .head_ended(OUT.head_ended), \
      .hand(hand), \
      .free_valid(free_valid), \
      .free_slot_ret(free_slot_ret), \
      .free_slots(OUT.free_slots), \
      .idle(OUT.idle)

  logic product_held     [NUM_SLOTS];
  logic product_filling  [NUM_SLOTS];
  logic product_bank_done[NUM_BANKS];
  logic mutant_held      [NUM_SLOTS];
  logic mutant_filling   [NUM_SLOTS];
  logic mutant_bank_done [NUM_BANKS];

  // per-context ports as unpacked arrays
  logic       dec_end               [NUM_CTX];
  logic       ctx_busy              [NUM_CTX];
  slot_t      ctx_slot              [NUM_CTX];
  logic       product_take_older    [NUM_CTX];
  row_map_t   product_ctx_missing   [NUM_CTX];
  track_map_t product_ctx_mask      [NUM_CTX];
  logic       product_ctx_erase_off [NUM_CTX];
  blk_t       product_ctx_block     [NUM_CTX];
  row_map_t   product_ctx_exact     [NUM_CTX];
  logic       product_ctx_redecoded [NUM_CTX];
  logic       product_ctx_combined  [NUM_CTX];
  logic       product_preempt_req   [NUM_CTX];
  logic       mutant_take_older     [NUM_CTX];
  row_map_t   mutant_ctx_missing    [NUM_CTX];
  track_map_t mutant_ctx_mask       [NUM_CTX];
  logic       mutant_ctx_erase_off  [NUM_CTX];
  blk_t       mutant_ctx_block      [NUM_CTX];
  row_map_t   mutant_ctx_exact      [NUM_CTX];
  logic       mutant_ctx_redecoded  [NUM_CTX];
  logic       mutant_ctx_combined   [NUM_CTX];
  logic       mutant_preempt_req    [NUM_CTX];

  sam_seq_slots u_product (`SLOTS_PORTS(product));
  sam_seq_slots_mutant u_mutant (`SLOTS_PORTS(mutant));

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      product.held[s]    = product_held[s];
      product.filling[s] = product_filling[s];
      mutant.held[s]     = mutant_held[s];
      mutant.filling[s]  = mutant_filling[s];
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      product.bank_done[b] = product_bank_done[b];
      mutant.bank_done[b]  = mutant_bank_done[b];
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      dec_end[c] = dec_end_in[c];
      ctx_busy[c] = ctx_busy_in[c];
      ctx_slot[c] = ctx_slot_in[c];
      product.take_older[c] = product_take_older[c];
      product.ctx_missing[c] = product_ctx_missing[c];
      product.ctx_mask[c] = product_ctx_mask[c];
      product.ctx_erase_off[c] = product_ctx_erase_off[c];
      product.ctx_block[c] = product_ctx_block[c];
      product.ctx_exact[c] = product_ctx_exact[c];
      product.ctx_redecoded[c] = product_ctx_redecoded[c];
      product.ctx_combined[c] = product_ctx_combined[c];
      product.preempt_req[c] = product_preempt_req[c];
      mutant.take_older[c] = mutant_take_older[c];
      mutant.ctx_missing[c] = mutant_ctx_missing[c];
      mutant.ctx_mask[c] = mutant_ctx_mask[c];
      mutant.ctx_erase_off[c] = mutant_ctx_erase_off[c];
      mutant.ctx_block[c] = mutant_ctx_block[c];
      mutant.ctx_exact[c] = mutant_ctx_exact[c];
      mutant.ctx_redecoded[c] = mutant_ctx_redecoded[c];
      mutant.ctx_combined[c] = mutant_ctx_combined[c];
      mutant.preempt_req[c] = mutant_preempt_req[c];
    end
  end

  // reset in the first cycle, then any inputs
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assert (product == mutant);
    end
  end

  // Every register of the two copies agrees, except the open flag of the drop record, which
  // may differ only while the spill record waits for a full queue.
  logic [4:0] level;

  assign level = u_product.tail_q - u_product.head_q;

  always_comb begin
    if (started) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        assert (u_product.state_q[s] == u_mutant.state_q[s]);
        assert (u_product.u_record.missing_q[s] == u_mutant.u_record.missing_q[s]);
        assert (u_product.u_record.exact_q[s] == u_mutant.u_record.exact_q[s]);
        assert (u_product.u_record.mask_q[s] == u_mutant.u_record.mask_q[s]);
        assert (u_product.u_record.erase_off_q[s] == u_mutant.u_record.erase_off_q[s]);
        assert (u_product.u_record.block_q[s] == u_mutant.u_record.block_q[s]);
        assert (u_product.bank_q[s] == u_mutant.bank_q[s]);
        assert (u_product.pos_q[s] == u_mutant.pos_q[s]);
        assert (u_product.u_record.redecoded_q[s] == u_mutant.u_record.redecoded_q[s]);
        assert (u_product.u_record.combined_q[s] == u_mutant.u_record.combined_q[s]);
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        assert (u_product.u_banks.busy_q[b] == u_mutant.u_banks.busy_q[b]);
        assert (u_product.u_banks.done_q[b] == u_mutant.u_banks.done_q[b]);
      end
      for (int e = 0; e < 16; e++) begin
        assert (u_product.entry_drop_q[e] == u_mutant.entry_drop_q[e]);
        assert (u_product.entry_slot_q[e] == u_mutant.entry_slot_q[e]);
        assert (u_product.entry_block_q[e] == u_mutant.entry_block_q[e]);
        assert (u_product.entry_count_q[e] == u_mutant.entry_count_q[e]);
      end
      assert (u_product.free_ok_q == u_mutant.free_ok_q);
      assert (u_product.free_slot_q == u_mutant.free_slot_q);
      assert (u_product.head_q == u_mutant.head_q);
      assert (u_product.dec_ptr_q == u_mutant.dec_ptr_q);
      assert (u_product.pass_ptr_q == u_mutant.pass_ptr_q);
      assert (u_product.tail_q == u_mutant.tail_q);
      assert (u_product.last_count_q == u_mutant.last_count_q);
      assert (u_product.spill_valid_q == u_mutant.spill_valid_q);
      assert (u_product.spill_open_q == u_mutant.spill_open_q);
      assert (u_product.spill_block_q == u_mutant.spill_block_q);
      assert (u_product.spill_count_q == u_mutant.spill_count_q);
      assert (u_product.start_valid_q == u_mutant.start_valid_q);
      assert (u_product.start_slot_q == u_mutant.start_slot_q);
      assert (u_product.start_bank_q == u_mutant.start_bank_q);
      assert (u_product.start_redo_q == u_mutant.start_redo_q);
      assert (u_product.start_accum_q == u_mutant.start_accum_q);
      assert (u_product.repass_q == u_mutant.repass_q);

      // the spill record only waits while the queue is full or one entry either side of full
      assert (!u_product.spill_valid_q || (level >= 5'd15 && level <= 5'd17));
      assert (u_product.drop_open_q == u_mutant.drop_open_q || u_product.spill_valid_q);
    end
  end

endmodule
